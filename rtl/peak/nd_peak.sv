// Peak manager

module nd_peak
  import nd_pkg::*;
  import nd_peak_pkg::*;
#(
    parameter int unsigned CONTEXTS   = NUM_CTX,
    parameter int unsigned TOMBSTONES = NUM_TOMBS,
    parameter int unsigned CANDIDATES = LIST_DEPTH,
    parameter int unsigned STAT_LANES = LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // The job descriptor carries the rest of the configuration, so only PAIR, NEARFAR and
    // SIDELOBE are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t i_cfg    [NUM_CARRIERS],
    input global_cfg_t  i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_restart[NUM_CARRIERS],

    input job_evt_t  i_job_evt,
    input stat_t     i_stat,
    input job_mark_t i_job_end,
    input job_mark_t i_job_abort,
    input job_mark_t i_job_quiet,

    input thr_t              i_thr        [         NUM_CARRIERS],
    input logic [STAT_W-1:0] i_live_cpre  [         NUM_CARRIERS],
    input own_t              i_own        [CONTEXTS + TOMBSTONES],
    input logic              i_tomb_placed[           TOMBSTONES],

    output cand_t    o_cand,
    input  logic     i_cand_ready,
    output own_hit_t o_own_hit,
    output evt_t     o_evt_drop_cand
);

  localparam int unsigned FLUSH_W = $clog2(FLUSH_BEATS + 1);
  // Drain past the noise estimator's quiet flag, which follows the job end by 8 cycles
  localparam int unsigned DRAIN_CYCLES = 12;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_RUN,
    JOB_FLUSH,
    JOB_DRAIN,
    JOB_RELEASE
  } job_state_e;

  // Register the inputs
  stat_t     stat_r;
  job_evt_t  evt_r;
  job_mark_t end_r;
  job_mark_t abort_r;
  job_mark_t quiet_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r     <= '0;
      evt_r      <= '0;
      end_r      <= '0;
      abort_r    <= '0;
      quiet_in_r <= '0;
    end else begin
      stat_r     <= i_stat;
      evt_r      <= i_job_evt;
      end_r      <= i_job_end;
      abort_r    <= i_job_abort;
      quiet_in_r <= i_job_quiet;
    end
  end

  // Job states
  job_state_e                  state_r     [NUM_JOB_STATES];
  logic                        epoch_r     [NUM_JOB_STATES];
  logic                        fresh_r     [NUM_JOB_STATES];
  logic                        quiet_r     [NUM_JOB_STATES];
  logic       [   FLUSH_W-1:0] flush_r     [NUM_JOB_STATES];
  logic       [   DRAIN_W-1:0] drain_r     [NUM_JOB_STATES];
  logic       [ CARRIER_W-1:0] carrier_r   [NUM_JOB_STATES];
  logic                        pair_r      [NUM_JOB_STATES];
  logic       [SLOT_NUM_W-1:0] slot_num_r  [NUM_JOB_STATES];
  logic       [CHIP_POS_W-1:0] start_chip_r[NUM_JOB_STATES];
  logic       [HALF_POS_W-1:0] base_r      [NUM_JOB_STATES];
  logic       [HALF_POS_W-1:0] mask_r      [NUM_JOB_STATES];
  nw_e                         nw_r        [NUM_JOB_STATES];
  logic       [    STAT_W-1:0] thr_cpre_r  [NUM_JOB_STATES];
  logic                        thr_valid_r [NUM_JOB_STATES];
  logic       [    FRAC_W-1:0] sidelobe_r  [NUM_JOB_STATES];

  // Announced jobs wait here while the previous job of the state is released
  logic                        next_r      [NUM_JOB_STATES];
  job_evt_t                    next_evt_r  [NUM_JOB_STATES];

  // Start a job when its state is free, or at its first statistic at the latest
  logic                        stat_own    [NUM_JOB_STATES];
  logic                        start       [NUM_JOB_STATES];

  always_comb begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      stat_own[j] = stat_r.valid && stat_r.slot == 1'(j);
      start[j]    = next_r[j] && (state_r[j] == JOB_IDLE || stat_own[j]);
    end
  end

  // Descriptor in force for the current beat
  logic [ CARRIER_W-1:0] cur_carrier[NUM_JOB_STATES];
  logic [CHIP_POS_W-1:0] cur_start  [NUM_JOB_STATES];
  logic [HALF_POS_W-1:0] cur_base   [NUM_JOB_STATES];
  logic [HALF_POS_W-1:0] cur_mask   [NUM_JOB_STATES];
  logic                  cur_epoch  [NUM_JOB_STATES];
  logic                  cur_fresh  [NUM_JOB_STATES];
  logic                  cur_run    [NUM_JOB_STATES];

  always_comb begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      if (start[j]) begin
        cur_carrier[j] = next_evt_r[j].carrier;
        cur_start[j]   = next_evt_r[j].start_chip;
        cur_mask[j]    = pos_mask(next_evt_r[j].nw);
        cur_base[j]    = HALF_POS_W'({next_evt_r[j].start_chip, 1'b0}) & pos_mask(next_evt_r[j].nw);
        cur_epoch[j]   = !epoch_r[j];
        cur_fresh[j]   = 1'b1;
        cur_run[j]     = 1'b1;
      end else begin
        cur_carrier[j] = carrier_r[j];
        cur_start[j]   = start_chip_r[j];
        cur_mask[j]    = mask_r[j];
        cur_base[j]    = base_r[j];
        cur_epoch[j]   = epoch_r[j];
        cur_fresh[j]   = fresh_r[j];
        cur_run[j]     = state_r[j] == JOB_RUN;
      end
    end
  end

  // Choose the beat, a statistic first, else a flush beat in an idle cycle. Flush beats
  // carry zeros past hypothesis 191 so that the last three hypotheses get decided.
  beat_t beat;
  logic  stat_take;
  logic  flush_take;
  logic  flush_slot;

  assign stat_take  = stat_r.valid && cur_run[stat_r.slot];
  assign flush_slot = state_r[0] != JOB_FLUSH;
  assign flush_take = !stat_take && state_r[flush_slot] == JOB_FLUSH && !start[flush_slot];

  always_comb begin
    beat = '0;
    if (stat_take) begin
      beat.valid = 1'b1;
      beat.slot  = stat_r.slot;
      beat.epoch = cur_epoch[stat_r.slot];
      beat.h     = stat_r.h;
      beat.group = stat_r.group;
      for (int i = 0; i < STAT_LANES; i++) beat.t[i] = stat_r.t[i];
    end else if (flush_take) begin
      beat.valid = 1'b1;
      beat.slot  = flush_slot;
      beat.epoch = epoch_r[flush_slot];
      beat.h     = HYP_W'(NUM_HYPS) + HYP_W'(flush_r[flush_slot] >> 2);
      beat.group = flush_r[flush_slot][1:0];
    end
  end

  // Restart and abort end a job. A pair's job names the primary, and a restart of either branch
  // ends it.
  logic restart_job[NUM_JOB_STATES];
  logic kill       [NUM_JOB_STATES];
  logic kill_next  [NUM_JOB_STATES];

  always_comb begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      restart_job[j] = i_restart[carrier_r[j]] ||
          (pair_r[j] && i_restart[{carrier_r[j][CARRIER_W-1:1], 1'b1}]);
      kill[j] = restart_job[j] || (abort_r.valid && abort_r.slot == 1'(j) && state_r[j] == JOB_RUN);
      kill_next[j] = i_restart[next_evt_r[j].carrier] || (abort_r.valid && abort_r.slot == 1'(j));
    end
  end

  // Step the job states
  logic release_valid;
  logic release_slot;
  logic release_done;
  logic release_done_slot;
  logic clear             [NUM_JOB_STATES];
  logic cancel            [NUM_JOB_STATES];
  logic cut               [NUM_JOB_STATES];

  always_comb begin
    release_valid = 1'b0;
    release_slot  = 1'b0;
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      clear[j]  = start[j] && !kill_next[j];
      cancel[j] = kill[j] && state_r[j] == JOB_RELEASE;
      cut[j]    = clear[j] && !kill[j] && state_r[j] != JOB_IDLE;
      if (state_r[j] == JOB_DRAIN && drain_r[j] == '0 && !kill[j] && !clear[j]) begin
        release_valid = 1'b1;
        release_slot  = 1'(j);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        state_r[j]   <= JOB_IDLE;
        epoch_r[j]   <= 1'b0;
        fresh_r[j]   <= 1'b0;
        quiet_r[j]   <= 1'b0;
        flush_r[j]   <= '0;
        drain_r[j]   <= '0;
        carrier_r[j] <= '0;
        pair_r[j]    <= 1'b0;
        next_r[j]    <= 1'b0;
        next_evt_r[j] <= '0;
      end
    end else begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        // Hold an announced job
        if (evt_r.valid && evt_r.slot == 1'(j)) begin
          next_r[j]     <= 1'b1;
          next_evt_r[j] <= evt_r;
        end else if (start[j] || kill_next[j]) begin
          next_r[j] <= 1'b0;
        end

        if (clear[j]) begin
          state_r[j]   <= JOB_RUN;
          epoch_r[j]   <= !epoch_r[j];
          fresh_r[j]   <= !stat_take || stat_r.slot != 1'(j);
          quiet_r[j]   <= 1'b0;
          carrier_r[j] <= next_evt_r[j].carrier;
          pair_r[j]    <= i_cfg[next_evt_r[j].carrier].pair;
        end else if (kill[j]) begin
          state_r[j] <= JOB_IDLE;
        end else begin
          if (stat_take && stat_r.slot == 1'(j)) fresh_r[j] <= 1'b0;
          if (quiet_in_r.valid && quiet_in_r.slot == 1'(j)) quiet_r[j] <= 1'b1;
          case (state_r[j])
            JOB_RUN: begin
              if (end_r.valid && end_r.slot == 1'(j)) begin
                state_r[j] <= JOB_FLUSH;
                flush_r[j] <= '0;
              end
            end
            JOB_FLUSH: begin
              if (flush_take && flush_slot == 1'(j)) begin
                flush_r[j] <= flush_r[j] + FLUSH_W'(1);
                if (flush_r[j] == FLUSH_W'(FLUSH_BEATS - 1)) begin
                  state_r[j] <= JOB_DRAIN;
                  drain_r[j] <= DRAIN_W'(DRAIN_CYCLES);
                end
              end
            end
            JOB_DRAIN: begin
              if (drain_r[j] != '0) drain_r[j] <= drain_r[j] - DRAIN_W'(1);
              else state_r[j] <= JOB_RELEASE;
            end
            JOB_RELEASE: begin
              if (release_done && release_done_slot == 1'(j)) state_r[j] <= JOB_IDLE;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Job descriptor, thresholds taken at the first statistic
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      if (clear[j]) begin
        slot_num_r[j]   <= next_evt_r[j].slot_num;
        start_chip_r[j] <= next_evt_r[j].start_chip;
        nw_r[j]         <= next_evt_r[j].nw;
        mask_r[j]       <= cur_mask[j];
        base_r[j]       <= cur_base[j];
      end
      if (stat_take && stat_r.slot == 1'(j) && cur_fresh[j]) begin
        thr_cpre_r[j]  <= i_thr[cur_carrier[j]].cpre;
        thr_valid_r[j] <= i_thr[cur_carrier[j]].valid;
        sidelobe_r[j]  <= i_glb.sidelobe;
      end
    end
  end

  // Largest statistic and completion of each job
  logic [STAT_W-1:0] tjob[NUM_JOB_STATES];
  logic              done[NUM_JOB_STATES];

  // Complete a job when its drain ends, long after its last statistic has left the rules
  always_comb begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      done[j] = state_r[j] == JOB_DRAIN && drain_r[j] == '0 && !kill[j] && !clear[j];
    end
  end

  // Form the near-far threshold
  logic [STAT_W-1:0] thr_near [NUM_JOB_STATES];
  logic              near_any;

  assign near_any = stat_take && cur_fresh[stat_r.slot];

  nd_peak_near u_near (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_live_cpre   (i_live_cpre),
      .i_take        (near_any),
      .i_take_slot   (stat_r.slot),
      .i_take_carrier(cur_carrier[stat_r.slot]),
      .i_take_start  (cur_start[stat_r.slot]),
      .i_done        (done),
      .i_tjob        (tjob),
      .i_carrier     (carrier_r),
      .i_start_chip  (start_chip_r),
      .i_nw          (nw_r),
      .i_beat        (beat),
      .o_thr_near    (thr_near)
  );

  // Apply the rules, the ownership scan and the ranking
  decision_t                            dec;
  logic      [LANES-1:0]                own;
  logic      [LANES-1:0][OWN_IDX_W-1:0] own_idx;

  nd_peak_own #(
      .ENTRIES(CONTEXTS + TOMBSTONES)
  ) u_own (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (beat.valid),
      .i_slot   (beat.slot),
      .i_h      (beat.h),
      .i_group  (beat.group),
      .i_pos    (cur_base[beat.slot] + HALF_POS_W'(beat.h)),
      .i_mask   (cur_mask[beat.slot]),
      .i_carrier(cur_carrier[beat.slot]),
      .i_own    (i_own),
      .o_own    (own),
      .o_own_idx(own_idx)
  );

  nd_peak_rules #(
      .STAT_LANES(STAT_LANES)
  ) u_rules (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_beat     (beat),
      .i_thr_cpre (thr_cpre_r),
      .i_thr_near (thr_near),
      .i_thr_valid(thr_valid_r),
      .i_sidelobe (sidelobe_r),
      .i_own      (own),
      .i_own_idx  (own_idx),
      .o_dec      (dec),
      .o_tjob     (tjob)
  );

  nd_peak_rank #(
      .CANDIDATES(CANDIDATES),
      .STAT_LANES(STAT_LANES)
  ) u_rank (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dec              (dec),
      .i_epoch            (epoch_r),
      .i_clear            (clear),
      .i_release_valid    (release_valid),
      .i_release_slot     (release_slot),
      .i_release_quiet    (quiet_r[release_slot]),
      .i_cancel           (cancel),
      .i_cut              (cut),
      .i_carrier          (carrier_r),
      .i_slot_num         (slot_num_r),
      .i_start_chip       (start_chip_r),
      .i_base             (base_r),
      .i_mask             (mask_r),
      .o_release_done     (release_done),
      .o_release_done_slot(release_done_slot),
      .o_cand             (o_cand),
      .i_cand_ready       (i_cand_ready),
      .o_evt_drop_cand    (o_evt_drop_cand)
  );

  // Renew the tombstones that released jobs hit
  nd_peak_renew #(
      .CONTEXTS  (CONTEXTS),
      .TOMBSTONES(TOMBSTONES),
      .STAT_LANES(STAT_LANES)
  ) u_renew (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_beat         (beat),
      .i_dec          (dec),
      .i_own          (i_own),
      .i_epoch        (epoch_r),
      .i_clear        (clear),
      .i_kill         (kill),
      .i_release_valid(release_valid),
      .i_release_slot (release_slot),
      .i_release_quiet(quiet_r[release_slot]),
      .i_tomb_placed  (i_tomb_placed),
      .o_own_hit      (o_own_hit)
  );


  // Reject sizes that the lists, the lane index and the ownership index cannot hold
  if (CANDIDATES < 2 || TOMBSTONES < 2 || (CONTEXTS + TOMBSTONES) % GROUPS != 0 ||
      CONTEXTS + TOMBSTONES > 2 ** OWN_IDX_W || STAT_LANES < 2 || STAT_LANES > LANES ||
      (STAT_LANES & (STAT_LANES - 1)) != 0) begin : g_size_check
    $error(
        "nd_peak: unsupported size %0d %0d %0d %0d", CONTEXTS, TOMBSTONES, CANDIDATES, STAT_LANES
    );
  end

`ifndef SYNTHESIS
  // A job dropped by a restart still delivers the statistics of its issued passes until its end
  // or abort arrives, and they are ignored
  logic discard_r[NUM_JOB_STATES];

  // Hold the discard until the dropped job's end or abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NUM_JOB_STATES; j++) discard_r[j] <= 1'b0;
    end else begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        if ((end_r.valid && end_r.slot == 1'(j)) || (abort_r.valid && abort_r.slot == 1'(j))) begin
          discard_r[j] <= 1'b0;
        end else if ((state_r[j] == JOB_RUN && restart_job[j]) ||
                     (next_r[j] && i_restart[next_evt_r[j].carrier])) begin
          discard_r[j] <= 1'b1;
        end
      end
    end
  end

  // Statistics arrive only for an announced or running job, or for a job that a restart dropped
  // before its end or abort
  a_stat_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stat_r.valid |-> cur_run[stat_r.slot] || discard_r[stat_r.slot]);

  // Statistics of a dropped job are never taken
  a_discard_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stat_take |-> !discard_r[stat_r.slot]);

  // A dropped job ends or aborts before the next job of its state is announced
  a_discard_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_r.valid |-> !discard_r[evt_r.slot]);

  // A job is announced once, and not while its state runs a job
  a_evt_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evt_r.valid |-> !next_r[evt_r.slot] && state_r[evt_r.slot] != JOB_RUN);

  // Statistics of a job come in order of h and group
  logic [HYP_W-1:0] next_h_r    [NUM_JOB_STATES];
  logic [      1:0] next_group_r[NUM_JOB_STATES];

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      if (stat_take && stat_r.slot == 1'(j) && cur_fresh[j]) begin
        next_group_r[j] <= stat_r.group + 2'd1;
        next_h_r[j]     <= (stat_r.group == 2'd3) ? stat_r.h + 8'd1 : stat_r.h;
      end else if (stat_take && stat_r.slot == 1'(j)) begin
        next_group_r[j] <= stat_r.group + 2'd1;
        next_h_r[j]     <= (stat_r.group == 2'd3) ? stat_r.h + 8'd1 : stat_r.h;
      end
    end
  end

  a_stat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stat_take |-> (cur_fresh[stat_r.slot] ? stat_r.h == '0 && stat_r.group == '0 :
      stat_r.h == next_h_r[stat_r.slot] && stat_r.group == next_group_r[stat_r.slot]) &&
      stat_r.h <= 8'(LAST_HYP));

  // A job ends after its last statistic
  a_end_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_r.valid && state_r[end_r.slot] == JOB_RUN |->
      next_h_r[end_r.slot] == 8'(NUM_HYPS) && !(stat_r.valid && stat_r.slot == end_r.slot));


  // The quiet flag arrives before the release
  a_quiet_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet_in_r.valid |-> state_r[quiet_in_r.slot] inside {JOB_FLUSH, JOB_DRAIN});

  // A job never starts over one that is still being decided
  for (genvar j = 0; j < NUM_JOB_STATES; j++) begin : g_start_check
    a_start_after_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        clear[j] |-> !(state_r[j] inside {JOB_FLUSH, JOB_DRAIN}));
  end

  // Note the first statistic of each job state
  logic near_take[NUM_JOB_STATES];

  always_comb begin
    for (int j = 0; j < NUM_JOB_STATES; j++) near_take[j] = near_any && stat_r.slot == 1'(j);
  end

  for (genvar j = 0; j < NUM_JOB_STATES; j++) begin : g_tprev_check
    // Every earlier job of the carrier has completed when a job takes Tprev. The search delivers
    // statistics in the order of its passes, and the first pass of a job is issued after the
    // last one of the carrier's previous job, so the gap is close to a word period.
    a_tprev_settled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        near_take[j] |-> !(state_r[1-j] inside {JOB_RUN, JOB_FLUSH, JOB_DRAIN} &&
        carrier_r[1-j] == cur_carrier[j]));
  end
`endif

endmodule
