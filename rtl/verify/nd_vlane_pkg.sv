// Verification lane types

package nd_vlane_pkg;

  import nd_pkg::*;

  // Block geometry
  localparam int unsigned BLOCK_CHIPS = 16;
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned BLOCKS_LEFT_W = 13;
  localparam int unsigned BUF_CHIPS = 18;
  localparam int unsigned FETCH_WORDS = 3;
  localparam int unsigned FETCH_INDEX_W = 2;

  // Correlations of a lane, index = code * 3 + offset
  localparam int unsigned NUM_OFFSETS = 3;
  localparam int unsigned NUM_CORR = 6;
  localparam int unsigned CORR_W = 3;

  // Branches of a paired context
  localparam int unsigned NUM_BRANCHES = 2;

  // Dispatch
  localparam int unsigned PEND_W = 4;
  localparam int unsigned HOLD_W = 2;
  localparam int unsigned AGE_KEY_W = 8;
  localparam int unsigned DROP_MARGIN = 16;

  // Blocks of a segment less one
  function automatic logic [BLOCK_W-1:0] seg_block_mask(seg_e m);
    case (m)
      SEG_128: return BLOCK_W'(7);
      SEG_256: return BLOCK_W'(15);
      default: return BLOCK_W'(31);
    endcase
  endfunction

  // Coherent segment sum
  typedef struct packed {
    logic signed [SEGSUM_W-1:0] re;
    logic signed [SEGSUM_W-1:0] im;
  } segsum_t;

  // Normalized previous segment value
  typedef struct packed {
    logic signed [MANT_W-1:0] re;
    logic signed [MANT_W-1:0] im;
    logic [EXP_W-1:0]         exp;
  } mant_t;

  // Running DPDI sum
  typedef struct packed {
    logic signed [DPDI_W-1:0] re;
    logic signed [DPDI_W-1:0] im;
  } dpdi_t;

  // Per-block state of one branch
  typedef struct packed {
    logic [R_W-1:0]         word;
    logic [BLOCK_W-1:0]     block;
    code_state_t            code;
    segsum_t [NUM_CORR-1:0] coherent;
  } branch_run_t;

  // Per-block context state, one row of the run RAM. A single context uses branch 0 only.
  typedef struct packed {
    logic [SIG_W-1:0]               sig;
    nw_e                            nw;
    seg_e                           m;
    branch_run_t [NUM_BRANCHES-1:0] branch;
  } ctx_run_t;

  // Segment-end context state, one row of the DPDI RAM, with the word's sums shared by both
  // branches
  typedef struct packed {
    mant_t [NUM_BRANCHES-1:0][NUM_CORR-1:0] prev;
    dpdi_t [NUM_CORR-1:0]                   running;
  } ctx_dpdi_t;

  // Block command from the dispatcher to a lane
  typedef struct packed {
    logic                   valid;
    logic [CTX_W-1:0]       ctx;
    logic [CARRIER_W-1:0]   carrier;  // ring read, the secondary's for a secondary block
    logic                   branch;
    logic                   paired;
    logic                   drop;
    logic                   phase;
    nw_e                    nw;
    logic [RING_CHIP_W-1:0] ring;
    logic [CHIP_POS_W-1:0]  limit;
  } vcmd_t;

  // Segment end handed from a lane to the DPDI unit
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [R_W-1:0]         word;
    logic                   branch;
    logic                   first;
    logic                   last;    // ends the word and gives its statistic
    segsum_t [NUM_CORR-1:0] z;
  } vseg_t;

  // Ring word fetch request of a lane
  typedef struct packed {
    logic                     valid;
    logic [CARRIER_W-1:0]     carrier;
    logic [REGION_W-1:0]      word;
    logic [FETCH_INDEX_W-1:0] index;
  } vfetch_t;

  // Rotated ring word returned to a lane
  typedef struct packed {
    logic                     valid;
    logic [VLANE_W-1:0]       lane;
    logic [FETCH_INDEX_W-1:0] index;
    logic [RING_WORD_W-1:0]   data;
  } vfill_t;

endpackage
