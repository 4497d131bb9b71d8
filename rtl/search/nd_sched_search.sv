// Search job scheduler

module nd_sched_search
  import nd_pkg::*;
  import nd_search_pkg::*;
#(
    parameter  int unsigned CARRIERS     = NUM_CARRIERS,
    localparam int unsigned CARRIER_BITS = $clog2(CARRIERS)
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  carrier_cfg_t i_cfg         [NUM_CARRIERS],
    // Only the capacity is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t  i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_restart     [NUM_CARRIERS],
    input  logic         i_table_ready,
    input  wr_pos_t      i_wr_pos      [NUM_CARRIERS],
    input  slot_evt_t    i_slot_evt,
    input  logic         i_realign     [NUM_CARRIERS],
    input  logic         i_realign_drop[NUM_CARRIERS],
    output pass_cmd_t    o_pass,
    input  logic         i_pass_ready,
    input  pass_done_t   i_pass_done,
    output pin_t         o_search_pin  [NUM_CARRIERS],
    output evt_t         o_evt_drop_hyp,
    output job_evt_t     o_job_evt,
    output job_evt_t     o_job_end,
    output job_evt_t     o_job_abort
);

  // Drop the carrier bits that a smaller table does not index
  localparam int unsigned ENTRY_W = SCHED_ENTRY_W - CARRIER_W + CARRIER_BITS;
  localparam int unsigned ENTRIES = 2 ** ENTRY_W;

  // Cycles before its deadline that a pair's job stops starting pass pairs, two passes with the
  // M-change gap, 2 * (N_W + 89), and 128 cycles for the sweep that found the job ready
  localparam int unsigned PAIR_LEAD_EXTRA = 2 * 89 + 128;

  typedef enum logic [1:0] {
    EXIT_NONE  = 2'd0,
    EXIT_END   = 2'd1,
    EXIT_ABORT = 2'd2
  } exit_e;

  // Holder of a job state, the active job or the draining one before it
  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] index;
    logic               issued_all;
    logic               announce;
    exit_e              exit;
    job_evt_t           info;
  } owner_t;

  // Control state of one search job of one carrier. Its start, slot number, ring position and
  // deadline are kept beside it, because they are written once and need none of the forwarding.
  // A job of a pair counts pass pairs in issued and done, and half marks a pass pair whose
  // primary's pass has issued and whose secondary's pass has not.
  typedef struct packed {
    logic              valid;
    logic              epoch;
    logic              pair;
    logic              ready;
    logic              started;
    logic              slot;
    logic              doomed;
    logic              half;
    logic [PASS_W-1:0] issued;
    logic [PASS_W-1:0] done;
  } job_t;

  // Job whose pass pair waits for its secondary's pass
  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] index;
  } pair_hold_t;

  // Packed so that synthesis keeps the job table in flops
  job_t       [    ENTRIES-1:0]                  job_r;
  job_t       [    ENTRIES-1:0]                  job_nxt;
  logic       [    ENTRIES-1:0][ CHIP_POS_W-1:0] start_r;
  logic       [    ENTRIES-1:0][ SLOT_NUM_W-1:0] slot_num_r;
  logic       [    ENTRIES-1:0][RING_CHIP_W-1:0] ring_start_r;
  logic       [    ENTRIES-1:0][    CYCLE_W-1:0] deadline_r;
  logic                                          create_write;
  logic       [    ENTRY_W-1:0]                  create_index;
  logic                                          ready_write;
  logic       [            1:0]                  newest_r         [CARRIERS];
  logic       [            1:0]                  newest_nxt       [CARRIERS];
  logic       [    CYCLE_W-1:0]                  now_r;

  // Job states shared with the noise estimator and the peak manager
  owner_t                                        active_r         [       2];
  owner_t                                        active_nxt       [       2];
  owner_t                                        drain_r          [       2];
  owner_t                                        drain_nxt        [       2];
  logic       [            1:0]                  open_r;
  logic       [            1:0]                  idle_r;
  job_evt_t                                      end_nxt;
  job_evt_t                                      abort_nxt;

  // Slot events and the sweep
  logic                                          event_valid;
  logic       [  CARRIER_W-1:0]                  event_carrier;
  logic       [ SLOT_NUM_W-1:0]                  event_slot;
  logic       [ CHIP_POS_W-1:0]                  event_start;
  logic       [RING_CHIP_W-1:0]                  event_ring;
  logic       [    ENTRY_W-1:0]                  sweep_index;
  logic                                          sweep_epoch;
  logic                                          sweep_ready;
  logic                                          sweep_expire;
  logic                                          sweep_late;
  logic       [    CYCLE_W-1:0]                  sweep_deadline;
  logic       [    ENTRY_W-1:0]                  sweep_next_index;
  logic                                          sweep_next_drop;
  logic                                          job_valid        [ ENTRIES];
  logic                                          job_epoch        [ ENTRIES];
  logic                                          job_pair         [ ENTRIES];
  logic       [ CHIP_POS_W-1:0]                  job_start        [ ENTRIES];
  logic       [     PASS_W-1:0]                  job_done         [ ENTRIES];
  logic       [    CYCLE_W-1:0]                  job_deadline     [ ENTRIES];

  // Earliest deadline
  logic                                          run_valid_r;
  logic                                          run_valid_nxt;
  logic       [    ENTRY_W-1:0]                  run_index_r;
  logic       [    ENTRY_W-1:0]                  run_index_nxt;
  logic       [    CYCLE_W-1:0]                  run_deadline_r;
  logic       [    CYCLE_W-1:0]                  run_deadline_nxt;
  logic                                          best_valid_r;
  logic       [    ENTRY_W-1:0]                  best_index_r;

  // Pass offer
  logic       [    ENTRY_W-1:0]                  cmd_index_r;
  logic                                          cmd_valid_r;
  pass_cmd_t                                     cmd_r;
  logic                                          issue;
  logic                                          issue_r;
  logic       [    ENTRY_W-1:0]                  issue_index_r;
  logic                                          issue_slot_r;
  pair_hold_t                                    pair_hold_r;
  pair_hold_t                                    pair_hold_nxt;
  pass_done_t                                    pass_done_r;
  logic                                          table_ready_r;
  job_evt_t                                      job_evt_nxt;

  // Registered inputs
  seg_e                                          cfg_m_r          [CARRIERS];
  nw_e                                           cfg_nw_r         [CARRIERS];
  logic                                          cfg_pair_r       [CARRIERS];
  logic       [    CYCLE_W-1:0]                  pair_lead_r      [CARRIERS];
  logic       [ CAPACITY_W-1:0]                  cpc_r            [CARRIERS];
  logic                                          restart_r        [CARRIERS];
  logic                                          restart_any;
  logic                                          restart_any_r;
  logic                                          realign_drop_r   [CARRIERS];
  logic                                          cmd_ok_r;
  logic                                          cmd_swept_r;
  logic                                          hold_r;
  logic                                          hold_nxt;

  // Functions and the offer read a few fields of a job
  /* verilator lint_off UNUSEDSIGNAL */

  // Eligible for its next pass. The secondary's pass of a pass pair under way stays eligible
  // after the deadline, so that the pass pair runs to its end.
  function automatic logic eligible(job_t job, seg_e m, logic [1:0] open);
    return job.valid && job.ready && (job.half || (!job.doomed && (job.issued < job_passes(m)))) &&
        (job.started || (open != 2'b00));
  endfunction

  // Hypotheses of the passes not yet issued
  function automatic logic [7:0] unsearched(job_t job, seg_e m);
    logic [PASS_W-1:0] left;
    left = job_passes(m) - job.issued;
    return (m == SEG_128) ? 8'({left, 5'd0}) : 8'({left, 5'd0}) + 8'({left, 4'd0});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the configuration and the carrier pulses, so that no input reaches the job table
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      cfg_m_r[c] <= i_cfg[c].m;
      cfg_nw_r[c] <= i_cfg[c].nw;
      cfg_pair_r[c] <= !c[0] && i_cfg[c].pair;
      pair_lead_r[c] <= CYCLE_W'({nw_chips(i_cfg[c].nw), 1'b0}) + CYCLE_W'(PAIR_LEAD_EXTRA);
      cpc_r[c] <= cycles_per_chip(i_glb.capacity, i_cfg[c].rate);
    end
  end

  // Flag a restart of any carrier
  always_comb begin
    restart_any = 1'b0;
    for (int c = 0; c < CARRIERS; c++) begin
      restart_any = restart_any || i_restart[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        restart_r[c] <= 1'b0;
        realign_drop_r[c] <= 1'b0;
      end
      restart_any_r <= 1'b0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        restart_r[c] <= i_restart[c];
        realign_drop_r[c] <= i_realign[c] && i_realign_drop[c];
      end
      restart_any_r <= restart_any;
    end
  end

  // Cycle count for deadlines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // Place slot starts, sweep the jobs and pin their oldest chips
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      job_valid[i] = job_r[i].valid;
      job_epoch[i] = job_r[i].epoch;
      job_pair[i] = job_r[i].pair;
      job_start[i] = start_r[i];
      job_done[i] = job_r[i].done;
      job_deadline[i] = deadline_r[i];
    end
  end

  nd_sched_sweep #(
      .CARRIERS(CARRIERS)
  ) u_sweep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_wr_pos        (i_wr_pos),
      .i_restart       (i_restart),
      .i_restart_prev  (restart_r),
      .i_m             (cfg_m_r),
      .i_nw            (cfg_nw_r),
      .i_pair          (cfg_pair_r),
      .i_cpc           (cpc_r),
      .i_now           (now_r),
      .i_pair_lead     (pair_lead_r),
      .i_job_valid     (job_valid),
      .i_job_epoch     (job_epoch),
      .i_job_pair      (job_pair),
      .i_job_start     (job_start),
      .i_job_done      (job_done),
      .i_job_deadline  (job_deadline),
      .i_slot_evt      (i_slot_evt),
      .o_event_valid   (event_valid),
      .o_event_carrier (event_carrier),
      .o_event_slot    (event_slot),
      .o_event_start   (event_start),
      .o_event_ring    (event_ring),
      .o_sweep_index   (sweep_index),
      .o_sweep_epoch   (sweep_epoch),
      .o_sweep_ready   (sweep_ready),
      .o_sweep_expire  (sweep_expire),
      .o_sweep_late    (sweep_late),
      .o_sweep_deadline(sweep_deadline),
      .o_next_index    (sweep_next_index),
      .o_next_drop     (sweep_next_drop),
      .o_search_pin    (o_search_pin)
  );

  // Offer the chosen job's next pass. The offer is checked a cycle ahead, and it is held for
  // a cycle after any issue, restart or expiry because those change the state it was checked on.
  // The job table takes a restart a cycle after the input, so every offer is also held in that
  // cycle. Holding all carriers keeps a lookup by carrier off the issue path. The offer is also
  // held while the sweep can expire its own job, because the table takes an issue a cycle late
  // and the sweep would count and free a job whose pass then runs.
  assign issue = o_pass.valid && i_pass_ready;

  // Apply an issue to the job table a cycle later, away from the handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
      pass_done_r <= '0;
      table_ready_r <= 1'b0;
    end else begin
      issue_r <= issue;
      pass_done_r <= i_pass_done;
      table_ready_r <= i_table_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    issue_index_r <= cmd_index_r;
    issue_slot_r  <= o_pass.slot;
  end

  always_comb begin
    o_pass = cmd_r;
    o_pass.valid = cmd_valid_r && cmd_ok_r && !hold_r && !restart_any_r && table_ready_r &&
        !cmd_swept_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
    end else begin
      cmd_valid_r <= best_valid_r || pair_hold_r.valid;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The secondary's pass of a pass pair is offered next, ahead of the earliest deadline. It
  // reads the secondary's ring at the ring chip of the primary's, because both branches count
  // the same chips from their common restart.
  always_ff @(posedge i_clk) begin
    job_t                    job;
    logic [     ENTRY_W-1:0] index;
    logic [CARRIER_BITS-1:0] carrier;
    logic [      PASS_W-1:0] pass;
    logic [       HYP_W-1:0] h0;
    logic [ RING_CHIP_W-1:0] ring;
    logic [ RING_CHIP_W-1:0] ring_len;
    index = pair_hold_r.valid ? pair_hold_r.index : best_index_r;
    job = job_r[index];
    carrier = index[ENTRY_W-1:2];
    pass = job.half ? job.issued - 1'b1 : job.issued;
    h0 = (cfg_m_r[carrier] == SEG_128) ? HYP_W'({pass, 5'd0}) :
        HYP_W'({pass, 5'd0}) + HYP_W'({pass, 4'd0});
    ring_len = ring_chips(cfg_nw_r[carrier]);
    ring = ring_start_r[index] + RING_CHIP_W'(h0 >> 1);
    cmd_index_r <= index;
    cmd_swept_r <= sweep_next_drop && (sweep_next_index == index);
    cmd_ok_r <= eligible(
        job, cfg_m_r[carrier], open_r
    ) && (job.started ||
          open_r[job.started?job.slot : (idle_r[0]?1'b0 : idle_r[1]?1'b1 : !open_r[0])]);
    cmd_r.valid <= 1'b1;
    cmd_r.slot <= job.started ? job.slot : (idle_r[0] ? 1'b0 : idle_r[1] ? 1'b1 : !open_r[0]);
    cmd_r.carrier <= CARRIER_W'(carrier) | CARRIER_W'(job.half);
    cmd_r.branch <= !job.pair ? BRANCH_SINGLE : job.half ? BRANCH_SECONDARY : BRANCH_PRIMARY;
    cmd_r.nw <= cfg_nw_r[carrier];
    cmd_r.m <= cfg_m_r[carrier];
    cmd_r.h0 <= h0;
    cmd_r.ring_chip <= (ring >= ring_len) ? ring - ring_len : ring;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Job of each update step, forwarded from the steps before it
  job_t               issue_job;
  job_t               done_job;
  job_t               sweep_job;
  logic [ENTRY_W-1:0] done_index;
  job_t               drain_job;
  job_t               active_job;
  job_t [ENTRIES-1:0] merged_job;
  logic               sweep_write;
  logic               pair_late;

  // Dropped hypotheses of the job update
  logic               drop_sweep_nxt;
  logic [        7:0] drop_sweep_amount_nxt;
  logic               drop_create_nxt;
  logic               realign_lost_nxt      [CARRIERS];

  // A job state takes a new job once its holder has issued every pass, so that the new job's
  // statistics, which come a word later, always follow the last ones of the old job
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      idle_r[s] = !active_r[s].valid && !drain_r[s].valid;
      open_r[s] = !drain_r[s].valid && (!active_r[s].valid || active_r[s].issued_all);
    end
  end

  // Update every job
  always_comb begin
    logic  [CARRIER_BITS-1:0] carrier;
    logic  [     ENTRY_W-1:0] index;
    logic                     placed;
    logic                     from_drain;
    exit_e                    leave;
    job_t                     job;

    carrier = '0;
    index = '0;
    from_drain = 1'b0;
    leave = EXIT_NONE;
    job = '0;

    for (int c = 0; c < CARRIERS; c++) begin
      newest_nxt[c] = newest_r[c];
    end
    active_nxt = active_r;
    drain_nxt = drain_r;
    end_nxt = '0;
    abort_nxt = '0;
    run_valid_nxt = run_valid_r;
    run_index_nxt = run_index_r;
    run_deadline_nxt = run_deadline_r;
    job_evt_nxt = '0;
    hold_nxt = issue || issue_r;
    pair_hold_nxt = pair_hold_r;
    placed = 1'b0;
    drop_sweep_nxt = 1'b0;
    drop_sweep_amount_nxt = '0;
    drop_create_nxt = 1'b0;
    create_write = 1'b0;
    create_index = '0;
    ready_write = 1'b0;

    // Emit one end, one abort and one announcement a cycle, a drained job first
    for (int s = 0; s < 2; s++) begin
      if (drain_r[s].valid && (drain_r[s].exit == EXIT_END) && !end_nxt.valid) begin
        end_nxt = drain_r[s].info;
        drain_nxt[s].valid = 1'b0;
      end
      if (drain_r[s].valid && (drain_r[s].exit == EXIT_ABORT) && !abort_nxt.valid) begin
        abort_nxt = drain_r[s].info;
        drain_nxt[s].valid = 1'b0;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (active_r[s].valid && !active_r[s].announce && !drain_r[s].valid) begin
        if ((active_r[s].exit == EXIT_END) && !end_nxt.valid) begin
          end_nxt = active_r[s].info;
          active_nxt[s].valid = 1'b0;
        end
        if ((active_r[s].exit == EXIT_ABORT) && !abort_nxt.valid) begin
          abort_nxt = active_r[s].info;
          active_nxt[s].valid = 1'b0;
        end
      end
      if (active_r[s].valid && active_r[s].announce && !drain_r[s].valid && !job_evt_nxt.valid)
          begin
        job_evt_nxt = active_r[s].info;
        active_nxt[s].announce = 1'b0;
      end
    end

    // Issue a pass
    issue_job = job_r[issue_index_r];
    if (issue_r) begin
      index   = issue_index_r;
      carrier = index[ENTRY_W-1:2];
      if (!issue_job.started) begin
        issue_job.started = 1'b1;
        issue_job.slot = issue_slot_r;
        if (active_nxt[issue_slot_r].valid) begin
          drain_nxt[issue_slot_r] = active_nxt[issue_slot_r];
        end
        active_nxt[issue_slot_r] = '0;
        active_nxt[issue_slot_r].valid = 1'b1;
        active_nxt[issue_slot_r].index = index;
        active_nxt[issue_slot_r].announce = 1'b1;
        active_nxt[issue_slot_r].info.valid = 1'b1;
        active_nxt[issue_slot_r].info.slot = issue_slot_r;
        active_nxt[issue_slot_r].info.carrier = CARRIER_W'(carrier);
        active_nxt[issue_slot_r].info.slot_num = slot_num_r[issue_index_r];
        active_nxt[issue_slot_r].info.start_chip = start_r[issue_index_r];
        active_nxt[issue_slot_r].info.nw = cfg_nw_r[carrier];
      end
      if (issue_job.half) begin
        issue_job.half = 1'b0;
      end else begin
        issue_job.issued = issue_job.issued + 1'b1;
        issue_job.half   = issue_job.pair;
      end
      if ((issue_job.issued == job_passes(cfg_m_r[carrier])) && !issue_job.half) begin
        active_nxt[issue_job.slot].issued_all = 1'b1;
      end
      pair_hold_nxt.valid = issue_job.half;
      pair_hold_nxt.index = index;
    end

    // Count a finished pass, end or abort the job after its last one
    from_drain = drain_nxt[pass_done_r.slot].valid &&
        (drain_nxt[pass_done_r.slot].exit == EXIT_NONE);
    done_index = from_drain ? drain_nxt[pass_done_r.slot].index :
        active_nxt[pass_done_r.slot].index;

    // Read both holders' jobs ahead of the index, which settles late
    drain_job = job_r[drain_r[pass_done_r.slot].index];
    active_job = job_r[active_r[pass_done_r.slot].index];
    if (issue_r && (done_index == issue_index_r)) begin
      done_job = issue_job;
    end else if (done_index == drain_r[pass_done_r.slot].index) begin
      done_job = drain_job;
    end else begin
      done_job = active_job;
    end
    if (pass_done_r.valid) begin
      carrier = done_index[ENTRY_W-1:2];
      done_job.done = done_job.done + 1'b1;
      leave = EXIT_NONE;
      if (done_job.doomed && (done_job.done == done_job.issued)) begin
        leave = EXIT_ABORT;
      end else if (!done_job.doomed && (done_job.done == job_passes(cfg_m_r[carrier]))) begin
        leave = EXIT_END;
      end
      if (leave != EXIT_NONE) begin
        done_job.valid = 1'b0;
        if (from_drain) begin
          drain_nxt[pass_done_r.slot].exit = leave;
        end else begin
          active_nxt[pass_done_r.slot].exit = leave;
          active_nxt[pass_done_r.slot].issued_all = 1'b1;
        end
      end
    end

    // Apply the sweep: mark ready, expire, and keep the earliest deadline
    index   = sweep_index;
    carrier = index[ENTRY_W-1:2];
    if (pass_done_r.valid && (done_index == index)) begin
      sweep_job = done_job;
    end else if (issue_r && (issue_index_r == index)) begin
      sweep_job = issue_job;
    end else begin
      sweep_job = job_r[index];
    end
    sweep_write = sweep_job.valid && (sweep_job.epoch == sweep_epoch);

    // Stop a pair's job from starting a pass pair whose secondary's pass could still be reading
    // after the ring reopens the window. The deadline read by the sweep is valid only once the
    // job was ready at an earlier visit.
    pair_late   = sweep_late && job_r[index].ready && sweep_job.pair;
    if (sweep_write) begin
      if (sweep_ready && !sweep_job.ready) begin
        sweep_job.ready = 1'b1;
        ready_write = 1'b1;
      end
      if ((sweep_expire || pair_late) && !sweep_job.doomed && (sweep_job.issued < job_passes(
              cfg_m_r[carrier]
          ))) begin
        drop_sweep_nxt = 1'b1;
        drop_sweep_amount_nxt = unsearched(sweep_job, cfg_m_r[carrier]);
        hold_nxt = 1'b1;
        if (sweep_job.issued != sweep_job.done) begin
          sweep_job.doomed = 1'b1;
        end else begin
          if (sweep_job.started) begin
            active_nxt[sweep_job.slot].exit = EXIT_ABORT;
            active_nxt[sweep_job.slot].issued_all = 1'b1;
          end
          sweep_job.valid = 1'b0;
        end
      end
      if (!sweep_expire && !pair_late && eligible(
              job_r[index], cfg_m_r[carrier], open_r
          ) && (!run_valid_nxt || $signed(
              deadline_r[index] - run_deadline_nxt
          ) < 0)) begin
        run_valid_nxt = 1'b1;
        run_index_nxt = index;
        run_deadline_nxt = deadline_r[index];
      end
    end

    // Merge the three steps per entry, the last step wins
    for (int i = 0; i < ENTRIES; i++) begin
      if (sweep_write && (sweep_index == ENTRY_W'(i))) begin
        merged_job[i] = sweep_job;
      end else if (pass_done_r.valid && (done_index == ENTRY_W'(i))) begin
        merged_job[i] = done_job;
      end else if (issue_r && (issue_index_r == ENTRY_W'(i))) begin
        merged_job[i] = issue_job;
      end else begin
        merged_job[i] = job_r[i];
      end
    end
    job_nxt = merged_job;

    // Create a job at a slot start
    if (event_valid && !restart_r[event_carrier[CARRIER_BITS-1:0]]) begin
      carrier = event_carrier[CARRIER_BITS-1:0];
      for (int e = 0; e < CARRIER_JOBS; e++) begin
        index = {carrier, 2'(e)};
        if (!placed && !job_nxt[index].valid) begin
          placed = 1'b1;
          job = '0;
          job.valid = 1'b1;
          job.epoch = !job_nxt[index].epoch;
          job.pair = cfg_pair_r[carrier];
          create_write = 1'b1;
          create_index = index;
          job_nxt[index] = job;
          newest_nxt[carrier] = 2'(e);
        end
      end
      // Without a job, the slot in progress points at the entry kept empty, so that a
      // realignment drops and counts nothing
      if (!placed) begin
        drop_create_nxt = 1'b1;
        newest_nxt[carrier] = 2'(CARRIER_JOBS);
      end
    end

    for (int c = 0; c < CARRIERS; c++) begin
      logic cut;

      // Drop the job of the slot in progress at a realignment, and count it only if there is one
      realign_lost_nxt[c] = 1'b0;
      if (realign_drop_r[c]) begin
        index = {CARRIER_BITS'(c), newest_nxt[c]};
        if (job_nxt[index].valid && !job_nxt[index].ready) begin
          job_nxt[index].valid = 1'b0;
          realign_lost_nxt[c]  = 1'b1;
        end
      end

      // Discard every job of a restarted carrier, passes in flight finish first. The merged job is
      // read because a restart blocks the job creation, and a realignment only clears a job that
      // never issued, which the restart clears as well. A restart of either branch discards a
      // pair's jobs, and a pass pair cut after its primary's pass no longer counts as issued,
      // because that pass emits nothing and reports no pass done.
      cut = (c % 2 == 0) && restart_r[c|1];
      if (restart_r[c] || cut) begin
        hold_nxt = 1'b1;
        for (int e = 0; e < CARRIER_JOBS; e++) begin
          index = {CARRIER_BITS'(c), 2'(e)};
          job   = merged_job[index];
          if (job.valid && (restart_r[c] || job.pair)) begin
            if (job.half) begin
              job.half   = 1'b0;
              job.issued = job.issued - 1'b1;
              if (pair_hold_nxt.index == index) begin
                pair_hold_nxt.valid = 1'b0;
              end
            end
            if (job.issued != job.done) begin
              job.doomed = 1'b1;
            end else begin
              if (job.started) begin
                active_nxt[job.slot].exit = EXIT_ABORT;
                active_nxt[job.slot].issued_all = 1'b1;
              end
              job.valid = 1'b0;
            end
          end

          // Leave a job created in this cycle where only the secondary restarts
          if (restart_r[c] || (merged_job[index].valid && merged_job[index].pair)) begin
            job_nxt[index] = job;
          end
        end
      end
    end

    // Keep the unused fourth entry of every carrier empty
    for (int c = 0; c < CARRIERS; c++) begin
      job_nxt[4*c+CARRIER_JOBS] = '0;
    end
  end

  nd_sched_drops #(
      .CARRIERS(CARRIERS)
  ) u_drops (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_expire_valid  (drop_sweep_nxt),
      .i_expire_carrier(CARRIER_W'(sweep_index[ENTRY_W-1:2])),
      .i_expire_amount (drop_sweep_amount_nxt),
      .i_create_valid  (drop_create_nxt),
      .i_create_carrier(event_carrier),
      .i_realign       (realign_lost_nxt),
      .o_evt_drop_hyp  (o_evt_drop_hyp)
  );

  // Register job state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        job_r[i] <= '0;
      end
      for (int c = 0; c < CARRIERS; c++) begin
        newest_r[c] <= '0;
      end
      active_r[0] <= '0;
      active_r[1] <= '0;
      drain_r[0] <= '0;
      drain_r[1] <= '0;
      run_valid_r <= 1'b0;
      best_valid_r <= 1'b0;
      hold_r <= 1'b0;
      pair_hold_r <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        job_r[i] <= job_nxt[i];
      end
      for (int c = 0; c < CARRIERS; c++) begin
        newest_r[c] <= newest_nxt[c];
      end
      active_r <= active_nxt;
      drain_r <= drain_nxt;
      hold_r <= hold_nxt;
      pair_hold_r <= pair_hold_nxt;
      if (sweep_index == ENTRY_W'(ENTRIES - 1)) begin
        best_valid_r <= run_valid_nxt;
        run_valid_r  <= 1'b0;
      end else begin
        run_valid_r <= run_valid_nxt;
      end
    end
  end

  // Write a new job's fields, and its deadline once it is ready. The fourth entry of every
  // carrier is held at zero so that synthesis removes it.
  always_ff @(posedge i_clk) begin
    if (create_write) begin
      start_r[create_index] <= event_start;
      slot_num_r[create_index] <= event_slot;
      ring_start_r[create_index] <= event_ring;
    end
    if (ready_write) begin
      deadline_r[sweep_index] <= sweep_deadline;
    end
    for (int c = 0; c < CARRIERS; c++) begin
      start_r[4*c+CARRIER_JOBS] <= '0;
      slot_num_r[4*c+CARRIER_JOBS] <= '0;
      ring_start_r[4*c+CARRIER_JOBS] <= '0;
      deadline_r[4*c+CARRIER_JOBS] <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    run_index_r <= run_index_nxt;
    run_deadline_r <= run_deadline_nxt;
    if (sweep_index == ENTRY_W'(ENTRIES - 1)) begin
      best_index_r <= run_index_nxt;
    end
  end

  // Announce, end and abort jobs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_job_evt   <= '0;
      o_job_end   <= '0;
      o_job_abort <= '0;
    end else begin
      o_job_evt   <= job_evt_nxt;
      o_job_end   <= end_nxt;
      o_job_abort <= abort_nxt;
    end
  end

`ifndef SYNTHESIS
  // A new job only takes an open job state
  a_state_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (job_r[cmd_index_r].started || open_r[o_pass.slot]));

  // A pass done always has an owner
  a_done_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_done_r.valid |-> (active_r[pass_done_r.slot].valid || drain_r[pass_done_r.slot].valid));

  // A job moves to drain only after its announcement
  a_drain_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue_r && !job_r[issue_index_r].started && active_r[issue_slot_r].valid) |->
      !active_r[issue_slot_r].announce);

  // The secondary's pass follows its primary's pass with no other pass between them
  a_pair_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue && pair_hold_r.valid) |->
      ((cmd_index_r == pair_hold_r.index) && (o_pass.branch == BRANCH_SECONDARY)));

  a_pair_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue && (o_pass.branch == BRANCH_SECONDARY)) |-> pair_hold_r.valid);

  // A secondary's pass reads the odd carrier's ring
  a_pair_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue && (o_pass.branch != BRANCH_SINGLE)) |->
      (o_pass.carrier[0] == (o_pass.branch == BRANCH_SECONDARY)));

  // No job starts while the segment-start table is being built
  a_table_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> table_ready_r);

  // No pass of a carrier issues in the cycle its restart clears the job table, nor a pass of a
  // pair's branch at a restart of the other branch
  a_restart_no_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> !restart_r[o_pass.carrier[CARRIER_BITS-1:0]] && !((o_pass.branch != BRANCH_SINGLE) &&
      restart_r[o_pass.carrier[CARRIER_BITS-1:0]^CARRIER_BITS'(1)]));

  // No pass issues in the cycle that the sweep can drop its job
  a_swept_no_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> !((sweep_index == cmd_index_r) && (sweep_expire || sweep_late)));

  // The issue step only acts on a job that is still in the table
  a_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_r |-> job_r[issue_index_r].valid);
`endif

endmodule
