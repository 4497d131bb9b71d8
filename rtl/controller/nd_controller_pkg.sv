// Multi-dwell controller types

package nd_controller_pkg;

  import nd_pkg::*;

  // Longest timeout, 17 words x 4096 chips x 65535 cycles a chip (CAPACITY 0xFFFF at 1.28 Mcps)
  localparam longint unsigned TIMEOUT_MAX = 64'(17) * 64'(4096) * 64'(2 ** CAPACITY_W - 1);

  // Timer stamps compare by the sign of their difference, so the range is twice the timeout
  localparam int unsigned TIME_W = $clog2(TIMEOUT_MAX) + 1;

  // Reach of the near-far check in half-chips
  localparam int unsigned NEARFAR_SPAN = 192;

  // Near-far scale product, before the shift
  localparam int unsigned NEARFAR_PROD_W = NEARFAR_W + STAT_W;

  // Context fields fixed at allocation
  typedef struct packed {
    seg_e                  m;
    nw_e                   nw;
    logic [R_W-1:0]        r;
    logic [NMD_W-1:0]      nmd;
    logic [SLOT_NUM_W-1:0] slot_num;
    logic [HYP_W-1:0]      h;
    logic [CHIP_POS_W-1:0] cap;
  } ctx_static_t;

  // Context fields updated at each word end
  typedef struct packed {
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
  } ctx_dynamic_t;

  // Candidate allocation
  typedef enum logic [2:0] {
    ALLOC_IDLE     = 3'd0,
    ALLOC_CHECK    = 3'd1,
    ALLOC_DECIDE   = 3'd2,
    ALLOC_ACCEPT   = 3'd3,
    ALLOC_WAIT     = 3'd4,
    ALLOC_DISPLACE = 3'd5
  } alloc_state_e;

  // Outcome of one word end
  typedef enum logic [2:0] {
    DWELL_PASS    = 3'd0,
    DWELL_MISS    = 3'd1,
    DWELL_PTI     = 3'd2,
    DWELL_MDP     = 3'd3,
    DWELL_REJECT  = 3'd4,
    DWELL_RUNNING = 3'd5
  } dwell_e;

  // Unsigned saturating add
  function automatic logic [STAT_W-1:0] add_sat_u(logic [STAT_W-1:0] a, logic [STAT_W-1:0] b);
    logic [STAT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[STAT_W] ? '1 : sum[STAT_W-1:0];
  endfunction

  // Add one word's DPDI sum to the accumulator. At most R = 16 words add their sums of at most
  // 2^31 a part, so the 36-bit sum cannot overflow and needs no saturation.
  function automatic logic signed [ACC_DP_W-1:0] add_dp(logic signed [ACC_DP_W-1:0] acc,
                                                        logic signed [DPDI_W-1:0] word);
    return acc + ACC_DP_W'(word);
  endfunction

  // Circular distance of two half-chip positions within span
  function automatic logic pos_within(logic [HALF_POS_W-1:0] a, logic [HALF_POS_W-1:0] b,
                                      logic [HALF_POS_W-1:0] mask, int unsigned span);
    logic [HALF_POS_W-1:0] d;
    d = (a - b) & mask;
    return (d <= HALF_POS_W'(span)) || (d >= mask - HALF_POS_W'(span - 1));
  endfunction

  // Near-far scaled value of a Cpre level
  function automatic logic [STAT_W-1:0] nearfar_scale(logic [NEARFAR_W-1:0] nearfar,
                                                      logic [STAT_W-1:0] level);
    logic [NEARFAR_PROD_W-1:0] product;
    product = NEARFAR_PROD_W'(nearfar) * NEARFAR_PROD_W'(level);
    return STAT_W'(product >> NEARFAR_SHIFT);
  endfunction

endpackage
