// Ingress testbench

module tb_ingress
  import nd_pkg::*;
();

  localparam int unsigned WATCHDOG_CYCLES = 2000000;

  typedef struct {
    logic [REGION_W-1:0]    word;
    logic [RING_WORD_W-1:0] data;
    bit                     overflow;
  } write_t;

  typedef struct {
    int unsigned num;
    int unsigned start;
  } slot_t;

  logic                           clk = 1'b0;
  logic                           rst_n;
  bit                             active;
  int                             errors;
  int                             cycles;

  // Port stimulus, driven at the falling edge
  logic                           tvalid;
  logic                           tready;
  logic         [AXIS_DATA_W-1:0] tdata;
  logic         [  CARRIER_W-1:0] tuser;
  logic                           frame_tick;
  pin_t                           search_pin   [NUM_CARRIERS];
  pin_t                           verify_pin   [NUM_CARRIERS];
  bit                             commit_req   [NUM_CARRIERS];
  carrier_cfg_t                   commit_cfg   [NUM_CARRIERS];
  bit                             force_req    [NUM_CARRIERS];

  // Register block stand-in, updated at the rising edge
  carrier_cfg_t                   cfg_active   [NUM_CARRIERS];
  carrier_cfg_t                   cfg_shadow   [NUM_CARRIERS];
  logic                           pending_r    [NUM_CARRIERS];
  logic                           restart_r    [NUM_CARRIERS];
  global_cfg_t                    glb;

  // Outputs
  logic                           commit_ready [NUM_CARRIERS];
  logic                           beat         [NUM_CARRIERS];
  pair_evt_t                      pair_evt;
  logic                           apply        [NUM_CARRIERS];
  smem_wr_t                       smem_wr;
  wr_pos_t                        wr_pos       [NUM_CARRIERS];
  slot_evt_t                      slot_evt;
  logic                           realign      [NUM_CARRIERS];
  logic                           realign_drop [NUM_CARRIERS];
  logic         [     GAIN_W-1:0] gain         [NUM_CARRIERS];
  evt_t                           evt_discard;
  evt_t                           evt_overflow;

  tb_ingress_pair u_pair ();

  nd_ingress u_ingress (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(tvalid),
      .o_s_axis_tready(tready),
      .i_s_axis_tdata (tdata),
      .i_s_axis_tuser (tuser),
      .i_frame_tick   (frame_tick),
      .i_cfg          (cfg_active),
      .i_glb          (glb),
      .i_restart      (restart_r),
      .i_search_pin   (search_pin),
      .i_verify_pin   (verify_pin),
      .o_commit_ready (commit_ready),
      .o_beat         (beat),
      .o_pair_evt     (pair_evt),
      .o_smem_wr      (smem_wr),
      .o_wr_pos       (wr_pos),
      .o_slot_evt     (slot_evt),
      .o_realign      (realign),
      .o_realign_drop (realign_drop),
      .o_gain         (gain),
      .o_evt_discard  (evt_discard),
      .o_evt_overflow (evt_overflow)
  );

  // Reference model state per carrier
  bit                            m_running         [NUM_CARRIERS];
  bit                            m_phase           [NUM_CARRIERS];
  int unsigned                   m_chip            [NUM_CARRIERS];
  int unsigned                   m_ring            [NUM_CARRIERS];
  int unsigned                   m_left            [NUM_CARRIERS];
  int unsigned                   m_num             [NUM_CARRIERS];
  bit                            m_started         [NUM_CARRIERS];
  int unsigned                   m_gain            [NUM_CARRIERS];
  int unsigned                   m_acc             [NUM_CARRIERS];
  int unsigned                   m_count           [NUM_CARRIERS];
  logic        [            7:0] m_even            [NUM_CARRIERS];
  logic        [RING_WORD_W-1:0] m_open            [NUM_CARRIERS];
  write_t                        exp_writes        [NUM_CARRIERS] [$];
  slot_t                         exp_slots         [NUM_CARRIERS] [$];
  bit                            exp_realign       [NUM_CARRIERS] [$];
  int                            ovf_check_carrier;
  bit                            ovf_check_flag;
  bit                            ovf_check_due;
  int unsigned                   written           [NUM_CARRIERS];
  bit                            wr_active         [NUM_CARRIERS];
  int unsigned                   m_discards        [NUM_CARRIERS];
  int unsigned                   d_discards        [NUM_CARRIERS];
  int unsigned                   m_overflows       [NUM_CARRIERS];
  int unsigned                   d_overflows       [NUM_CARRIERS];
  int unsigned                   total_writes;
  int unsigned                   total_slots;
  int unsigned                   total_applies;
  int unsigned                   total_realigns;
  int unsigned                   total_drops;
  int unsigned                   total_discards;
  int unsigned                   boundary_applies;
  int unsigned                   tick_applies;
  int unsigned                   ring_wraps;
  int unsigned                   max_word;
  int unsigned                   agc_up;
  int unsigned                   agc_down;
  int unsigned                   total_overflows;

  // Port beat of the previous edge
  bit                            beat_prev;
  logic        [  CARRIER_W-1:0] beat_prev_carrier;
  logic        [AXIS_DATA_W-1:0] beat_prev_data;
  bit                            tick_prev;

  // Drive the clock only for a selected test
  initial begin
    active = $test$plusargs("front_ingress");
    if (active) begin
      forever #1 clk = ~clk;
    end
  end

  // Stop a hung test
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_ingress: watchdog expired after %0d cycles", cycles);
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 30) $display("tb_ingress: FAIL at cycle %0d: %s", cycles, what);
    end
  endtask

  function automatic int unsigned word_chips(nw_e nw);
    return (nw == NW_1024) ? 1024 : (nw == NW_2048) ? 2048 : 4096;
  endfunction

  function automatic int unsigned ring_length(nw_e nw);
    return 2 * word_chips(nw) + 96;
  endfunction

  // Requantize one component, t = (x * g) >>> 13 clamped to [-8, 7]
  function automatic logic [3:0] ref_level(logic [11:0] x, int unsigned g);
    longint product;
    longint t;
    product = longint'($signed(x)) * longint'(g);
    t = product >>> 13;
    if (t > 7) t = 7;
    if (t < -8) t = -8;
    return 4'(t);
  endfunction

  function automatic int unsigned ref_magnitude(logic [3:0] u);
    int v;
    v = 2 * int'($signed(u)) + 1;
    return (v < 0) ? -v : v;
  endfunction

  // Restart one carrier in the model
  task automatic model_restart(input int c);
    m_running[c] = cfg_active[c].enable && glb.enable;
    m_phase[c] = 1'b0;
    m_chip[c] = 0;
    m_ring[c] = 0;
    m_left[c] = cfg_active[c].window_offset;
    m_num[c] = 0;
    m_started[c] = 1'b0;
    m_gain[c] = cfg_active[c].agc_gain_init;
    m_acc[c] = 0;
    m_count[c] = 0;
    exp_writes[c].delete();
    exp_slots[c].delete();
    exp_realign[c].delete();
    written[c]   = 0;
    wr_active[c] = m_running[c];
  endtask

  // Reset every carrier in the model
  task automatic model_reset();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      m_running[c] = 1'b0;
      m_phase[c] = 1'b0;
      m_chip[c] = 0;
      m_ring[c] = 0;
      m_left[c] = 0;
      m_num[c] = 0;
      m_started[c] = 1'b0;
      m_gain[c] = 0;
      m_acc[c] = 0;
      m_count[c] = 0;
      exp_writes[c].delete();
      exp_slots[c].delete();
      exp_realign[c].delete();
      written[c] = 0;
      wr_active[c] = 1'b0;
      m_discards[c] = 0;
      d_discards[c] = 0;
      m_overflows[c] = 0;
      d_overflows[c] = 0;
    end
    ovf_check_due = 1'b0;
  endtask

  // Model one accepted sample of a running carrier
  task automatic model_sample(input int c, input logic [AXIS_DATA_W-1:0] data);
    logic [3:0] u_i;
    logic [3:0] u_q;
    int unsigned target;
    u_i = ref_level(data[11:0], m_gain[c]);
    u_q = ref_level(data[27:16], m_gain[c]);

    // Accumulate the AGC block
    m_acc[c] += ref_magnitude(u_i) + ref_magnitude(u_q);
    m_count[c]++;
    if (m_count[c] == 256) begin
      target = int'(cfg_active[c].agc_target) << 5;
      if (!cfg_active[c].agc_freeze) begin
        if (m_acc[c] > target + (target >> 3)) begin
          m_gain[c] = m_gain[c] - (m_gain[c] >> 4);
          agc_down++;
        end else if (m_acc[c] < target - (target >> 3)) begin
          m_gain[c] = m_gain[c] + (m_gain[c] >> 4);
          if (m_gain[c] > 65535) m_gain[c] = 65535;
          agc_up++;
        end
      end
      m_acc[c]   = 0;
      m_count[c] = 0;
    end

    // Assemble the chip and write its word
    if (!m_phase[c]) begin
      m_even[c]  = {u_q, u_i};
      m_phase[c] = 1'b1;
    end else begin
      write_t      w;
      int unsigned slot;
      int unsigned overwritten;
      slot = m_ring[c] % 16;
      if (slot == 0) m_open[c] = '0;
      m_open[c][slot*16+:16] = {u_q, u_i, m_even[c]};
      w.word = REGION_W'(m_ring[c] / 16);
      w.data = m_open[c];

      // Flag a write over a pinned chip of the word it replaces
      overwritten = (m_chip[c] | 15) - ring_length(cfg_active[c].nw);
      w.overflow = (search_pin[c].valid && int'(overwritten - search_pin[c].chip) >= 0) ||
          (verify_pin[c].valid && int'(overwritten - verify_pin[c].chip) >= 0);
      if (w.overflow) m_overflows[c]++;
      exp_writes[c].push_back(w);

      // Start a slot on its first chip
      if (m_left[c] == 0) begin
        exp_slots[c].push_back('{m_num[c], m_chip[c]});
        m_num[c]++;
        m_left[c] = word_chips(cfg_active[c].nw) - 1;
        m_started[c] = 1'b1;
      end else begin
        m_left[c]--;
      end
      if (w.word > max_word) max_word = w.word;
      m_chip[c]++;
      m_ring[c] = (m_ring[c] + 1) % ring_length(cfg_active[c].nw);
      if (m_ring[c] == 0) ring_wraps++;
      m_phase[c] = 1'b0;
    end
  endtask

  // Compare outputs, then advance the model, at every rising edge
  always @(posedge clk) begin
    bit          expect_ready  [NUM_CARRIERS];
    int unsigned left_before   [NUM_CARRIERS];
    bit          running_before[NUM_CARRIERS];
    bit          phase_before  [NUM_CARRIERS];
    int          c;
    write_t      w;
    slot_t       s;
    bit          drop;
    bit          moved;
    if (active) begin
      // Check write positions from the writes seen so far
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        check(wr_pos[c].active == wr_active[c], $sformatf("carrier %0d active", c));
        check(wr_pos[c].chip == written[c], $sformatf(
              "carrier %0d wr_pos chip %0d expect %0d", c, wr_pos[c].chip, written[c]));
        // The configuration in force changes in the restart cycle, ahead of the position
        check(restart_r[c] || int'(wr_pos[c].ring) == written[c] % ring_length(cfg_active[c].nw),
              $sformatf("carrier %0d wr_pos ring %0d", c, wr_pos[c].ring));
      end

      // Check the overflow event of the previous write
      if (ovf_check_due) begin
        check(
            evt_overflow.valid == ovf_check_flag && (!ovf_check_flag ||
              evt_overflow.carrier == CARRIER_W'(ovf_check_carrier)),
            "overflow event");
      end else begin
        check(!evt_overflow.valid || !rst_n, "overflow without a write");
      end
      ovf_check_due = 1'b0;
      if (evt_overflow.valid) d_overflows[evt_overflow.carrier]++;

      // Check each ring write against the model
      if (smem_wr.valid) begin
        c = int'(smem_wr.carrier);
        total_writes++;
        if (exp_writes[c].size() == 0) begin
          check(1'b0, $sformatf("carrier %0d unexpected write of word %0d", c, smem_wr.word));
        end else begin
          w = exp_writes[c].pop_front();
          check(smem_wr.word == w.word, $sformatf(
                "carrier %0d word %0d expect %0d", c, smem_wr.word, w.word));
          check(smem_wr.data == w.data, $sformatf(
                "carrier %0d word %0d data\n  %h\n  expect %h", c, w.word, smem_wr.data, w.data));
          written[c]++;
          if (!restart_r[c] && rst_n) begin
            ovf_check_due = 1'b1;
            ovf_check_flag = w.overflow;
            ovf_check_carrier = c;
          end
        end
      end

      // Check slot events and realignments in order
      if (slot_evt.valid) begin
        c = int'(slot_evt.carrier);
        total_slots++;
        if (exp_slots[c].size() == 0) begin
          check(1'b0, $sformatf("carrier %0d unexpected slot event", c));
        end else begin
          s = exp_slots[c].pop_front();
          check(slot_evt.slot_num == SLOT_NUM_W'(s.num) && slot_evt.start_chip == s.start,
                $sformatf(
                "carrier %0d slot %0d at %0d expect slot %0d at %0d",
                c,
                slot_evt.slot_num,
                slot_evt.start_chip,
                s.num,
                s.start
                ));
        end
      end
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        c = carrier;
        if (realign[c]) begin
          total_realigns++;
          if (exp_realign[c].size() == 0) begin
            check(1'b0, $sformatf("carrier %0d unexpected realign", c));
          end else begin
            drop = exp_realign[c].pop_front();
            if (drop) total_drops++;
            check(realign_drop[c] == drop, $sformatf(
                  "carrier %0d realign drop %0d expect %0d", c, realign_drop[c], drop));
          end
        end else begin
          check(!realign_drop[c], "drop without realign");
        end
      end
      if (evt_discard.valid) d_discards[evt_discard.carrier]++;

      if (!rst_n) begin
        model_reset();
      end else begin
        // Restart carriers seen restarting in this cycle
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          left_before[c] = m_left[c];
          running_before[c] = m_running[c];
          phase_before[c] = m_phase[c];
          if (restart_r[c]) model_restart(c);
        end

        // Apply the frame tick ahead of the beat of the same cycle
        if (tick_prev) begin
          for (int c = 0; c < NUM_CARRIERS; c++) begin
            if (m_running[c] && !restart_r[c]) begin
              moved = m_left[c] != cfg_active[c].window_offset;
              exp_realign[c].push_back(m_started[c] && moved);

              // Leave no slot in progress until the slot 0 of a moved tick starts
              if (moved) m_started[c] = 1'b0;
              m_left[c] = cfg_active[c].window_offset;
              m_num[c]  = 0;
            end
          end
        end

        // Work out where a commit may take effect at this edge, from the state before it
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          expect_ready[c] = !running_before[c];
        end
        if (beat_prev) begin
          c = int'(beat_prev_carrier);
          if (running_before[c] && phase_before[c] && left_before[c] == 1) begin
            expect_ready[c] = 1'b1;
            if (pending_r[c] && !restart_r[c]) begin
              boundary_applies++;
              if (tick_prev) tick_applies++;
            end
          end
          if (!m_running[c]) m_discards[c]++;
          else model_sample(c, beat_prev_data);
        end
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          check(commit_ready[c] == expect_ready[c], $sformatf(
                "carrier %0d commit ready %0d expect %0d", c, commit_ready[c], expect_ready[c]));
          if (apply[c]) total_applies++;
        end
      end

      // Remember this edge's port beat for the next one
      beat_prev = tvalid && tready;
      beat_prev_carrier = tuser;
      beat_prev_data = tdata;
      tick_prev = frame_tick && tready;
    end
  end

  // Register block stand-in
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      apply[c] = commit_ready[c] && pending_r[c] && !restart_r[c];
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (!rst_n) begin
        pending_r[c]  <= 1'b0;
        restart_r[c]  <= 1'b0;
        cfg_active[c] <= '0;
        cfg_shadow[c] <= '0;
      end else begin
        restart_r[c] <= apply[c] || force_req[c];
        if (apply[c]) begin
          cfg_active[c] <= cfg_shadow[c];
          pending_r[c]  <= 1'b0;
        end else if (commit_req[c] && !pending_r[c]) begin
          cfg_shadow[c] <= commit_cfg[c];
          pending_r[c]  <= 1'b1;
        end
      end
    end
  end

  // Stimulus helpers
  int amplitude[NUM_CARRIERS];

  function automatic logic [AXIS_DATA_W-1:0] random_sample(int c);
    int i_value;
    int q_value;
    i_value = $urandom_range(0, 2 * amplitude[c]) - amplitude[c];
    q_value = $urandom_range(0, 2 * amplitude[c]) - amplitude[c];
    if (i_value > 2047) i_value = 2047;
    if (i_value < -2048) i_value = -2048;
    if (q_value > 2047) q_value = 2047;
    if (q_value < -2048) q_value = -2048;
    return {4'($urandom), 12'(q_value), 4'($urandom), 12'(i_value)};
  endfunction

  function automatic carrier_cfg_t random_cfg(bit enable);
    carrier_cfg_t cfg;
    cfg = '0;
    cfg.enable = enable;
    cfg.rate = rate_e'($urandom_range(0, 2));
    cfg.nw = nw_e'($urandom_range(0, 3) == 3 ? 2 : $urandom_range(0, 1));
    cfg.m = SEG_256;
    cfg.r = 5'd4;
    cfg.xi_cpre = 8'h30;
    cfg.xi_cuw = 8'h50;
    cfg.agc_target = 8'($urandom_range(16, 120));
    cfg.agc_freeze = ($urandom_range(0, 5) == 0);
    cfg.agc_gain_init = 16'($urandom_range(16, 65535));
    cfg.window_offset = 12'($urandom_range(0, 40));
    return cfg;
  endfunction

  // Commit a configuration through the register stand-in
  task automatic commit(input int c, input carrier_cfg_t cfg);
    commit_cfg[c] = cfg;
    commit_req[c] = 1'b1;
    @(negedge clk);
    commit_req[c] = 1'b0;
  endtask

  // Wait for every pending commit to take effect
  task automatic wait_commits(input int limit);
    int waited = 0;
    bit any;
    do begin
      drive_cycle(90, -1, 0, 0);
      waited++;
      any = 1'b0;
      for (int c = 0; c < NUM_CARRIERS; c++) any |= pending_r[c];
    end while (any && waited < limit);
  endtask

  // Drive one cycle of random traffic
  task automatic drive_cycle(input int busy_pct, input int burst_carrier, input int burst_pct,
                             input int tick_per_mille);
    @(negedge clk);
    tvalid = $urandom_range(0, 99) < busy_pct;
    if (burst_carrier >= 0 && $urandom_range(0, 99) < burst_pct) begin
      tuser = 4'(burst_carrier);
    end else begin
      tuser = 4'($urandom);
    end
    tdata = random_sample(int'(tuser));
    frame_tick = $urandom_range(0, 999) < tick_per_mille;
  endtask

  task automatic idle_port();
    @(negedge clk);
    tvalid = 1'b0;
    frame_tick = 1'b0;
  endtask

  // Let the pipeline drain and compare the totals
  task automatic drain_and_compare(input string phase);
    repeat (16) idle_port();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      check(exp_writes[c].size() == 0, $sformatf(
            "%s: carrier %0d has %0d writes missing", phase, c, exp_writes[c].size()));
      check(exp_slots[c].size() == 0, $sformatf("%s: carrier %0d slot events missing", phase, c));
      check(exp_realign[c].size() == 0, $sformatf("%s: carrier %0d realigns missing", phase, c));
      check(d_discards[c] == m_discards[c], $sformatf(
            "%s: carrier %0d discards %0d expect %0d", phase, c, d_discards[c], m_discards[c]));
      check(d_overflows[c] == m_overflows[c], $sformatf(
            "%s: carrier %0d overflows %0d expect %0d", phase, c, d_overflows[c], m_overflows[c]));
      check(int'(gain[c]) == m_gain[c], $sformatf(
            "%s: carrier %0d gain %0d expect %0d", phase, c, gain[c], m_gain[c]));
    end
    $display("tb_ingress: %s done, %0d writes, %0d slots, %0d applies, %0d realigns (%0d drops)",
             phase, total_writes, total_slots, total_applies, total_realigns, total_drops);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      total_discards += d_discards[c];
      total_overflows += d_overflows[c];
      d_discards[c]  = 0;
      m_discards[c]  = 0;
      d_overflows[c] = 0;
      m_overflows[c] = 0;
    end
    $display(
        "tb_ingress: %0d discards, %0d overflows, %0d applies at a slot boundary, %0d AGC steps up and %0d down so far",
        total_discards, total_overflows, boundary_applies, agc_up, agc_down);
  endtask

  // Vary the carrier levels so that the AGC steps both ways
  task automatic shuffle_amplitudes();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      amplitude[c] = 1 << $urandom_range(3, 11);
    end
  endtask

  task automatic run_ingress();
    int seed = 5;
    void'($urandom(seed));
    shuffle_amplitudes();

    // Beats before any carrier runs are discarded
    $display("tb_ingress: discard with every carrier disabled");
    repeat (200) drive_cycle(70, -1, 0, 0);
    drain_and_compare("disabled carriers");

    // Enable twelve carriers
    glb.enable = 1'b1;
    for (int c = 0; c < 12; c++) commit(c, random_cfg(1'b1));
    wait_commits(100);

    // Back-to-back beats of carrier 3 across words and ring wraps
    $display("tb_ingress: back-to-back beats of one carrier");
    for (int step = 0; step < 30000; step++) begin
      if (step % 5000 == 0) shuffle_amplitudes();
      drive_cycle(100, 3, 90, 0);
    end
    drain_and_compare("back-to-back");

    // Wrap the largest ring, carrier 15 at the top of the memory
    $display("tb_ingress: back-to-back beats over a full N_W 4096 ring");
    begin
      carrier_cfg_t cfg;
      cfg = random_cfg(1'b1);
      cfg.nw = NW_4096;
      commit(15, cfg);
      wait_commits(200000);
      for (int step = 0; step < 36000; step++) drive_cycle(100, 15, 95, 0);
      drain_and_compare("N_W 4096 wrap");
      check(max_word == REGION_WORDS - 1, $sformatf("highest ring word %0d", max_word));
      $display("tb_ingress: %0d ring wraps so far, highest ring word %0d", ring_wraps, max_word);
    end

    // Random traffic with frame ticks off the slot boundary
    $display("tb_ingress: frame ticks in random traffic");
    for (int step = 0; step < 40000; step++) begin
      if (step % 7000 == 0) shuffle_amplitudes();
      drive_cycle(80, 5, 30, 2);
    end
    drain_and_compare("frame ticks");

    // Commits to running and stopped carriers in mid-traffic
    $display("tb_ingress: commits at slot boundaries");
    for (int round = 0; round < 12; round++) begin
      commit(round % 16, random_cfg(round % 5 != 4));
      commit((round * 7 + 3) % 16, random_cfg(1'b1));
      for (int step = 0; step < 4000; step++) drive_cycle(90, round % 16, 40, 0);
    end
    wait_commits(200000);
    drain_and_compare("commits");

    // Commit and frame tick together
    $display("tb_ingress: commit with frame ticks");
    for (int round = 0; round < 6; round++) begin
      commit(round, random_cfg(1'b1));
      for (int step = 0; step < 6000; step++) drive_cycle(95, round, 60, 3);
    end
    wait_commits(200000);
    drain_and_compare("commit and tick");

    // Frame ticks in the cycle of a commit's slot boundary
    $display("tb_ingress: frame tick at the commit boundary");
    begin
      carrier_cfg_t cfg;
      cfg = random_cfg(1'b1);
      cfg.window_offset = 12'd1;
      commit(6, cfg);
      wait_commits(200000);
      for (int round = 0; round < 20; round++) begin
        cfg = random_cfg(1'b1);
        cfg.window_offset = 12'd1;
        commit(6, cfg);
        for (int step = 0; step < 400; step++) drive_cycle(95, 6, 70, 300);
      end
      wait_commits(200000);
    end
    drain_and_compare("tick at boundary");
    check(tick_applies > 0, "no commit met a frame tick at its boundary");
    $display("tb_ingress: %0d commits met a frame tick at their boundary", tick_applies);
    $display("tb_ingress: %0d ring wraps so far, highest ring word %0d", ring_wraps, max_word);

    // Drive the AGC into its gain ceiling
    $display("tb_ingress: AGC gain ceiling");
    begin
      carrier_cfg_t cfg;
      cfg = random_cfg(1'b1);
      cfg.agc_gain_init = 16'hf000;
      cfg.agc_target = 8'hf0;
      cfg.agc_freeze = 1'b0;
      commit(1, cfg);
      wait_commits(200000);
      amplitude[1] = 1;
      for (int step = 0; step < 6000; step++) drive_cycle(90, 1, 80, 0);
      drain_and_compare("gain ceiling");
      check(gain[1] == 16'hffff, $sformatf("gain %h below the ceiling", gain[1]));
      shuffle_amplitudes();
    end

    // Pins that the writes run over
    $display("tb_ingress: overflow with pinned chips");
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      search_pin[c].valid = (c % 3 == 0);
      search_pin[c].chip  = 32'($urandom_range(0, 6000));
      verify_pin[c].valid = (c % 3 == 1);
      verify_pin[c].chip  = 32'($urandom_range(0, 6000));
    end
    for (int step = 0; step < 40000; step++) drive_cycle(90, 0, 50, 0);
    drain_and_compare("overflow");
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      search_pin[c].valid = 1'b0;
      verify_pin[c].valid = 1'b0;
    end

    // Restarts that come without a commit, as after a gateway code write
    $display("tb_ingress: forced restarts in mid-traffic");
    for (int round = 0; round < 20; round++) begin
      for (int step = 0; step < 300; step++) drive_cycle(90, round % 12, 50, 1);
      @(negedge clk);
      for (int c = 0; c < NUM_CARRIERS; c++) force_req[c] = (round % 4 == 0) || (c == round % 12);
      tvalid = 1'b1;
      tuser  = 4'(round % 12);
      tdata  = random_sample(round % 12);
      @(negedge clk);
      for (int c = 0; c < NUM_CARRIERS; c++) force_req[c] = 1'b0;
      tvalid = 1'b1;
      tuser  = 4'(round % 12);
      tdata  = random_sample(round % 12);
    end
    drain_and_compare("forced restarts");

    // Clear and set the global enable, which restarts every carrier
    $display("tb_ingress: global enable cleared in mid-traffic");
    for (int round = 0; round < 2; round++) begin
      @(negedge clk);
      glb.enable = (round == 1);
      for (int c = 0; c < NUM_CARRIERS; c++) force_req[c] = 1'b1;
      tvalid = 1'b1;
      @(negedge clk);
      for (int c = 0; c < NUM_CARRIERS; c++) force_req[c] = 1'b0;
      for (int step = 0; step < 3000; step++) drive_cycle(90, 4, 40, 1);
      drain_and_compare(round == 0 ? "global enable low" : "global enable high");
    end

    // Block reset in mid-traffic, with a beat in the first cycle after it
    $display("tb_ingress: reset in mid-traffic");
    for (int round = 0; round < 3; round++) begin
      for (int step = 0; step < 3000; step++) drive_cycle(90, 2, 50, 1);
      @(negedge clk);
      rst_n  = 1'b0;
      tvalid = 1'b1;
      tuser  = 4'd2;
      @(negedge clk);
      check(!tready, "TREADY low in reset");
      rst_n = 1'b1;
      glb.enable = 1'b1;
      tvalid = 1'b1;
      tuser = 4'd2;
      tdata = random_sample(2);
      @(negedge clk);
      check(tready, "TREADY high in the first cycle after reset");
      tvalid = 1'b1;
      tuser  = 4'd2;
      tdata  = random_sample(2);
      @(negedge clk);
      tvalid = 1'b0;
      repeat (4) @(negedge clk);
      check(d_discards[2] == 2 && m_discards[2] == 2, $sformatf(
            "beats after reset discarded, %0d seen", d_discards[2]));
      for (int c = 0; c < 8; c++) commit(c, random_cfg(1'b1));
      for (int step = 0; step < 3000; step++) drive_cycle(90, 2, 50, 1);
      drain_and_compare("reset");
    end
  endtask

  // Run the selected test
  initial begin
    if (active) begin
      errors = 0;
      cycles = 0;
      total_writes = 0;
      total_slots = 0;
      total_applies = 0;
      total_realigns = 0;
      total_drops = 0;
      total_discards = 0;
      boundary_applies = 0;
      tick_applies = 0;
      ring_wraps = 0;
      max_word = 0;
      agc_up = 0;
      agc_down = 0;
      total_overflows = 0;
      rst_n = 1'b0;
      tvalid = 1'b0;
      tdata = '0;
      tuser = '0;
      frame_tick = 1'b0;
      glb = '0;
      beat_prev = 1'b0;
      tick_prev = 1'b0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        search_pin[c] = '0;
        verify_pin[c] = '0;
        commit_req[c] = 1'b0;
        commit_cfg[c] = '0;
        force_req[c]  = 1'b0;
      end
      model_reset();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      run_ingress();
      if (errors != 0) begin
        $fatal(1, "tb_ingress: %0d errors", errors);
      end
      $display("tb_ingress: PASS");
      $finish;
    end
  end

endmodule
