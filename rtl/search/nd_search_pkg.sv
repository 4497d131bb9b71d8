// Search path types

package nd_search_pkg;

  import nd_pkg::*;

  // Correlator geometry
  localparam int unsigned LANE_W = 6;
  localparam int unsigned LANE_STAGGER = 4;
  localparam int unsigned SAMPLE_W = 2 * LEVEL_W;
  localparam int unsigned WORD_BUF_DEPTH = 4;
  localparam int unsigned PASS_W = 3;
  localparam int unsigned PUSH_W = 13;
  localparam int unsigned SEG_IDX_W = 5;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIGS = NUM_SIGS / GROUPS;

  // Search job table. Keep three jobs a carrier, because the job of slot k can still run when
  // slot k+2 starts. Entries are indexed {carrier, job}, and job 3 of every carrier stays empty.
  localparam int unsigned CARRIER_JOBS = 3;
  localparam int unsigned SCHED_ENTRIES = 4 * NUM_CARRIERS;
  localparam int unsigned SCHED_ENTRY_W = $clog2(SCHED_ENTRIES);

  // FHT and DPDI widths
  localparam int unsigned WHT4_W = PHASE_W + 2;
  localparam int unsigned DPDI_ROWS = NUM_SLANES * GROUPS;
  localparam int unsigned MANT_PAIR_W = 2 * MANT_W;
  localparam int unsigned SUM_PAIR_W = 2 * DPDI_W;
  localparam int unsigned DPDI_ROW_W = GROUP_SIGS * (MANT_PAIR_W + SUM_PAIR_W) + EXP_W;
  localparam int unsigned SHIFT_W = 4;

  // Branch of a pass. The primary's pass of a pass pair leaves its DPDI sums to the secondary's
  // pass that follows it and emits nothing, and the secondary's pass continues those sums.
  typedef enum logic [1:0] {
    BRANCH_SINGLE    = 2'd0,
    BRANCH_PRIMARY   = 2'd1,
    BRANCH_SECONDARY = 2'd2
  } branch_e;

  // Complex phase sum of one lane
  typedef struct packed {
    logic signed [PHASE_W-1:0] re;
    logic signed [PHASE_W-1:0] im;
  } phase_sum_t;

  // Pass handed from the scheduler to the correlator
  typedef struct packed {
    logic                   valid;
    logic                   slot;
    logic [CARRIER_W-1:0]   carrier;
    branch_e                branch;
    nw_e                    nw;
    seg_e                   m;
    logic [HYP_W-1:0]       h0;
    logic [RING_CHIP_W-1:0] ring_chip;
  } pass_cmd_t;

  // Pass whose last statistic has left the DPDI, never a primary's pass of a pass pair
  typedef struct packed {
    logic valid;
    logic slot;
  } pass_done_t;

  // Pass as the FHT side sees it, indexed by pass parity
  typedef struct packed {
    logic             valid;
    logic             parity;
    logic             slot;
    branch_e          branch;
    nw_e              nw;
    seg_e             m;
    logic [HYP_W-1:0] h0;
  } pass_desc_t;

  // Four phase sums of one lane offered to the FHT
  typedef struct packed {
    logic                           valid;
    logic [1:0]                     group;
    logic [GROUPS-1:0][PHASE_W-1:0] re;
    logic [GROUPS-1:0][PHASE_W-1:0] im;
  } fht_offer_t;

  // Lanes of a pass, 32 at M = 128 and 48 otherwise
  function automatic logic [LANE_W:0] pass_lanes(seg_e m);
    return (m == SEG_128) ? (LANE_W + 1)'(NUM_SLANES_M128) : (LANE_W + 1)'(NUM_SLANES);
  endfunction

  // Passes of a job
  function automatic logic [PASS_W-1:0] job_passes(seg_e m);
    return (m == SEG_128) ? PASS_W'(6) : PASS_W'(4);
  endfunction

  // Chips pushed beyond N_W so that the last lane sees the second sample of its last pair
  function automatic logic [5:0] pass_tail(seg_e m);
    return 6'(pass_lanes(m) >> 1);
  endfunction

  // Last segment index, L - 1
  function automatic logic [SEG_IDX_W-1:0] last_segment(nw_e nw, seg_e m);
    logic [3:0] shift;
    shift = 4'(nw) + 4'd3 - 4'(m);
    return SEG_IDX_W'((6'd1 << shift) - 6'd1);
  endfunction

  // log2 of the word length
  function automatic logic [3:0] nw_log2(nw_e nw);
    return 4'd10 + 4'(nw);
  endfunction

endpackage
