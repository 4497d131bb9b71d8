// Noise estimator

module nd_noise
  import nd_pkg::*;
  import nd_peak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input carrier_cfg_t i_cfg    [NUM_CARRIERS],
    // Only the noise fields of the global configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input global_cfg_t  i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_restart[NUM_CARRIERS],

    // Only the job state and carrier of the descriptor are used
    /* verilator lint_off UNUSEDSIGNAL */
    input job_evt_t  i_job_evt,
    input stat_t     i_stat,
    /* verilator lint_on UNUSEDSIGNAL */
    input job_mark_t i_job_end,
    input job_mark_t i_job_abort,

    output thr_t      o_thr      [NUM_CARRIERS],
    output job_mark_t o_job_quiet
);

  localparam int unsigned LIMIT_PROD_W = STAT_W + XI_W;
  localparam int unsigned LIMIT_W = LIMIT_PROD_W - 4;
  localparam int unsigned TWO_SUM_W = STAT_W + 1;
  localparam int unsigned BEAT_W = STAT_W + 2;
  localparam int unsigned PART_W = MEAN_SPLIT + 16;
  localparam int unsigned PROD_FULL_W = NOISE_SUM_W + 16;
  localparam int unsigned MEAN_W = STAT_W + 1;
  localparam int unsigned END_DELAY = 6;
  localparam logic [STAT_W-1:0] STAT_MAX = '1;
  localparam logic [15:0] RECIP = 16'(NOISE_RECIP);

  // Register the inputs
  typedef struct packed {
    logic                         valid;
    logic                         slot;
    logic [LANES-1:0][STAT_W-1:0] t;
  } stat_in_t;

  typedef struct packed {
    logic                 valid;
    logic                 slot;
    logic [CARRIER_W-1:0] carrier;
  } evt_in_t;

  stat_in_t  stat_r;
  evt_in_t   evt_r;
  job_mark_t end_r;
  job_mark_t abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r.valid <= 1'b0;
      evt_r.valid  <= 1'b0;
      end_r        <= '0;
      abort_r      <= '0;
    end else begin
      stat_r.valid <= i_stat.valid;
      evt_r.valid  <= i_job_evt.valid;
      end_r        <= i_job_end;
      abort_r      <= i_job_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    stat_r.slot   <= i_stat.slot;
    stat_r.t      <= i_stat.t;
    evt_r.slot    <= i_job_evt.slot;
    evt_r.carrier <= i_job_evt.carrier;
  end

  // Carrier estimates
  logic [      STAT_W-1:0] est_r        [  NUM_CARRIERS];
  logic                    valid_r      [  NUM_CARRIERS];

  // Job states
  logic                    job_active_r [NUM_JOB_STATES];
  logic                    job_drop_r   [NUM_JOB_STATES];
  logic                    job_fresh_r  [NUM_JOB_STATES];
  logic [   CARRIER_W-1:0] job_carrier_r[NUM_JOB_STATES];
  logic                    job_valid_r  [NUM_JOB_STATES];
  logic [      STAT_W-1:0] job_est_r    [NUM_JOB_STATES];
  logic [      STAT_W-1:0] job_limit_r  [NUM_JOB_STATES];
  logic [ NOISE_SUM_W-1:0] sum_cens_r   [NUM_JOB_STATES];
  logic [ NOISE_SUM_W-1:0] sum_unc_r    [NUM_JOB_STATES];
  logic [STAT_COUNT_W-1:0] excl_r       [NUM_JOB_STATES];

  // Take a statistic only while its job runs
  logic                    stat_take;
  logic                    stat_first;

  assign stat_take  = stat_r.valid && job_active_r[stat_r.slot] && !job_drop_r[stat_r.slot];
  assign stat_first = stat_take && job_fresh_r[stat_r.slot];

  // Track job states
  logic end_take;

  assign end_take = end_r.valid && job_active_r[end_r.slot];

  // A restart drops the job at once, but the job state stays held until the job's end or abort,
  // because the passes already issued still deliver their statistics up to then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        job_active_r[j] <= 1'b0;
        job_drop_r[j]   <= 1'b0;
        job_fresh_r[j]  <= 1'b0;
      end
    end else begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        if (evt_r.valid && evt_r.slot == 1'(j)) begin
          job_active_r[j] <= 1'b1;
          job_drop_r[j]   <= 1'b0;
          job_fresh_r[j]  <= 1'b1;
        end else if ((abort_r.valid && abort_r.slot == 1'(j)) ||
                     (end_take && end_r.slot == 1'(j))) begin
          job_active_r[j] <= 1'b0;
          job_drop_r[j]   <= 1'b0;
        end else if (job_active_r[j] && i_restart[job_carrier_r[j]]) begin
          job_drop_r[j] <= 1'b1;
        end else if (stat_first && stat_r.slot == 1'(j)) begin
          job_fresh_r[j] <= 1'b0;
        end
      end
    end
  end

  // Capture the job's estimate at its first statistic
  logic               lim_valid_r;
  logic               lim_slot_r;
  logic [LIMIT_W-1:0] lim_prod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lim_valid_r <= 1'b0;
    else lim_valid_r <= stat_first;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NUM_JOB_STATES; j++) job_carrier_r[j] <= '0;
    end else if (evt_r.valid) begin
      job_carrier_r[evt_r.slot] <= evt_r.carrier;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stat_first) begin
      job_est_r[stat_r.slot]   <= est_r[job_carrier_r[stat_r.slot]];
      job_valid_r[stat_r.slot] <= valid_r[job_carrier_r[stat_r.slot]];
    end
    lim_slot_r <= stat_r.slot;
    lim_prod_r <= LIMIT_W'((LIMIT_PROD_W'(est_r[job_carrier_r[stat_r.slot]]) *
        LIMIT_PROD_W'(i_glb.exclusion)) >> 4);
  end

  // Saturate the censoring limit
  always_ff @(posedge i_clk) begin
    if (lim_valid_r) begin
      if (lim_prod_r[LIMIT_W-1:STAT_W] != '0) job_limit_r[lim_slot_r] <= STAT_MAX;
      else job_limit_r[lim_slot_r] <= lim_prod_r[STAT_W-1:0];
    end
  end

  // Delay the statistics until the limit is ready
  logic                         d1_valid_r;
  logic                         d1_slot_r;
  logic                         d1_first_r;
  logic [LANES-1:0][STAT_W-1:0] d1_t_r;
  logic                         d2_valid_r;
  logic                         d2_slot_r;
  logic                         d2_first_r;
  logic [LANES-1:0][STAT_W-1:0] d2_t_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= stat_take;
      d2_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d1_slot_r  <= stat_r.slot;
    d1_first_r <= stat_first;
    d1_t_r     <= stat_r.t;
    d2_slot_r  <= d1_slot_r;
    d2_first_r <= d1_first_r;
    d2_t_r     <= d1_t_r;
  end

  // Censor against the limit
  logic                         c1_valid_r;
  logic                         c1_slot_r;
  logic                         c1_first_r;
  logic [LANES-1:0][STAT_W-1:0] c1_cens_r;
  logic [LANES-1:0][STAT_W-1:0] c1_unc_r;
  logic [LANES-1:0]             c1_excl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c1_valid_r <= 1'b0;
    else c1_valid_r <= d2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    c1_slot_r  <= d2_slot_r;
    c1_first_r <= d2_first_r;
    c1_unc_r   <= d2_t_r;
    for (int i = 0; i < LANES; i++) begin
      c1_excl_r[i] <= d2_t_r[i] > job_limit_r[d2_slot_r];
      c1_cens_r[i] <= (d2_t_r[i] > job_limit_r[d2_slot_r]) ? job_est_r[d2_slot_r] : d2_t_r[i];
    end
  end

  // Add pairs
  logic                      c2_valid_r;
  logic                      c2_slot_r;
  logic                      c2_first_r;
  logic [1:0][TWO_SUM_W-1:0] c2_cens_r;
  logic [1:0][TWO_SUM_W-1:0] c2_unc_r;
  logic [2:0]                c2_excl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c2_valid_r <= 1'b0;
    else c2_valid_r <= c1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    c2_slot_r  <= c1_slot_r;
    c2_first_r <= c1_first_r;
    for (int p = 0; p < 2; p++) begin
      c2_cens_r[p] <= TWO_SUM_W'(c1_cens_r[2*p]) + TWO_SUM_W'(c1_cens_r[2*p+1]);
      c2_unc_r[p]  <= TWO_SUM_W'(c1_unc_r[2*p]) + TWO_SUM_W'(c1_unc_r[2*p+1]);
    end
    c2_excl_r <= 3'(c1_excl_r[0]) + 3'(c1_excl_r[1]) + 3'(c1_excl_r[2]) + 3'(c1_excl_r[3]);
  end

  // Add the beat
  logic              c3_valid_r;
  logic              c3_slot_r;
  logic              c3_first_r;
  logic [BEAT_W-1:0] c3_cens_r;
  logic [BEAT_W-1:0] c3_unc_r;
  logic [       2:0] c3_excl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c3_valid_r <= 1'b0;
    else c3_valid_r <= c2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    c3_slot_r  <= c2_slot_r;
    c3_first_r <= c2_first_r;
    c3_cens_r  <= BEAT_W'(c2_cens_r[0]) + BEAT_W'(c2_cens_r[1]);
    c3_unc_r   <= BEAT_W'(c2_unc_r[0]) + BEAT_W'(c2_unc_r[1]);
    c3_excl_r  <= c2_excl_r;
  end

  // Accumulate the job sums
  always_ff @(posedge i_clk) begin
    if (c3_valid_r) begin
      if (c3_first_r) begin
        sum_cens_r[c3_slot_r] <= NOISE_SUM_W'(c3_cens_r);
        sum_unc_r[c3_slot_r]  <= NOISE_SUM_W'(c3_unc_r);
        excl_r[c3_slot_r]     <= STAT_COUNT_W'(c3_excl_r);
      end else begin
        sum_cens_r[c3_slot_r] <= sum_cens_r[c3_slot_r] + NOISE_SUM_W'(c3_cens_r);
        sum_unc_r[c3_slot_r]  <= sum_unc_r[c3_slot_r] + NOISE_SUM_W'(c3_unc_r);
        excl_r[c3_slot_r]     <= excl_r[c3_slot_r] + STAT_COUNT_W'(c3_excl_r);
      end
    end
  end

  // Carry the job end behind its last statistic
  typedef struct packed {
    logic                 slot;
    logic [CARRIER_W-1:0] carrier;
    logic                 seen;
    logic                 valid;
    logic [STAT_W-1:0]    est;
  } mark_t;

  logic  mark_valid_r[END_DELAY];
  mark_t mark_r      [END_DELAY];
  mark_t mark_in;

  assign mark_in.slot    = end_r.slot;
  assign mark_in.carrier = job_carrier_r[end_r.slot];
  assign mark_in.seen    = !job_fresh_r[end_r.slot];
  assign mark_in.valid   = job_valid_r[end_r.slot];
  assign mark_in.est     = job_est_r[end_r.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < END_DELAY; k++) mark_valid_r[k] <= 1'b0;
    end else begin
      mark_valid_r[0] <= end_take && !job_drop_r[end_r.slot] && !i_restart[mark_in.carrier];
      for (int k = 1; k < END_DELAY; k++) begin
        mark_valid_r[k] <= mark_valid_r[k-1] && !i_restart[mark_r[k-1].carrier];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mark_r[0] <= mark_in;
    for (int k = 1; k < END_DELAY; k++) mark_r[k] <= mark_r[k-1];
  end

  // Decide the update rule at the job end
  mark_t mark;
  logic  mark_live;
  logic  mark_restart;

  assign mark         = mark_r[END_DELAY-1];
  assign mark_live    = mark_valid_r[END_DELAY-1] && !i_restart[mark.carrier];
  assign mark_restart = !mark.valid || (excl_r[mark.slot] > STAT_COUNT_W'(EXCLUDE_LIMIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_job_quiet <= '0;
    else begin
      o_job_quiet.valid <= mark_live && (!mark.seen || mark_restart);
      o_job_quiet.slot  <= mark.slot;
    end
  end

  // Update the estimate
  logic                          u0_valid_r;
  logic        [  CARRIER_W-1:0] u0_carrier_r;
  logic                          u0_restart_r;
  logic        [     STAT_W-1:0] u0_est_r;
  logic        [NOISE_SUM_W-1:0] u0_cens_r;
  logic        [NOISE_SUM_W-1:0] u0_unc_r;

  logic                          u1_valid_r;
  logic        [  CARRIER_W-1:0] u1_carrier_r;
  logic                          u1_restart_r;
  logic        [     STAT_W-1:0] u1_est_r;
  logic        [     PART_W-1:0] u1_cens_lo_r;
  logic        [     PART_W-1:0] u1_cens_hi_r;
  logic        [     PART_W-1:0] u1_unc_lo_r;
  logic        [     PART_W-1:0] u1_unc_hi_r;

  logic                          u2_valid_r;
  logic        [  CARRIER_W-1:0] u2_carrier_r;
  logic                          u2_restart_r;
  logic        [     STAT_W-1:0] u2_est_r;
  logic        [     MEAN_W-1:0] u2_cens_r;
  logic        [     MEAN_W-1:0] u2_unc_r;

  logic                          u3_valid_r;
  logic        [  CARRIER_W-1:0] u3_carrier_r;
  logic                          u3_restart_r;
  logic        [     STAT_W-1:0] u3_est_r;
  logic        [     STAT_W-1:0] u3_unc_r;
  logic signed [     MEAN_W-1:0] u3_diff_r;

  logic                          u4_valid_r;
  logic        [  CARRIER_W-1:0] u4_carrier_r;
  logic                          u4_restart_r;
  logic        [     STAT_W-1:0] u4_est_r;
  logic        [     STAT_W-1:0] u4_unc_r;
  logic signed [     MEAN_W-1:0] u4_step_r;

  logic                          u5_valid_r;
  logic        [  CARRIER_W-1:0] u5_carrier_r;
  logic        [     STAT_W-1:0] u5_value_r;

  logic                          u6_valid_r;
  logic        [  CARRIER_W-1:0] u6_carrier_r;
  logic        [     STAT_W-1:0] u6_est_r;
  logic        [       XI_W-1:0] u6_xi_cpre_r;
  logic        [       XI_W-1:0] u6_xi_cuw_r;
  logic        [       XI_W-1:0] u6_xi_ver_r;

  logic                          u7_valid_r;
  logic        [  CARRIER_W-1:0] u7_carrier_r;
  logic        [     STAT_W-1:0] u7_est_r;
  logic        [    LIMIT_W-1:0] u7_cpre_r;
  logic        [    LIMIT_W-1:0] u7_cuw_r;
  logic        [    LIMIT_W-1:0] u7_ver_r;

  logic        [     STAT_W-1:0] cens_mean;
  logic        [     STAT_W-1:0] unc_mean;
  logic        [     STAT_W-1:0] floor_value;

  assign cens_mean = u2_cens_r[STAT_W] ? STAT_MAX : u2_cens_r[STAT_W-1:0];
  assign unc_mean = u2_unc_r[STAT_W] ? STAT_MAX : u2_unc_r[STAT_W-1:0];
  assign floor_value = i_glb.noise_floor;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u0_valid_r <= 1'b0;
      u1_valid_r <= 1'b0;
      u2_valid_r <= 1'b0;
      u3_valid_r <= 1'b0;
      u4_valid_r <= 1'b0;
      u5_valid_r <= 1'b0;
      u6_valid_r <= 1'b0;
      u7_valid_r <= 1'b0;
    end else begin
      u0_valid_r <= mark_live && mark.seen;
      u1_valid_r <= u0_valid_r && !i_restart[u0_carrier_r];
      u2_valid_r <= u1_valid_r && !i_restart[u1_carrier_r];
      u3_valid_r <= u2_valid_r && !i_restart[u2_carrier_r];
      u4_valid_r <= u3_valid_r && !i_restart[u3_carrier_r];
      u5_valid_r <= u4_valid_r && !i_restart[u4_carrier_r];
      u6_valid_r <= u5_valid_r && !i_restart[u5_carrier_r];
      u7_valid_r <= u6_valid_r && !i_restart[u6_carrier_r];
    end
  end

  always_ff @(posedge i_clk) begin
    // Latch the job sums
    u0_carrier_r <= mark.carrier;
    u0_restart_r <= mark_restart;
    u0_est_r <= mark.est;
    u0_cens_r <= sum_cens_r[mark.slot];
    u0_unc_r <= sum_unc_r[mark.slot];

    // Multiply both halves by the reciprocal
    u1_carrier_r <= u0_carrier_r;
    u1_restart_r <= u0_restart_r;
    u1_est_r <= u0_est_r;
    u1_cens_lo_r <= u0_cens_r[MEAN_SPLIT-1:0] * RECIP;
    u1_cens_hi_r <= u0_cens_r[NOISE_SUM_W-1:MEAN_SPLIT] * RECIP;
    u1_unc_lo_r <= u0_unc_r[MEAN_SPLIT-1:0] * RECIP;
    u1_unc_hi_r <= u0_unc_r[NOISE_SUM_W-1:MEAN_SPLIT] * RECIP;

    // Join the halves and shift
    u2_carrier_r <= u1_carrier_r;
    u2_restart_r <= u1_restart_r;
    u2_est_r <= u1_est_r;
    u2_cens_r    <= MEAN_W'(((PROD_FULL_W'(u1_cens_hi_r) << MEAN_SPLIT) +
        PROD_FULL_W'(u1_cens_lo_r)) >> NOISE_RECIP_SHIFT);
    u2_unc_r     <= MEAN_W'(((PROD_FULL_W'(u1_unc_hi_r) << MEAN_SPLIT) +
        PROD_FULL_W'(u1_unc_lo_r)) >> NOISE_RECIP_SHIFT);

    // Form the signed difference
    u3_carrier_r <= u2_carrier_r;
    u3_restart_r <= u2_restart_r;
    u3_est_r <= u2_est_r;
    u3_unc_r <= unc_mean;
    u3_diff_r <= $signed({1'b0, cens_mean}) - $signed({1'b0, u2_est_r});

    // Scale the difference by the smoothing shift
    u4_carrier_r <= u3_carrier_r;
    u4_restart_r <= u3_restart_r;
    u4_est_r <= u3_est_r;
    u4_unc_r <= u3_unc_r;
    u4_step_r <= u3_diff_r >>> i_glb.noise_shift;

    // Add the step, or restart from the uncensored mean
    u5_carrier_r <= u4_carrier_r;
    if (u4_restart_r) u5_value_r <= u4_unc_r;
    else u5_value_r <= STAT_W'($signed({1'b0, u4_est_r}) + u4_step_r);

    // Apply the floor, and fetch the carrier's factors ahead of the multiply
    u6_carrier_r <= u5_carrier_r;
    u6_xi_cpre_r <= i_cfg[u5_carrier_r].xi_cpre;
    u6_xi_cuw_r  <= i_cfg[u5_carrier_r].xi_cuw;
    u6_xi_ver_r  <= i_cfg[u5_carrier_r].xi_ver;
    u6_est_r     <= (u5_value_r < floor_value) ? floor_value : u5_value_r;

    // Multiply by the detection factors
    u7_carrier_r <= u6_carrier_r;
    u7_est_r     <= u6_est_r;
    u7_cpre_r    <= LIMIT_W'((LIMIT_PROD_W'(u6_est_r) * LIMIT_PROD_W'(u6_xi_cpre_r)) >> 4);
    u7_cuw_r     <= LIMIT_W'((LIMIT_PROD_W'(u6_est_r) * LIMIT_PROD_W'(u6_xi_cuw_r)) >> 4);
    u7_ver_r     <= LIMIT_W'((LIMIT_PROD_W'(u6_est_r) * LIMIT_PROD_W'(u6_xi_ver_r)) >> 4);
  end

  // Store the estimates and thresholds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        est_r[c]   <= '0;
        valid_r[c] <= 1'b0;
        o_thr[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (i_restart[c]) begin
          est_r[c]   <= '0;
          valid_r[c] <= 1'b0;
          o_thr[c]   <= '0;
        end else begin
          if (u6_valid_r && u6_carrier_r == CARRIER_W'(c)) begin
            est_r[c]   <= u6_est_r;
            valid_r[c] <= 1'b1;
          end
          if (u7_valid_r && u7_carrier_r == CARRIER_W'(c)) begin
            o_thr[c].valid <= 1'b1;
            o_thr[c].noise <= u7_est_r;
            o_thr[c].cpre <= (u7_cpre_r[LIMIT_W-1:STAT_W] != '0) ? STAT_MAX : u7_cpre_r[STAT_W-1:0];
            o_thr[c].cuw <= (u7_cuw_r[LIMIT_W-1:STAT_W] != '0) ? STAT_MAX : u7_cuw_r[STAT_W-1:0];
            o_thr[c].ver <= (u7_ver_r[LIMIT_W-1:STAT_W] != '0) ? STAT_MAX : u7_ver_r[STAT_W-1:0];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Statistics belong to a running job
  a_stat_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stat_r.valid |-> job_active_r[stat_r.slot]);

  // A job state holds one running job at a time
  a_evt_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_r.valid |-> !job_active_r[evt_r.slot]);

  // The next job of a job state starts after the previous one is folded in
  for (genvar k = 0; k < END_DELAY; k++) begin : g_mark_check
    a_first_after_mark :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stat_first && mark_valid_r[k] |-> mark_r[k].slot != stat_r.slot);
  end

  // A job has exactly its statistics
  a_excl_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_live && mark.seen |-> excl_r[mark.slot] <= STAT_COUNT_W'(JOB_STATS));

  // The estimate never falls below the floor
  a_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u6_valid_r |-> u6_est_r >= floor_value);

  // Threshold words exist only with a valid estimate
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_thr_check
    a_thr_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_thr[c].valid |-> o_thr[c].noise == '0);
  end
`endif

endmodule
