// Noddy-RACH datapath types

package nd_pkg;

  // Block sizes
  localparam int unsigned NUM_CARRIERS = 16;
  localparam int unsigned CARRIER_W = 4;
  localparam int unsigned NUM_SIGS = 16;
  localparam int unsigned SIG_W = 4;
  localparam int unsigned NUM_CTX = 64;
  localparam int unsigned CTX_W = 6;
  localparam int unsigned NUM_TOMBS = 64;
  localparam int unsigned NUM_VLANES = 8;
  localparam int unsigned VLANE_W = 3;
  localparam int unsigned NUM_SLANES = 48;
  localparam int unsigned NUM_SLANES_M128 = 32;
  localparam int unsigned NUM_HYPS = 192;
  localparam int unsigned HYP_W = 8;
  localparam int unsigned WINDOW_CHIPS = 96;
  localparam int unsigned NUM_JOB_STATES = 2;
  localparam int unsigned MAX_CAND = 8;

  // Paired carriers, primary 2k and secondary 2k+1
  localparam int unsigned NUM_PAIRS = NUM_CARRIERS / 2;
  localparam int unsigned PAIR_W = 3;
  localparam int unsigned MAX_WEIGHT = NUM_CTX;
  localparam int unsigned WEIGHT_W = 7;

  // Sample and chip formats
  localparam int unsigned IN_SAMPLE_W = 12;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned VALUE_W = 5;
  localparam int unsigned CHIP_BITS = 16;
  localparam int unsigned CHIPS_PER_WORD = 16;
  localparam int unsigned RING_WORD_W = CHIP_BITS * CHIPS_PER_WORD;

  // Sample memory
  localparam int unsigned SMEM_BANKS = 33;
  localparam int unsigned SMEM_ROWS = 256;
  localparam int unsigned SMEM_ROW_W = 8;
  localparam int unsigned SMEM_BANK_W = 6;
  localparam int unsigned REGION_WORDS = 518;
  localparam int unsigned REGION_W = 10;
  localparam int unsigned SMEM_ADDR_W = 14;
  localparam int unsigned RING_CHIP_W = 14;
  localparam int unsigned MAX_RING_CHIPS = REGION_WORDS * CHIPS_PER_WORD;

  // Positions and time
  localparam int unsigned CHIP_POS_W = 32;
  localparam int unsigned HALF_POS_W = 13;
  localparam int unsigned SLOT_NUM_W = 16;
  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned OFFSET_W = 12;

  // Codes
  localparam int unsigned LFSR_W = 13;
  localparam int unsigned SEG_TABLE_DEPTH = 32;
  localparam int unsigned SEG_TABLE_W = 5;
  localparam int unsigned TABLE_STRIDE = 128;
  localparam logic [LFSR_W-1:0] GOLD_A_INIT = 13'h0001;
  localparam logic [LFSR_W-1:0] COVER_INIT = 13'h1fff;

  // Search arithmetic
  localparam int unsigned PHASE_W = 10;
  localparam int unsigned SEGSUM_W = 14;
  localparam int unsigned MANT_W = 8;
  localparam int unsigned EXP_W = 3;
  localparam int unsigned PROD_W = 17;
  localparam int unsigned DPDI_W = 32;
  localparam int unsigned ACC_DP_W = 36;
  localparam int unsigned STAT_W = 32;
  localparam int unsigned NOISE_SUM_W = 44;
  localparam int unsigned NOISE_RECIP = 43691;
  localparam int unsigned NOISE_RECIP_SHIFT = 27;

  // Configuration fields
  localparam int unsigned XI_W = 8;
  localparam int unsigned NEARFAR_W = 12;
  localparam int unsigned NEARFAR_SHIFT = 12;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC = 12;
  localparam int unsigned AGC_TARGET_W = 8;
  localparam int unsigned AGC_BLOCK = 256;
  localparam int unsigned R_W = 5;
  localparam int unsigned NMD_W = 4;
  localparam int unsigned PW_W = 5;
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned CAPACITY_W = 16;
  localparam int unsigned CAPACITY_RESET = 332;

  // Estimator and report
  localparam int unsigned CORDIC_ITERS = 16;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned TIMING_FRAC_BITS = 6;
  localparam int unsigned REPORT_W = 256;
  localparam int unsigned REPORT_BYTES = 32;

  // AXI and APB
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_MAX_OUTSTANDING = 16;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXIS_DATA_W = 32;

  typedef enum logic [1:0] {
    RATE_1M28 = 2'd0,
    RATE_2M56 = 2'd1,
    RATE_5M12 = 2'd2
  } rate_e;

  typedef enum logic [1:0] {
    NW_1024 = 2'd0,
    NW_2048 = 2'd1,
    NW_4096 = 2'd2
  } nw_e;

  typedef enum logic [1:0] {
    SEG_128 = 2'd0,
    SEG_256 = 2'd1,
    SEG_512 = 2'd2
  } seg_e;

  typedef enum logic [1:0] {
    END_REJECT = 2'd0,
    END_PTI    = 2'd1,
    END_MDP    = 2'd2
  } ending_e;

  typedef enum logic [3:0] {
    REASON_NONE         = 4'd0,
    REASON_MISSED       = 4'd1,
    REASON_TIMEOUT      = 4'd2,
    REASON_RECONFIGURED = 4'd3,
    REASON_DISABLED     = 4'd4,
    REASON_DUPLICATE    = 4'd5,
    REASON_DISPLACED    = 4'd6,
    REASON_NEARFAR      = 4'd7,
    REASON_RUNNING      = 4'd8
  } reason_e;

  // Active configuration of one carrier
  typedef struct packed {
    logic                    enable;
    rate_e                   rate;
    nw_e                     nw;
    seg_e                    m;
    logic [R_W-1:0]          r;
    logic [NMD_W-1:0]        nmd;
    logic [XI_W-1:0]         xi_cpre;
    logic [XI_W-1:0]         xi_cuw;
    logic [XI_W-1:0]         xi_ver;
    logic [NEARFAR_W-1:0]    nearfar;
    logic [AGC_TARGET_W-1:0] agc_target;
    logic                    agc_freeze;
    logic [GAIN_W-1:0]       agc_gain_init;
    logic [OFFSET_W-1:0]     window_offset;
    logic                    pair;
  } carrier_cfg_t;

  // Global configuration
  typedef struct packed {
    logic                  enable;
    logic                  dma_enable;
    logic [LFSR_W-1:0]     gold_code;
    logic [CAPACITY_W-1:0] capacity;
    logic [XI_W-1:0]       exclusion;
    logic [FRAC_W-1:0]     sidelobe;
    logic [2:0]            noise_shift;
    logic [STAT_W-1:0]     noise_floor;
    logic [AXI_ADDR_W-1:0] ring_base;
    logic [15:0]           ring_size;
    logic [15:0]           ring_rd;
    logic [15:0]           coal_count;
    logic [31:0]           coal_timer;
  } global_cfg_t;

  // Ring word write from the ingress
  typedef struct packed {
    logic                   valid;
    logic [CARRIER_W-1:0]   carrier;
    logic [REGION_W-1:0]    word;
    logic [RING_WORD_W-1:0] data;
  } smem_wr_t;

  // Ring word read request
  typedef struct packed {
    logic                 valid;
    logic [CARRIER_W-1:0] carrier;
    logic [REGION_W-1:0]  word;
    logic [7:0]           tag;
  } smem_req_t;

  typedef enum logic {
    SRC_SEARCH = 1'b0,
    SRC_VERIFY = 1'b1
  } smem_src_e;

  // Broadcast read bus, ring word straight from the bank multiplexer
  typedef struct packed {
    logic                   valid;
    smem_src_e              src;
    logic [7:0]             tag;
    logic [RING_WORD_W-1:0] data;
  } smem_rd_t;

  // Write position of one carrier
  typedef struct packed {
    logic                   active;
    logic [CHIP_POS_W-1:0]  chip;
    logic [RING_CHIP_W-1:0] ring;
  } wr_pos_t;

  // Slot start seen by the ingress
  typedef struct packed {
    logic                  valid;
    logic [CARRIER_W-1:0]  carrier;
    logic [SLOT_NUM_W-1:0] slot_num;
    logic [CHIP_POS_W-1:0] start_chip;
  } slot_evt_t;

  // Oldest chip still needed by a reader
  typedef struct packed {
    logic                  valid;
    logic [CHIP_POS_W-1:0] chip;
  } pin_t;

  // Segment-start code state
  typedef struct packed {
    logic [LFSR_W-1:0] gold_a;
    logic [LFSR_W-1:0] gold_b;
    logic [LFSR_W-1:0] cover_state;
  } code_state_t;

  // Job descriptor seen by the noise estimator and the peak manager
  typedef struct packed {
    logic                  valid;
    logic                  slot;
    logic [CARRIER_W-1:0]  carrier;
    logic [SLOT_NUM_W-1:0] slot_num;
    logic [CHIP_POS_W-1:0] start_chip;
    nw_e                   nw;
  } job_evt_t;

  // Search statistics, four signatures a cycle in order of h
  typedef struct packed {
    logic                   valid;
    logic                   slot;
    logic [HYP_W-1:0]       h;
    logic [1:0]             group;
    logic [3:0][STAT_W-1:0] t;
  } stat_t;

  // Carrier thresholds from the noise estimator
  typedef struct packed {
    logic              valid;
    logic [STAT_W-1:0] noise;
    logic [STAT_W-1:0] cpre;
    logic [STAT_W-1:0] cuw;
    logic [STAT_W-1:0] ver;
  } thr_t;

  // Candidate from the peak manager
  typedef struct packed {
    logic                  valid;
    logic [CARRIER_W-1:0]  carrier;
    logic [SIG_W-1:0]      sig;
    logic [HYP_W-1:0]      h;
    logic [STAT_W-1:0]     t;
    logic [SLOT_NUM_W-1:0] slot_num;
    logic [CHIP_POS_W-1:0] start_chip;
    logic [HALF_POS_W-1:0] pos;
  } cand_t;

  // Ownership entry, live context or tombstone
  typedef struct packed {
    logic                  valid;
    logic [CARRIER_W-1:0]  carrier;
    logic [SIG_W-1:0]      sig;
    logic [HALF_POS_W-1:0] pos;
  } own_t;

  // Ownership entry that suppressed a candidate
  localparam int unsigned OWN_IDX_W = 7;
  typedef struct packed {
    logic                 valid;
    logic [OWN_IDX_W-1:0] idx;
  } own_hit_t;

  // Context ending handed to the estimator
  typedef struct packed {
    logic [CTX_W-1:0]           ctx;
    logic [CARRIER_W-1:0]       carrier;
    logic [SIG_W-1:0]           sig;
    ending_e                    ending;
    seg_e                       m;
    logic [SLOT_NUM_W-1:0]      slot_num;
    logic [HYP_W-1:0]           h;
    logic [HALF_POS_W-1:0]      pos;
    logic [PW_W-1:0]            pw;
    logic [PW_W-1:0]            md;
    logic [STAT_W-1:0]          cpre;
    logic [STAT_W-1:0]          cuw;
    logic [STAT_W-1:0]          noise;
    logic [STAT_W-1:0]          acc_early;
    logic [STAT_W-1:0]          acc_ontime;
    logic [STAT_W-1:0]          acc_late;
    logic signed [ACC_DP_W-1:0] acc_dp_re;
    logic signed [ACC_DP_W-1:0] acc_dp_im;
    logic                       pair;
  } ending_t;

  // Counter increment for one carrier
  typedef struct packed {
    logic                 valid;
    logic [CARRIER_W-1:0] carrier;
    logic [7:0]           amount;
  } evt_t;

  // Beat of a pair that failed an order check
  typedef struct packed {
    logic              valid;
    logic [PAIR_W-1:0] pair;
  } pair_evt_t;

  // DMA state seen by the registers
  typedef struct packed {
    logic [15:0] wr_index;
    logic        halted;
    logic        busy;
    logic        error;
    logic        irq_count;
    logic        irq_timer;
    logic        drop;
    logic [31:0] reports;
  } dma_status_t;

  // Word length in chips
  function automatic logic [12:0] nw_chips(nw_e nw);
    case (nw)
      NW_1024: return 13'd1024;
      NW_2048: return 13'd2048;
      default: return 13'd4096;
    endcase
  endfunction

  // Segment length in chips
  function automatic logic [9:0] seg_chips(seg_e m);
    case (m)
      SEG_128: return 10'd128;
      SEG_256: return 10'd256;
      default: return 10'd512;
    endcase
  endfunction

  // Ring length in chips, two words plus the window
  function automatic logic [RING_CHIP_W-1:0] ring_chips(nw_e nw);
    return RING_CHIP_W'(2 * nw_chips(nw) + WINDOW_CHIPS);
  endfunction

  // Ring length in ring words
  function automatic logic [REGION_W-1:0] ring_words(nw_e nw);
    return REGION_W'((2 * nw_chips(nw) + WINDOW_CHIPS) / CHIPS_PER_WORD);
  endfunction

  // Half-chip position mask, 2 N_W - 1
  function automatic logic [HALF_POS_W-1:0] pos_mask(nw_e nw);
    return HALF_POS_W'(2 * nw_chips(nw) - 1);
  endfunction

  // Cycles per chip from the capacity register
  function automatic logic [CAPACITY_W-1:0] cycles_per_chip(logic [CAPACITY_W-1:0] capacity,
                                                            rate_e rate);
    case (rate)
      RATE_1M28: return capacity;
      RATE_2M56: return capacity >> 1;
      default:   return capacity >> 2;
    endcase
  endfunction

  // Gold A step, x^13 + x^4 + x^3 + x + 1
  function automatic logic [LFSR_W-1:0] gold_a_step(logic [LFSR_W-1:0] s);
    return {s[0] ^ s[1] ^ s[3] ^ s[4], s[LFSR_W-1:1]};
  endfunction

  // Gold B step, x^13 + x^10 + x^9 + x^7 + x^5 + x^4 + 1
  function automatic logic [LFSR_W-1:0] gold_b_step(logic [LFSR_W-1:0] s);
    return {s[0] ^ s[4] ^ s[5] ^ s[7] ^ s[9] ^ s[10], s[LFSR_W-1:1]};
  endfunction

  // Cover step, x^13 + x^5 + x^2 + x + 1
  function automatic logic [LFSR_W-1:0] cover_step(logic [LFSR_W-1:0] s);
    return {s[0] ^ s[1] ^ s[2] ^ s[5], s[LFSR_W-1:1]};
  endfunction

  // Advance all three generators by one chip
  function automatic code_state_t code_step(code_state_t s);
    code_state_t n;
    n.gold_a = gold_a_step(s.gold_a);
    n.gold_b = gold_b_step(s.gold_b);
    n.cover_state = cover_step(s.cover_state);
    return n;
  endfunction

  // Gold chip bit, 1 means -1
  function automatic logic gold_bit(code_state_t s);
    return s.gold_a[0] ^ s.gold_b[0];
  endfunction

  // Cover index k, the chip is j^k
  function automatic logic [1:0] cover_index(code_state_t s);
    return s.cover_state[1:0];
  endfunction

  // Walsh chip bit of signature s at phase p, 1 means -1
  function automatic logic walsh_bit(logic [SIG_W-1:0] sig, logic [3:0] phase);
    return ^(sig & phase);
  endfunction

  // Carrier index in a build that keeps state for fewer carriers. A reduced build folds the
  // carriers above its size onto the lower ones, and at full size the fold changes nothing.
  function automatic int unsigned fold_carrier(int unsigned carrier, int unsigned carriers);
    return carrier % carriers;
  endfunction

  // Secondary of a pair, an odd carrier whose configuration in force has PAIR set
  function automatic logic is_secondary(logic [CARRIER_W-1:0] carrier, carrier_cfg_t cfg);
    return carrier[0] && cfg.pair;
  endfunction

endpackage
