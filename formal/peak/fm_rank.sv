// Peak release proof harness

module fm_rank
  import nd_pkg::*;
  import nd_peak_pkg::*;
(
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input decision_t                                      i_dec,
    input logic      [NUM_JOB_STATES-1:0]                 i_start,
    input logic      [NUM_JOB_STATES-1:0]                 i_kill,
    input logic      [NUM_JOB_STATES-1:0]                 i_drained,
    input logic                                           i_release_quiet,
    input logic      [NUM_JOB_STATES-1:0][ CARRIER_W-1:0] i_carrier,
    input logic      [NUM_JOB_STATES-1:0][SLOT_NUM_W-1:0] i_slot_num,
    input logic      [NUM_JOB_STATES-1:0][CHIP_POS_W-1:0] i_start_chip,
    input logic      [NUM_JOB_STATES-1:0][HALF_POS_W-1:0] i_base,
    input logic      [NUM_JOB_STATES-1:0][HALF_POS_W-1:0] i_mask,
    input logic                                           i_cand_ready
);

  localparam int unsigned CANDIDATES = 2;
  localparam int unsigned STAT_LANES = 2;
  localparam int unsigned AMOUNT_MAX = 255;
  localparam int unsigned DROP_CYCLES = (2 ** STAT_COUNT_W - 1 + AMOUNT_MAX - 1) / AMOUNT_MAX;
  localparam int unsigned CUT_GAP = DROP_CYCLES + 1;
  localparam int unsigned GAP_W = $clog2(CUT_GAP + 1);

  // Take RUN, FLUSH and DRAIN of nd_peak as one busy state
  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_BUSY,
    JOB_RELEASE
  } job_state_e;

  // Mirror the ranking's release states
  typedef enum logic [2:0] {
    REL_IDLE,
    REL_HEAD,
    REL_PAIR,
    REL_BEST,
    REL_OUT,
    REL_DROP
  } rel_state_e;

  logic started_r = 1'b0;
  job_state_e [NUM_JOB_STATES-1:0] job_r;
  logic [NUM_JOB_STATES-1:0][GAP_W-1:0] since_cut_r;
  logic [NUM_JOB_STATES-1:0] epoch_r;
  logic [NUM_JOB_STATES-1:0] cancelled_r;
  logic [CARRIER_W-1:0] carrier_r[NUM_JOB_STATES];
  logic [SLOT_NUM_W-1:0] slot_num_r[NUM_JOB_STATES];
  logic [CHIP_POS_W-1:0] start_chip_r[NUM_JOB_STATES];
  logic [HALF_POS_W-1:0] base_r[NUM_JOB_STATES];
  logic [HALF_POS_W-1:0] mask_r[NUM_JOB_STATES];

  logic epoch[NUM_JOB_STATES];
  logic [SLOT_NUM_W-1:0] slot_num[NUM_JOB_STATES];
  logic clear[NUM_JOB_STATES];
  logic cancel[NUM_JOB_STATES];
  logic cut[NUM_JOB_STATES];
  logic [NUM_JOB_STATES-1:0] drained;
  logic [NUM_JOB_STATES-1:0] dead;
  logic release_valid;
  logic release_slot;
  logic release_done;
  logic release_done_slot;
  cand_t cand;
  evt_t evt_drop_cand;

  // Form the job controls as nd_peak does
  always_comb begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      epoch[j] = epoch_r[j];
      slot_num[j] = {slot_num_r[j][SLOT_NUM_W-1:1], 1'(j)};
      clear[j] = i_start[j];
      cancel[j] = i_kill[j] && job_r[j] == JOB_RELEASE;
      cut[j] = clear[j] && !i_kill[j] && job_r[j] != JOB_IDLE;
      drained[j] = i_drained[j] && job_r[j] == JOB_BUSY && 32'(since_cut_r[j]) >= CUT_GAP &&
          !i_kill[j] && !clear[j];
      dead[j] = cancel[j] || cancelled_r[j];
    end
    release_valid = drained[0] || drained[1];
    release_slot  = drained[1];
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Step the job states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r       <= {NUM_JOB_STATES{JOB_IDLE}};
      epoch_r     <= '0;
      cancelled_r <= '0;
    end else begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        if (clear[j]) begin
          job_r[j]       <= JOB_BUSY;
          epoch_r[j]     <= !epoch_r[j];
          cancelled_r[j] <= 1'b0;
        end else begin
          if (cancel[j]) cancelled_r[j] <= 1'b1;
          if (i_kill[j]) job_r[j] <= JOB_IDLE;
          else if (drained[j]) job_r[j] <= JOB_RELEASE;
          else if (job_r[j] == JOB_RELEASE && release_done && release_done_slot == 1'(j)) begin
            job_r[j] <= JOB_IDLE;
          end
        end
      end
    end
  end

  // Count the cycles since each state's last cut
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      if (!i_rst_n) since_cut_r[j] <= GAP_W'(CUT_GAP);
      else if (cut[j]) since_cut_r[j] <= '0;
      else if (32'(since_cut_r[j]) < CUT_GAP) since_cut_r[j] <= since_cut_r[j] + 1'b1;
    end
  end

  // Load each job descriptor at its start
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      if (clear[j]) begin
        carrier_r[j]    <= i_carrier[j];
        slot_num_r[j]   <= i_slot_num[j];
        start_chip_r[j] <= i_start_chip[j];
        base_r[j]       <= i_base[j];
        mask_r[j]       <= i_mask[j];
      end
    end
  end

  nd_peak_rank #(
      .CANDIDATES(CANDIDATES),
      .STAT_LANES(STAT_LANES)
  ) u_rank (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dec              (i_dec),
      .i_epoch            (epoch),
      .i_clear            (clear),
      .i_release_valid    (release_valid),
      .i_release_slot     (release_slot),
      .i_release_quiet    (i_release_quiet),
      .i_cancel           (cancel),
      .i_cut              (cut),
      .i_carrier          (carrier_r),
      .i_slot_num         (slot_num),
      .i_start_chip       (start_chip_r),
      .i_base             (base_r),
      .i_mask             (mask_r),
      .o_release_done     (release_done),
      .o_release_done_slot(release_done_slot),
      .o_cand             (cand),
      .i_cand_ready       (i_cand_ready),
      .o_evt_drop_cand    (evt_drop_cand)
  );

  // Constrain the inputs to what nd_peak drives
  //  - the proof starts from reset
  //  - the drains of the two job states never end in one cycle, because their flushes take
  //    turns
  //  - a drain ends no sooner than CUT_GAP cycles after a cut of its state, the longest drop
  //    of the cut job, where nd_peak takes at least 25 from the start of the job (its end, 12
  //    flush beats and 13 drain cycles)
  //  - a decision of the current job never arrives in its release, because the drain outlasts
  //    the rules pipeline
  // Job starts, kills, quiet flags, decisions outside the release, descriptors and the
  // controller's ready are free. The low bit of each slot number marks its job state, which the
  // ranking only copies.
  logic dec_current;

  assign dec_current = i_dec.valid && i_dec.epoch == epoch_r[i_dec.slot];

  assume property (@(posedge i_clk) started_r || !i_rst_n);
  assume property (@(posedge i_clk) !(drained[0] && drained[1]));
  assume property (@(posedge i_clk) !dec_current || job_r[i_dec.slot] != JOB_RELEASE);

  // Tie the ranking's release to the job states, so that the induction closes. A drop that
  // a cut left running ends before the state's next drain can end.
  logic rel_slot;
  logic rel_pend;
  job_state_e rel_job;
  logic [NUM_JOB_STATES-1:0] pend_ok;
  logic [NUM_JOB_STATES-1:0] cancel_ok;
  logic [NUM_JOB_STATES-1:0] job_ok;
  logic release_ok;
  logic [31:0] drop_left;
  logic drop_ok;

  always_comb begin
    rel_slot = u_rank.rel_slot_r;
    rel_pend = rel_slot ? u_rank.pend_r[1] : u_rank.pend_r[0];
    rel_job  = job_r[rel_slot];
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      pend_ok[j] = !u_rank.pend_r[j] || job_r[j] == JOB_RELEASE;
      cancel_ok[j] = !cancelled_r[j] || job_r[j] == JOB_IDLE;
      job_ok[j] = job_r[j] inside {JOB_IDLE, JOB_BUSY, JOB_RELEASE};
    end
    release_ok = !(u_rank.state_r inside {REL_HEAD, REL_PAIR, REL_BEST, REL_OUT}) ||
        (rel_job == JOB_RELEASE && !rel_pend);
    drop_left = 32'(u_rank.drop_r) + AMOUNT_MAX * 32'(since_cut_r[rel_slot]);
    drop_ok = u_rank.state_r != REL_DROP ||
        (!rel_pend && (rel_job == JOB_RELEASE || drop_left <= AMOUNT_MAX * (CUT_GAP - 1)));
  end

  a_job_state :
  assert property (@(posedge i_clk) !i_rst_n || &job_ok);
  a_pend_job :
  assert property (@(posedge i_clk) !i_rst_n || &pend_ok);
  a_cancel_job :
  assert property (@(posedge i_clk) !i_rst_n || &cancel_ok);
  a_release_job :
  assert property (@(posedge i_clk) !i_rst_n || release_ok);
  a_drop_job :
  assert property (@(posedge i_clk) !i_rst_n || drop_ok);

  // Keep the previous cycle for the checks below
  logic run_r;
  logic free_r;
  logic hold_r;
  logic cancel_rel_r;
  logic rel_slot_r;
  logic [NUM_JOB_STATES-1:0] dead_r;
  cand_t cand_r;
  logic cand_free;
  logic cancel_rel;

  assign cand_free  = !cand.valid || i_cand_ready;
  assign cancel_rel = u_rank.state_r != REL_IDLE && u_rank.cancel_now;

  always_ff @(posedge i_clk) begin
    run_r        <= i_rst_n;
    free_r       <= cand_free;
    hold_r       <= !cand_free;
    cancel_rel_r <= cancel_rel;
    rel_slot_r   <= rel_slot;
    dead_r       <= dead;
    cand_r       <= cand;
  end

  // Load no candidate in the cycle after the released job is cancelled
  a_no_cand_after_cancel :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || !cancel_rel_r || !free_r || !cand.valid);

  // Load no candidate of a job cancelled at or before the load
  a_cand_live_job :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || !free_r || !cand.valid ||
      !dead_r[cand.slot_num[0]]);

  // End the release and report it in the cycle after a cancel
  a_cancel_done :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || !cancel_rel_r ||
      (u_rank.state_r == REL_IDLE && release_done && release_done_slot == rel_slot_r));

  // Hold the candidate until it is taken
  a_cand_hold :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || !hold_r ||
      (cand.valid && cand == cand_r));

endmodule
