// Peak rules over the statistic stream

module nd_peak_rules
  import nd_pkg::*;
  import nd_peak_pkg::*;
#(
    parameter int unsigned STAT_LANES = LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    input beat_t              i_beat,
    input logic  [STAT_W-1:0] i_thr_cpre [NUM_JOB_STATES],
    input logic  [STAT_W-1:0] i_thr_near [NUM_JOB_STATES],
    input logic               i_thr_valid[NUM_JOB_STATES],
    input logic  [FRAC_W-1:0] i_sidelobe [NUM_JOB_STATES],

    input logic [LANES-1:0]                i_own,
    input logic [LANES-1:0][OWN_IDX_W-1:0] i_own_idx,

    output decision_t              o_dec,
    output logic      [STAT_W-1:0] o_tjob[NUM_JOB_STATES]
);

  localparam int unsigned T_AGES = 3;
  localparam int unsigned LO_AGES = 3;
  localparam int unsigned LM_AGES = 4;
  localparam int unsigned M_AGES = 4;
  localparam int unsigned SIDE_PROD_W = STAT_W + FRAC_W;

  typedef logic [LANES-1:0][STAT_W-1:0] group_t;

  // Per job state history of each group, packed so that synthesis keeps it in flops
  logic [NUM_JOB_STATES-1:0][GROUPS-1:0][T_AGES-1:0][STAT_LANES-1:0][STAT_W-1:0] t_hist_r;
  logic [NUM_JOB_STATES-1:0][GROUPS-1:0][LM_AGES-1:0][STAT_LANES-1:0] lm_hist_r;
  logic [NUM_JOB_STATES-1:0][GROUPS-1:0][LO_AGES-1:0][STAT_LANES-1:0] lo_hist_r;

  // Per job state group maxima
  logic [STAT_W-1:0] m_acc_r[NUM_JOB_STATES];
  logic [STAT_W-1:0] m_hist_r[NUM_JOB_STATES][M_AGES];

  // Register the beat
  beat_t beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_r <= '0;
    else beat_r <= i_beat;
  end

  // Read the history of the beat's group
  group_t             t_now;
  group_t             t_prev;
  group_t             t_prev2;
  group_t             t_x;
  logic   [LANES-1:0] lm_x;
  logic   [LANES-1:0] lm_lo;
  logic   [LANES-1:0] lo_x;
  logic   [HYP_W-1:0] h;

  assign h = beat_r.h;

  // Read zeros in the lanes that a reduced build drops
  always_comb begin
    t_now   = '0;
    t_prev  = '0;
    t_prev2 = '0;
    t_x     = '0;
    lm_x    = '0;
    lm_lo   = '0;
    lo_x    = '0;
    for (int i = 0; i < STAT_LANES; i++) begin
      t_now[i]   = beat_r.t[i];
      t_prev[i]  = t_hist_r[beat_r.slot][beat_r.group][0][i];
      t_prev2[i] = t_hist_r[beat_r.slot][beat_r.group][1][i];
      t_x[i]     = t_hist_r[beat_r.slot][beat_r.group][2][i];
      if (h >= 8'd3) lm_x[i] = lm_hist_r[beat_r.slot][beat_r.group][1][i];
      if (h >= 8'd5) lm_lo[i] = lm_hist_r[beat_r.slot][beat_r.group][3][i];
      lo_x[i] = lo_hist_r[beat_r.slot][beat_r.group][2][i];
    end
  end

  // Compare with two half-chips earlier now, so that only three ages of T are kept
  logic [STAT_LANES-1:0] lo_now;

  always_comb begin
    for (int i = 0; i < STAT_LANES; i++) lo_now[i] = t_prev2[i] >= t_now[i];
  end

  // Test the previous hypothesis for a local maximum
  logic [LANES-1:0] lm_new;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (h == 8'd0 || h > 8'(LAST_HYP + 1)) lm_new[i] = 1'b0;
      else begin
        lm_new[i] = 1'b1;
        if (h > 8'd1 && !(t_prev[i] > t_prev2[i])) lm_new[i] = 1'b0;
        if (h <= 8'(LAST_HYP) && !(t_prev[i] >= t_now[i])) lm_new[i] = 1'b0;
      end
    end
  end

  // Shift the history, written by constant index so that it stays in flops
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (beat_r.valid && beat_r.slot == 1'(j) && beat_r.group == 2'(g)) begin
          t_hist_r[j][g][0] <= t_now[STAT_LANES-1:0];
          for (int k = 1; k < T_AGES; k++) t_hist_r[j][g][k] <= t_hist_r[j][g][k-1];
          lm_hist_r[j][g][0] <= lm_new[STAT_LANES-1:0];
          for (int k = 1; k < LM_AGES; k++) lm_hist_r[j][g][k] <= lm_hist_r[j][g][k-1];
          lo_hist_r[j][g][0] <= lo_now;
          for (int k = 1; k < LO_AGES; k++) lo_hist_r[j][g][k] <= lo_hist_r[j][g][k-1];
        end
      end
    end
  end

  // Compare the hypothesis under decision with its neighbours. The beat at h decides
  // x = h-3, the first hypothesis whose merge neighbours are all known.
  typedef struct packed {
    logic             valid;
    logic             slot;
    logic             epoch;
    logic [HYP_W-1:0] h;
    logic [1:0]       group;
  } tag_t;

  tag_t                s2_r;
  group_t              s2_tx_r;
  logic   [ LANES-1:0] s2_lm_x_r;
  logic   [ LANES-1:0] s2_lm_lo_r;
  logic   [ LANES-1:0] s2_lm_hi_r;
  logic   [ LANES-1:0] s2_lo_wins_r;
  logic   [ LANES-1:0] s2_hi_wins_r;
  logic   [ LANES-1:0] s2_thr_ok_r;
  logic   [STAT_W-1:0] s2_pair_r    [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_r.valid <= 1'b0;
    else s2_r.valid <= beat_r.valid;
  end

  always_ff @(posedge i_clk) begin
    s2_r.slot    <= beat_r.slot;
    s2_r.epoch   <= beat_r.epoch;
    s2_r.h       <= beat_r.h;
    s2_r.group   <= beat_r.group;
    s2_tx_r      <= t_x;
    s2_lm_x_r    <= lm_x;
    s2_lm_lo_r   <= lm_lo;
    s2_lm_hi_r   <= lm_new;
    s2_lo_wins_r <= lo_x;
    // Passing both thresholds is passing the larger of them
    for (int i = 0; i < LANES; i++) begin
      s2_hi_wins_r[i] <= t_prev[i] > t_x[i];
      s2_thr_ok_r[i]  <= t_x[i] > i_thr_cpre[beat_r.slot] && t_x[i] > i_thr_near[beat_r.slot];
    end
    for (int p = 0; p < 2; p++) begin
      s2_pair_r[p] <= (t_now[2*p] > t_now[2*p+1]) ? t_now[2*p] : t_now[2*p+1];
    end
  end

  // Decision flags carried down the pipeline
  typedef struct packed {
    logic                         slot;
    logic                         epoch;
    logic [HYP_W-1:0]             h;
    logic [1:0]                   group;
    logic [LANES-1:0][STAT_W-1:0] tx;
    logic [LANES-1:0]             keep;
    logic [LANES-1:0]             thr_ok;
  } flags_t;

  logic                s3_valid_r;
  flags_t              s3_r;
  logic   [STAT_W-1:0] s3_group_max_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_r.valid;
  end

  always_ff @(posedge i_clk) begin
    s3_r.slot      <= s2_r.slot;
    s3_r.epoch     <= s2_r.epoch;
    s3_r.h         <= s2_r.h;
    s3_r.group     <= s2_r.group;
    s3_r.tx        <= s2_tx_r;
    s3_r.keep      <= s2_lm_x_r & ~(s2_lm_lo_r & s2_lo_wins_r) & ~(s2_lm_hi_r & s2_hi_wins_r);
    s3_r.thr_ok    <= s2_thr_ok_r;
    s3_group_max_r <= (s2_pair_r[0] > s2_pair_r[1]) ? s2_pair_r[0] : s2_pair_r[1];
  end

  // Reduce the hypothesis maximum over the four groups
  logic [STAT_W-1:0] m_now;
  logic [STAT_W-1:0] m_near[3];

  assign m_now = (s3_r.group == 2'd0 || s3_group_max_r > m_acc_r[s3_r.slot]) ?
      s3_group_max_r : m_acc_r[s3_r.slot];

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      m_near[k] = (s3_r.h >= 8'(k + 2)) ? m_hist_r[s3_r.slot][k+1] : '0;
    end
  end

  // Keep the largest statistic of each job, from its first beat on
  logic [STAT_W-1:0] tjob_r[NUM_JOB_STATES];

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      if ((s3_r.h == '0 && s3_r.group == '0) || s3_group_max_r > tjob_r[s3_r.slot]) begin
        tjob_r[s3_r.slot] <= s3_group_max_r;
      end
    end
  end

  assign o_tjob = tjob_r;

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      m_acc_r[s3_r.slot] <= m_now;
      if (s3_r.group == 2'd3) begin
        m_hist_r[s3_r.slot][0] <= m_now;
        for (int k = 1; k < M_AGES; k++) m_hist_r[s3_r.slot][k] <= m_hist_r[s3_r.slot][k-1];
      end
    end
  end

  // Take the maximum over x-1 to x+1 in two levels
  logic                               s4_valid_r;
  flags_t                             s4_r;
  logic   [STAT_W-1:0]                s4_m_r       [3];

  logic                               s5_valid_r;
  flags_t                             s5_r;
  logic   [STAT_W-1:0]                s5_m_low_r;
  logic   [STAT_W-1:0]                s5_m_high_r;
  logic   [ LANES-1:0]                s5_own_r;
  logic   [ LANES-1:0][OWN_IDX_W-1:0] s5_own_idx_r;

  logic                               s6_valid_r;
  flags_t                             s6_r;
  logic   [STAT_W-1:0]                s6_tmax_r;
  logic   [ LANES-1:0]                s6_own_r;
  logic   [ LANES-1:0][OWN_IDX_W-1:0] s6_own_idx_r;

  logic                               s7_valid_r;
  flags_t                             s7_r;
  logic   [STAT_W-1:0]                s7_side_r;
  logic   [ LANES-1:0]                s7_own_r;
  logic   [ LANES-1:0][OWN_IDX_W-1:0] s7_own_idx_r;

  logic                               s8_valid_r;
  flags_t                             s8_r;
  logic   [ LANES-1:0]                s8_side_ok_r;
  logic   [ LANES-1:0]                s8_own_r;
  logic   [ LANES-1:0][OWN_IDX_W-1:0] s8_own_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
      s7_valid_r <= 1'b0;
      s8_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
      s7_valid_r <= s6_valid_r;
      s8_valid_r <= s7_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    // Latch the neighbour maxima
    s4_r <= s3_r;
    for (int k = 0; k < 3; k++) s4_m_r[k] <= m_near[k];

    // Pair x-1 with x
    s5_r <= s4_r;
    s5_m_low_r <= (s4_m_r[2] > s4_m_r[1]) ? s4_m_r[2] : s4_m_r[1];
    s5_m_high_r <= s4_m_r[0];
    s5_own_r <= i_own;
    s5_own_idx_r <= i_own_idx;

    // Add x+1
    s6_r <= s5_r;
    s6_tmax_r <= (s5_m_low_r > s5_m_high_r) ? s5_m_low_r : s5_m_high_r;
    s6_own_r <= s5_own_r;
    s6_own_idx_r <= s5_own_idx_r;

    // Scale by the sidelobe fraction
    s7_r <= s6_r;
    s7_side_r <= STAT_W'((SIDE_PROD_W'(s6_tmax_r) * SIDE_PROD_W'(i_sidelobe[s6_r.slot])) >> FRAC_W);
    s7_own_r <= s6_own_r;
    s7_own_idx_r <= s6_own_idx_r;

    // Reject sidelobes
    s8_r <= s7_r;
    for (int i = 0; i < LANES; i++) begin
      s8_side_ok_r[i] <= s7_r.tx[i] >= s7_side_r;
    end
    s8_own_r     <= s7_own_r;
    s8_own_idx_r <= s7_own_idx_r;
  end

  // Combine the rules and split owned candidates
  logic [LANES-1:0] pass;

  assign pass = (s8_valid_r && s8_r.h >= 8'(FLUSH_HYPS) && i_thr_valid[s8_r.slot]) ?
      (s8_r.keep & s8_r.thr_ok & s8_side_ok_r) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_dec.valid <= 1'b0;
    else o_dec.valid <= s8_valid_r && s8_r.h >= 8'(FLUSH_HYPS);
  end

  always_ff @(posedge i_clk) begin
    o_dec.slot    <= s8_r.slot;
    o_dec.epoch   <= s8_r.epoch;
    o_dec.h       <= s8_r.h - 8'(FLUSH_HYPS);
    o_dec.group   <= s8_r.group;
    o_dec.cand    <= pass & ~s8_own_r;
    o_dec.hit     <= pass & s8_own_r;
    o_dec.hit_idx <= s8_own_idx_r;
    o_dec.t       <= s8_r.tx;
  end

`ifndef SYNTHESIS
  // Check stage three only follows stage two
  a_s3_follows_s2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> $past(s2_r.valid));

  // The groups of one hypothesis arrive in order
  a_group_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_r.valid && s2_r.group != 2'd0 && s3_valid_r && s3_r.slot == s2_r.slot |->
      s2_r.group == s3_r.group + 2'd1);

  // A passing statistic is either a candidate or owned
  a_cand_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec.valid |-> (o_dec.cand & o_dec.hit) == '0);
`endif

endmodule
