// Search job scheduler

module nd_sched_search
  import nd_pkg::*;
  import nd_search_pkg::*;
(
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

  // Keep three jobs a carrier, because the job of slot k can still run when slot k+2 starts.
  // Entries are indexed {carrier, job}, and job 3 of every carrier stays empty.
  localparam int unsigned CARRIER_JOBS = 3;
  localparam int unsigned ENTRIES = 4 * NUM_CARRIERS;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned DROP_W = 10;
  localparam int unsigned HYPS_PER_JOB = NUM_HYPS;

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

  // One search job of one carrier
  typedef struct packed {
    logic                   valid;
    logic                   epoch;
    logic                   ready;
    logic                   started;
    logic                   slot;
    logic                   doomed;
    logic [PASS_W-1:0]      issued;
    logic [PASS_W-1:0]      done;
    logic [CHIP_POS_W-1:0]  start_chip;
    logic [SLOT_NUM_W-1:0]  slot_num;
    logic [RING_CHIP_W-1:0] ring_start;
    logic [CYCLE_W-1:0]     deadline;
  } job_t;

  // Packed so that synthesis keeps the job table in flops
  job_t       [    ENTRIES-1:0] job_r;
  job_t       [    ENTRIES-1:0] job_nxt;
  logic       [            1:0] newest_r         [NUM_CARRIERS];
  logic       [            1:0] newest_nxt       [NUM_CARRIERS];
  logic                         pin_valid_r      [     ENTRIES];
  logic       [ CHIP_POS_W-1:0] pin_chip_r       [     ENTRIES];
  logic       [     DROP_W-1:0] drop_r           [NUM_CARRIERS];
  logic       [     DROP_W-1:0] drop_nxt         [NUM_CARRIERS];
  logic       [    CYCLE_W-1:0] now_r;

  // Job states shared with the noise estimator and the peak manager
  owner_t                       active_r         [           2];
  owner_t                       active_nxt       [           2];
  owner_t                       drain_r          [           2];
  owner_t                       drain_nxt        [           2];
  logic       [            1:0] open_r;
  logic       [            1:0] idle_r;
  job_evt_t                     end_nxt;
  job_evt_t                     abort_nxt;

  // Slot event pipeline
  logic                         event_valid_r;
  logic       [  CARRIER_W-1:0] event_carrier_r;
  logic       [ SLOT_NUM_W-1:0] event_slot_r;
  logic       [ CHIP_POS_W-1:0] event_start_r;
  logic       [RING_CHIP_W-1:0] event_ring_r;
  logic       [RING_CHIP_W-1:0] event_age_r;
  logic       [RING_CHIP_W-1:0] event_ring_len;
  logic       [RING_CHIP_W-1:0] event_ring_start;

  // Sweep pipeline
  logic       [    ENTRY_W-1:0] sweep_r;
  logic       [    ENTRY_W-1:0] s1_index_r;
  logic                         s1_valid_r;
  logic                         s1_epoch_r;
  logic       [ CHIP_POS_W-1:0] s1_start_r;
  logic       [ CHIP_POS_W-1:0] s1_wr_r;
  logic       [ CAPACITY_W-1:0] s1_cpc_r;
  nw_e                          s1_nw_r;
  logic       [    ENTRY_W-1:0] s2_index_r;
  logic                         s2_valid_r;
  logic                         s2_epoch_r;
  logic       [ CHIP_POS_W-1:0] s2_age_r;
  logic       [    CYCLE_W-1:0] s2_period_r;
  nw_e                          s2_nw_r;
  logic       [    ENTRY_W-1:0] s3_index_r;
  logic                         s3_epoch_r;
  logic                         s3_ready_r;
  logic                         s3_expire_r;
  logic       [    CYCLE_W-1:0] s3_deadline_r;

  // Earliest deadline
  logic                         run_valid_r;
  logic                         run_valid_nxt;
  logic       [    ENTRY_W-1:0] run_index_r;
  logic       [    ENTRY_W-1:0] run_index_nxt;
  logic       [    CYCLE_W-1:0] run_deadline_r;
  logic       [    CYCLE_W-1:0] run_deadline_nxt;
  logic                         best_valid_r;
  logic       [    ENTRY_W-1:0] best_index_r;

  // Pass offer
  logic       [    ENTRY_W-1:0] cmd_index_r;
  logic                         cmd_valid_r;
  pass_cmd_t                    cmd_r;
  logic                         issue;
  logic                         issue_r;
  logic       [    ENTRY_W-1:0] issue_index_r;
  logic                         issue_slot_r;
  pass_done_t                   pass_done_r;
  logic                         table_ready_r;
  logic                         event2_valid_r;
  logic       [  CARRIER_W-1:0] event2_carrier_r;
  logic       [ SLOT_NUM_W-1:0] event2_slot_r;
  logic       [ CHIP_POS_W-1:0] event2_start_r;
  logic       [ CHIP_POS_W-1:0] event_wr_r;
  logic       [RING_CHIP_W-1:0] event2_ring_r;
  job_evt_t                     job_evt_nxt;

  // Registered inputs
  seg_e                         cfg_m_r          [NUM_CARRIERS];
  nw_e                          cfg_nw_r         [NUM_CARRIERS];
  logic       [ CAPACITY_W-1:0] cpc_r            [NUM_CARRIERS];
  logic                         restart_r        [NUM_CARRIERS];
  logic                         realign_drop_r   [NUM_CARRIERS];
  logic                         cmd_ok_r;
  logic                         hold_r;
  logic                         hold_nxt;

  // Drop counter output
  logic       [  CARRIER_W-1:0] drop_scan_r;
  evt_t                         drop_evt_nxt;

  // Functions and the offer read a few fields of a job
  /* verilator lint_off UNUSEDSIGNAL */

  // Eligible for its next pass
  function automatic logic eligible(job_t job, seg_e m, logic [1:0] open);
    return job.valid && job.ready && !job.doomed && (job.issued < job_passes(m)) &&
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
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      cfg_m_r[c] <= i_cfg[c].m;
      cfg_nw_r[c] <= i_cfg[c].nw;
      cpc_r[c] <= cycles_per_chip(i_glb.capacity, i_cfg[c].rate);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        restart_r[c] <= 1'b0;
        realign_drop_r[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        restart_r[c] <= i_restart[c];
        realign_drop_r[c] <= i_realign[c] && i_realign_drop[c];
      end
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

  // Capture a slot start and place it in the ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= i_slot_evt.valid && i_cfg[i_slot_evt.carrier].enable &&
          i_wr_pos[i_slot_evt.carrier].active && !i_restart[i_slot_evt.carrier] &&
          !restart_r[i_slot_evt.carrier];
    end
  end

  always_ff @(posedge i_clk) begin
    event_carrier_r <= i_slot_evt.carrier;
    event_slot_r <= i_slot_evt.slot_num;
    event_start_r <= i_slot_evt.start_chip;
    event_ring_r <= i_wr_pos[i_slot_evt.carrier].ring;
    event_wr_r <= i_wr_pos[i_slot_evt.carrier].chip;
  end

  // Measure how far the write position has passed the slot start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event2_valid_r <= 1'b0;
    end else begin
      event2_valid_r <= event_valid_r && !restart_r[event_carrier_r];
    end
  end

  always_ff @(posedge i_clk) begin
    event2_carrier_r <= event_carrier_r;
    event2_slot_r <= event_slot_r;
    event2_start_r <= event_start_r;
    event_age_r <= RING_CHIP_W'(event_wr_r - event_start_r);
    event2_ring_r <= event_ring_r;
  end

  assign event_ring_len = ring_chips(cfg_nw_r[event2_carrier_r]);
  assign event_ring_start = (event2_ring_r >= event_age_r) ? event2_ring_r - event_age_r :
      event2_ring_r + event_ring_len - event_age_r;

  // Sweep every job once in 64 cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else begin
      sweep_r <= sweep_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [CARRIER_W-1:0] carrier;
    carrier = sweep_r[ENTRY_W-1:2];
    s1_index_r <= sweep_r;
    s1_valid_r <= job_r[sweep_r].valid;
    s1_epoch_r <= job_r[sweep_r].epoch;
    s1_start_r <= job_r[sweep_r].start_chip;
    s1_wr_r <= i_wr_pos[carrier].chip;
    s1_cpc_r <= cpc_r[carrier];
    s1_nw_r <= cfg_nw_r[carrier];
  end

  always_ff @(posedge i_clk) begin
    s2_index_r <= s1_index_r;
    s2_valid_r <= s1_valid_r;
    s2_epoch_r <= s1_epoch_r;
    s2_age_r <= s1_wr_r - s1_start_r;
    s2_period_r <= CYCLE_W'(s1_cpc_r) << nw_log2(s1_nw_r);
    s2_nw_r <= s1_nw_r;
  end

  // Mark a job ready once chip S_k + N_W + 94 is written, and expire it at S_k + 2 N_W + 81.
  // The ring is written in whole 16-chip words, so the word holding S_k can reopen 15 chips early.
  always_ff @(posedge i_clk) begin
    logic [CHIP_POS_W-1:0] ready_age;
    logic [CHIP_POS_W-1:0] expire_age;
    ready_age  = CHIP_POS_W'(16'(nw_chips(s2_nw_r)) + 16'(WINDOW_CHIPS - 1));
    expire_age = CHIP_POS_W'(16'({nw_chips(s2_nw_r), 1'b0}) + 16'(WINDOW_CHIPS - 15));
    s3_index_r <= s2_index_r;
    s3_epoch_r <= s2_epoch_r;
    s3_ready_r <= s2_valid_r && (s2_age_r >= ready_age);
    s3_expire_r <= s2_valid_r && (s2_age_r >= expire_age);
    s3_deadline_r <= now_r + s2_period_r;
  end

  // Offer the chosen job's next pass. The offer is checked a cycle ahead, and it is held for
  // a cycle after any issue, restart or expiry because those change the state it was checked on.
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
    o_pass.valid = cmd_valid_r && cmd_ok_r && !hold_r && table_ready_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
    end else begin
      cmd_valid_r <= best_valid_r;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge i_clk) begin
    job_t                   job;
    logic [  CARRIER_W-1:0] carrier;
    logic [      HYP_W-1:0] h0;
    logic [RING_CHIP_W-1:0] ring;
    logic [RING_CHIP_W-1:0] ring_len;
    job = job_r[best_index_r];
    carrier = best_index_r[ENTRY_W-1:2];
    h0 = (cfg_m_r[carrier] == SEG_128) ? HYP_W'({job.issued, 5'd0}) :
        HYP_W'({job.issued, 5'd0}) + HYP_W'({job.issued, 4'd0});
    ring_len = ring_chips(cfg_nw_r[carrier]);
    ring = job.ring_start + RING_CHIP_W'(h0 >> 1);
    cmd_index_r <= best_index_r;
    cmd_ok_r <= eligible(
        job, cfg_m_r[carrier], open_r
    ) && (job.started ||
          open_r[job.started?job.slot : (idle_r[0]?1'b0 : idle_r[1]?1'b1 : !open_r[0])]);
    cmd_r.valid <= 1'b1;
    cmd_r.slot <= job.started ? job.slot : (idle_r[0] ? 1'b0 : idle_r[1] ? 1'b1 : !open_r[0]);
    cmd_r.carrier <= carrier;
    cmd_r.nw <= cfg_nw_r[carrier];
    cmd_r.m <= cfg_m_r[carrier];
    cmd_r.h0 <= h0;
    cmd_r.ring_chip <= (ring >= ring_len) ? ring - ring_len : ring;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Job of each update step, forwarded from the steps before it
  job_t                 issue_job;
  job_t                 done_job;
  job_t                 sweep_job;
  logic [  ENTRY_W-1:0] done_index;
  job_t                 drain_job;
  job_t                 active_job;
  job_t [  ENTRIES-1:0] merged_job;
  logic                 sweep_write;

  // Dropped hypotheses are added a cycle late, away from the job update
  logic                 drop_sweep_r;
  logic                 drop_sweep_nxt;
  logic [CARRIER_W-1:0] drop_sweep_carrier_r;
  logic [          7:0] drop_sweep_amount_r;
  logic [          7:0] drop_sweep_amount_nxt;
  logic                 drop_create_r;
  logic                 drop_create_nxt;
  logic [CARRIER_W-1:0] drop_create_carrier_r;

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
    logic  [CARRIER_W-1:0] carrier;
    logic  [  ENTRY_W-1:0] index;
    logic                  placed;
    logic                  from_drain;
    exit_e                 leave;
    job_t                  job;

    carrier = '0;
    index = '0;
    from_drain = 1'b0;
    leave = EXIT_NONE;
    job = '0;

    for (int c = 0; c < NUM_CARRIERS; c++) begin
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
    placed = 1'b0;
    drop_sweep_nxt = 1'b0;
    drop_sweep_amount_nxt = '0;
    drop_create_nxt = 1'b0;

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
        active_nxt[issue_slot_r].info.carrier = carrier;
        active_nxt[issue_slot_r].info.slot_num = issue_job.slot_num;
        active_nxt[issue_slot_r].info.start_chip = issue_job.start_chip;
        active_nxt[issue_slot_r].info.nw = cfg_nw_r[carrier];
      end
      issue_job.issued = issue_job.issued + 1'b1;
      if (issue_job.issued == job_passes(cfg_m_r[carrier])) begin
        active_nxt[issue_job.slot].issued_all = 1'b1;
      end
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
    index   = s3_index_r;
    carrier = index[ENTRY_W-1:2];
    if (pass_done_r.valid && (done_index == index)) begin
      sweep_job = done_job;
    end else if (issue_r && (issue_index_r == index)) begin
      sweep_job = issue_job;
    end else begin
      sweep_job = job_r[index];
    end
    sweep_write = sweep_job.valid && (sweep_job.epoch == s3_epoch_r);
    if (sweep_write) begin
      if (s3_ready_r && !sweep_job.ready) begin
        sweep_job.ready = 1'b1;
        sweep_job.deadline = s3_deadline_r;
      end
      if (s3_expire_r && !sweep_job.doomed && (sweep_job.issued < job_passes(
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
      if (!s3_expire_r && eligible(
              job_r[index], cfg_m_r[carrier], open_r
          ) && (!run_valid_nxt || $signed(
              job_r[index].deadline - run_deadline_nxt
          ) < 0)) begin
        run_valid_nxt = 1'b1;
        run_index_nxt = index;
        run_deadline_nxt = job_r[index].deadline;
      end
    end

    // Merge the three steps per entry, the last step wins
    for (int i = 0; i < ENTRIES; i++) begin
      if (sweep_write && (s3_index_r == ENTRY_W'(i))) begin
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
    if (event2_valid_r && !restart_r[event2_carrier_r]) begin
      carrier = event2_carrier_r;
      for (int e = 0; e < CARRIER_JOBS; e++) begin
        index = {carrier, 2'(e)};
        if (!placed && !job_nxt[index].valid) begin
          placed = 1'b1;
          job = '0;
          job.valid = 1'b1;
          job.epoch = !job_nxt[index].epoch;
          job.start_chip = event2_start_r;
          job.slot_num = event2_slot_r;
          job.ring_start = event_ring_start;
          job_nxt[index] = job;
          newest_nxt[carrier] = 2'(e);
        end
      end
      drop_create_nxt = !placed;
    end

    for (int c = 0; c < NUM_CARRIERS; c++) begin
      // Drop the job of the slot in progress at a realignment
      if (realign_drop_r[c]) begin
        index = {4'(c), newest_nxt[c]};
        if (job_nxt[index].valid && !job_nxt[index].ready) begin
          job_nxt[index].valid = 1'b0;
        end
      end

      // Discard every job of a restarted carrier, passes in flight finish first. The merged job is
      // read because a restart blocks the job creation, and a realignment only clears a job that
      // never issued, which the restart clears as well.
      if (restart_r[c]) begin
        hold_nxt = 1'b1;
        for (int e = 0; e < CARRIER_JOBS; e++) begin
          index = {4'(c), 2'(e)};
          job   = merged_job[index];
          if (job.valid) begin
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
          job_nxt[index] = job;
        end
      end
    end

    // Keep the unused fourth entry of every carrier empty
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      job_nxt[4*c+CARRIER_JOBS] = '0;
    end
  end

  // Add the dropped hypotheses and emit one carrier's count a cycle
  always_comb begin
    drop_evt_nxt = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      drop_nxt[c] = drop_r[c];
      if (drop_sweep_r && (drop_sweep_carrier_r == CARRIER_W'(c))) begin
        drop_nxt[c] = drop_nxt[c] + DROP_W'(drop_sweep_amount_r);
      end
      if (drop_create_r && (drop_create_carrier_r == CARRIER_W'(c))) begin
        drop_nxt[c] = drop_nxt[c] + DROP_W'(HYPS_PER_JOB);
      end
      if (realign_drop_r[c]) begin
        drop_nxt[c] = drop_nxt[c] + DROP_W'(HYPS_PER_JOB);
      end
    end
    if (drop_r[drop_scan_r] != '0) begin
      drop_evt_nxt.valid = 1'b1;
      drop_evt_nxt.carrier = drop_scan_r;
      drop_evt_nxt.amount = (drop_r[drop_scan_r] > DROP_W'(255)) ? 8'd255 : 8'(drop_r[drop_scan_r]);
      drop_nxt[drop_scan_r] = drop_nxt[drop_scan_r] - DROP_W'(drop_evt_nxt.amount);
    end
  end

  always_ff @(posedge i_clk) begin
    drop_sweep_carrier_r  <= s3_index_r[ENTRY_W-1:2];
    drop_sweep_amount_r   <= drop_sweep_amount_nxt;
    drop_create_carrier_r <= event2_carrier_r;
  end

  // Register job state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        job_r[i] <= '0;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        newest_r[c] <= '0;
        drop_r[c]   <= '0;
      end
      active_r[0] <= '0;
      active_r[1] <= '0;
      drain_r[0] <= '0;
      drain_r[1] <= '0;
      run_valid_r <= 1'b0;
      best_valid_r <= 1'b0;
      drop_scan_r <= '0;
      hold_r <= 1'b0;
      drop_sweep_r <= 1'b0;
      drop_create_r <= 1'b0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        job_r[i] <= job_nxt[i];
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        newest_r[c] <= newest_nxt[c];
        drop_r[c]   <= drop_nxt[c];
      end
      active_r <= active_nxt;
      drain_r <= drain_nxt;
      drop_scan_r <= drop_scan_r + 1'b1;
      hold_r <= hold_nxt;
      drop_sweep_r <= drop_sweep_nxt;
      drop_create_r <= drop_create_nxt;
      if (s3_index_r == ENTRY_W'(ENTRIES - 1)) begin
        best_valid_r <= run_valid_nxt;
        run_valid_r  <= 1'b0;
      end else begin
        run_valid_r <= run_valid_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    run_index_r <= run_index_nxt;
    run_deadline_r <= run_deadline_nxt;
    if (s3_index_r == ENTRY_W'(ENTRIES - 1)) begin
      best_index_r <= run_index_nxt;
    end
  end

  // Announce, end and abort jobs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_job_evt <= '0;
      o_job_end <= '0;
      o_job_abort <= '0;
      o_evt_drop_hyp <= '0;
    end else begin
      o_job_evt <= job_evt_nxt;
      o_evt_drop_hyp <= drop_evt_nxt;
      o_job_end <= end_nxt;
      o_job_abort <= abort_nxt;
    end
  end

  // Pin the first chip of the oldest pass still reading
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [PASS_W-1:0] done;
      done = job_r[i].done;
      pin_valid_r[i] <= job_r[i].valid;
      pin_chip_r[i] <= job_r[i].start_chip + ((cfg_m_r[i>>2] == SEG_128) ?
          CHIP_POS_W'({done, 4'd0}) : CHIP_POS_W'({done, 4'd0}) + CHIP_POS_W'({done, 3'd0}));
    end
  end

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_pin
    logic                    valid  [CARRIER_JOBS];
    logic [  CHIP_POS_W-1:0] chip   [CARRIER_JOBS];
    logic [CARRIER_JOBS-1:0] earlier[CARRIER_JOBS];

    // Compare every pair in one level, then select
    always_comb begin
      for (int e = 0; e < CARRIER_JOBS; e++) begin
        valid[e] = pin_valid_r[4*c+e];
        chip[e]  = pin_chip_r[4*c+e];
      end
      for (int a = 0; a < CARRIER_JOBS; a++) begin
        for (int b = 0; b < CARRIER_JOBS; b++) begin
          earlier[a][b] = !valid[b] || (a == b) ||
              ((a < b) ? ($signed(chip[a] - chip[b]) <= 0) : ($signed(chip[a] - chip[b]) < 0));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_search_pin[c] <= '0;
      end else begin
        o_search_pin[c].valid <= valid[0] || valid[1] || valid[2];
        o_search_pin[c].chip  <= '0;
        for (int e = 0; e < CARRIER_JOBS; e++) begin
          if (valid[e] && (&earlier[e])) begin
            o_search_pin[c].chip <= chip[e];
          end
        end
      end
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

  // No job starts while the segment-start table is being built
  a_table_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> table_ready_r);
`endif

endmodule
