// Pair restart and order check testbench

module tb_ingress_pair
  import nd_pkg::*;
  import nd_regs_pkg::*;
();

  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam int unsigned PERIOD = 41;
  localparam int unsigned PRIMARY = 2;
  localparam int unsigned SECONDARY = 3;
  localparam int unsigned PAIR = 1;
  localparam int unsigned WINDOW = 20;
  localparam int unsigned MAX_INSTANTS = 4096;

  typedef enum int {
    CAUSE_BOUNDARY,
    CAUSE_DISABLED_COMMIT,
    CAUSE_ENABLE,
    CAUSE_GOLD
  } cause_e;

  logic clk = 1'b0;
  logic rst_n;
  bit active;
  int errors;
  longint now;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Port
  logic tvalid;
  logic tready;
  logic [AXIS_DATA_W-1:0] tdata;
  logic [CARRIER_W-1:0] tuser;
  logic frame_tick;

  // Between the units
  carrier_cfg_t cfg[NUM_CARRIERS];
  global_cfg_t glb;
  logic restart[NUM_CARRIERS];
  logic build;
  logic axi_err_clear;
  logic irq;
  logic commit_ready[NUM_CARRIERS];
  logic beat[NUM_CARRIERS];
  pair_evt_t pair_evt;
  smem_wr_t smem_wr;
  wr_pos_t wr_pos[NUM_CARRIERS];
  slot_evt_t slot_evt;
  logic realign[NUM_CARRIERS];
  logic realign_drop[NUM_CARRIERS];
  logic [GAIN_W-1:0] gain[NUM_CARRIERS];
  evt_t evt_discard;
  evt_t evt_overflow;
  logic running[NUM_CARRIERS];
  thr_t thr[NUM_CARRIERS];
  pin_t pins[NUM_CARRIERS];

  nd_regs u_regs (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_apb_psel       (psel),
      .i_apb_penable    (penable),
      .i_apb_pwrite     (pwrite),
      .i_apb_paddr      (paddr),
      .i_apb_pwdata     (pwdata),
      .i_apb_pstrb      (4'hf),
      .i_apb_pprot      (3'd0),
      .o_apb_pready     (pready),
      .o_apb_prdata     (prdata),
      .o_apb_pslverr    (pslverr),
      .i_commit_ready   (commit_ready),
      .i_beat           (beat),
      .i_pair_evt       (pair_evt),
      .i_table_building (1'b0),
      .i_dma_status     ('0),
      .i_thr            (thr),
      .i_gain           (gain),
      .i_active         (running),
      .i_evt_pti        ('0),
      .i_evt_mdp        ('0),
      .i_evt_reject     ('0),
      .i_evt_drop_hyp_s ('0),
      .i_evt_drop_hyp_v ('0),
      .i_evt_drop_cand_p('0),
      .i_evt_drop_cand_c('0),
      .i_evt_discard    (evt_discard),
      .i_evt_overflow   (evt_overflow),
      .o_cfg            (cfg),
      .o_glb            (glb),
      .o_restart        (restart),
      .o_build          (build),
      .o_axi_err_clear  (axi_err_clear),
      .o_irq            (irq)
  );

  nd_ingress u_ingress (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(tvalid),
      .o_s_axis_tready(tready),
      .i_s_axis_tdata (tdata),
      .i_s_axis_tuser (tuser),
      .i_frame_tick   (frame_tick),
      .i_cfg          (cfg),
      .i_glb          (glb),
      .i_restart      (restart),
      .i_search_pin   (pins),
      .i_verify_pin   (pins),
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

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      running[c] = wr_pos[c].active;
      thr[c] = '0;
      pins[c] = '0;
    end
  end

  // Drive the clock only for a selected test
  initial begin
    active = $test$plusargs("front_pair_ingress");
    if (active) begin
      forever #1 clk = ~clk;
    end
  end

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      if (errors < 40) $display("tb_ingress_pair: FAIL at edge %0d: %s", now, what);
    end
  endfunction

  // Record every edge's events: beats taken, writes completed, restarts, ring writes
  longint primary_edge[MAX_INSTANTS];
  longint secondary_edge[MAX_INSTANTS];
  longint cause_edge;
  longint admit_edge;
  bit watch_cause;
  longint restart_edges[NUM_CARRIERS][$];
  smem_wr_t first_write[NUM_CARRIERS];
  bit want_write[NUM_CARRIERS];
  int evt_beats[$];
  int beat_at_edge[longint];
  int slot_events[NUM_CARRIERS];
  int realigns[NUM_CARRIERS];
  slot_evt_t last_slot;
  logic pready_seen;

  always @(posedge clk) begin
    if (active) begin
      now <= now + 1;
      if (watch_cause && psel && penable && pready) cause_edge = now + 1;
      if (watch_cause && pready && !pready_seen) admit_edge = now;
      pready_seen <= pready;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (rst_n && restart[c]) begin
          restart_edges[c].push_back(now + 1);
          want_write[c] = 1'b1;
        end
        if (realign[c]) realigns[c]++;
      end
      if (smem_wr.valid && want_write[smem_wr.carrier] && !restart[smem_wr.carrier]) begin
        first_write[smem_wr.carrier] = smem_wr;
        want_write[smem_wr.carrier]  = 1'b0;
      end
      if (slot_evt.valid) begin
        slot_events[slot_evt.carrier]++;
        if (slot_evt.carrier == CARRIER_W'(PRIMARY)) last_slot = slot_evt;
      end
      if (pair_evt.valid) begin
        check(pair_evt.pair == PAIR_W'(PAIR), "order event names pair 1");
        check(beat_at_edge.exists(now + 1 - 2), "order event two edges after a beat");
        if (beat_at_edge.exists(now + 1 - 2)) evt_beats.push_back(beat_at_edge[now+1-2]);
      end
    end
  end

  // APB access, returning the read data
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (!pready);
    rdata = prdata;
    check(!pslverr, $sformatf("PSLVERR on 0x%03h", addr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, addr, data, unused);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    apb(1'b0, addr, 32'd0, data);
  endtask

  function automatic logic [11:0] carrier_addr(int carrier, logic [5:0] offset);
    return 12'(REG_CARRIER_BASE + REG_CARRIER_STRIDE * carrier + offset);
  endfunction

  // Enabled pair at 5.12 Mcps, N_W 1024, with a frozen AGC at unity gain
  function automatic logic [31:0] pair_cfg0(bit enable);
    return 32'(enable) | (32'd2 << 1) | (32'd1 << 5) | (32'd8 << 7) | (32'd1 << 12) |
        (32'd1 << CFG0_PAIR);
  endfunction

  // Beat of one instant: I and Q requantize to level (instant mod 16) - 8 at unity gain
  function automatic logic [AXIS_DATA_W-1:0] instant_sample(int instant);
    logic [11:0] x;
    x = 12'(2 * ((instant % 16) - 8));
    return {4'd0, x, 4'd0, x};
  endfunction

  function automatic logic [3:0] instant_level(int instant);
    return 4'((instant % 16) - 8);
  endfunction

  // Alternate the pair's beats, one instant every PERIOD cycles and the secondary's beat gap
  // cycles after the primary's. A beat offered at a falling edge is taken at the next edge.
  int next_instant;
  bit beats_on;
  int gap;

  task automatic offer_beat(input int carrier, input int instant, input int code);
    tvalid = 1'b1;
    tuser = CARRIER_W'(carrier);
    tdata = instant_sample(instant);
    beat_at_edge[now+1] = code;
    if (carrier == PRIMARY) primary_edge[instant] = now + 1;
    else secondary_edge[instant] = now + 1;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Raise a frame tick tick_step cycles into an instant when asked
  bit tick_request;
  int tick_step;
  int tick_instant;
  logic [CHIP_POS_W-1:0] tick_chips;

  task automatic beat_stream();
    forever begin
      @(negedge clk);
      if (beats_on) begin
        for (int k = 0; k < PERIOD && beats_on; k++) begin
          if (k > 0) @(negedge clk);
          tvalid = 1'b0;
          frame_tick = 1'b0;
          if (k == 0) offer_beat(PRIMARY, next_instant, 2 * next_instant);
          if (tick_request && k == tick_step) begin
            frame_tick   = 1'b1;
            tick_instant = next_instant;
            tick_chips   = wr_pos[PRIMARY].chip;
            tick_request = 1'b0;
          end
          if (k == gap) begin
            offer_beat(SECONDARY, next_instant, 2 * next_instant + 1);
            next_instant++;
          end
        end
        if (!beats_on) begin
          @(negedge clk);
          tvalid = 1'b0;
          frame_tick = 1'b0;
        end
      end
    end
  endtask

  task automatic reset_all();
    beats_on = 1'b0;
    idle(PERIOD + 2);
    rst_n = 1'b0;
    tvalid = 1'b0;
    frame_tick = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    idle(3);
    rst_n = 1'b1;
    idle(2);
    next_instant = 0;
    watch_cause  = 1'b0;
    cause_edge   = -1;
    admit_edge   = -1;
    beat_at_edge.delete();
    evt_beats.delete();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      restart_edges[c].delete();
      want_write[c] = 1'b0;
      slot_events[c] = 0;
      realigns[c] = 0;
    end
    for (int i = 0; i < MAX_INSTANTS; i++) begin
      primary_edge[i]   = -1;
      secondary_edge[i] = -1;
    end
  endtask

  // Set the pair's shadow: frozen AGC at unity gain and a short window offset
  task automatic write_pair_shadow(input bit enable);
    write_reg(carrier_addr(PRIMARY, REG_C_CFG1), 32'h0150_3030);
    write_reg(carrier_addr(PRIMARY, REG_C_CFG2), (32'(WINDOW) << 16) | 32'h1000);
    write_reg(carrier_addr(PRIMARY, REG_C_CFG0), pair_cfg0(enable));
  endtask

  // Wait until both carriers of the pair have restarted
  task automatic wait_pair_restart(input int primary_count, input string what);
    int waited = 0;
    while ((restart_edges[PRIMARY].size() < primary_count ||
            restart_edges[SECONDARY].size() < primary_count) && waited < 20 * PERIOD * 64) begin
      @(negedge clk);
      waited++;
    end
    check(
        restart_edges[PRIMARY].size() >= primary_count &&
              restart_edges[SECONDARY].size() >= primary_count,
        $sformatf("%s: both carriers restart", what));
  endtask

  // First instant whose primary beat is taken at or after an edge
  function automatic int first_primary_at(longint at_edge);
    for (int i = 0; i < MAX_INSTANTS; i++) begin
      if (primary_edge[i] >= at_edge) return i;
    end
    return -1;
  endfunction

  // Check one pair restart: the restart beat, both pulses and the first chip of each branch
  task automatic check_restart(input int restart_instant, input string what);
    longint expect_primary;
    longint expect_secondary;
    expect_primary   = primary_edge[restart_instant] + 2;
    expect_secondary = secondary_edge[restart_instant] + 2;
    check(restart_edges[PRIMARY].size() == 1, $sformatf(
          "%s: one restart of the primary, %0d seen", what, restart_edges[PRIMARY].size()));
    check(restart_edges[SECONDARY].size() == 1, $sformatf(
          "%s: one restart of the secondary, %0d seen", what, restart_edges[SECONDARY].size()));
    if (restart_edges[PRIMARY].size() == 0 || restart_edges[SECONDARY].size() == 0) return;
    check(restart_edges[PRIMARY][0] == expect_primary, $sformatf(
          "%s: primary restart at edge %0d, expected %0d after instant %0d",
          what,
          restart_edges[PRIMARY][0],
          expect_primary,
          restart_instant
          ));
    check(restart_edges[SECONDARY][0] == expect_secondary, $sformatf(
          "%s: secondary restart at edge %0d, expected %0d",
          what,
          restart_edges[SECONDARY][0],
          expect_secondary
          ));
    for (int c = PRIMARY; c <= SECONDARY; c++) begin
      check(first_write[c].word == '0, $sformatf("%s: carrier %0d restarts its ring", what, c));
      check(first_write[c].data[3:0] == instant_level(restart_instant + 1
            ) && first_write[c].data[11:8] == instant_level(restart_instant + 2), $sformatf(
            "%s: carrier %0d first chip %h from instants %0d and %0d",
            what,
            c,
            first_write[c].data[15:0],
            restart_instant + 1,
            restart_instant + 2
            ));
    end
    check(cfg[SECONDARY] == cfg[PRIMARY] && cfg[SECONDARY].pair && cfg[SECONDARY].enable, $sformatf(
          "%s: secondary follows the primary", what));
    check(evt_beats.size() == 0, $sformatf("%s: %0d order events", what, evt_beats.size()));
    check(slot_events[SECONDARY] == 0 && realigns[SECONDARY] == 0, $sformatf(
          "%s: no slot events of the secondary", what));
  endtask

  // Instant whose primary beat restarted the pair at a seen restart edge
  function automatic int restart_instant_of(longint at_edge);
    for (int i = 0; i < MAX_INSTANTS; i++) begin
      if (primary_edge[i] + 2 == at_edge) return i;
    end
    return -1;
  endfunction

  // Restart of the pair for one cause, the cause's edge at one offset within a beat period
  task automatic run_cause(input cause_e cause, input int offset);
    int restart_instant;
    int setup_instant;
    longint boundary_edge;
    string what;
    what = $sformatf("cause %0d offset %0d", int'(cause), offset);
    reset_all();
    gap = 1 + (offset * 7) % (PERIOD - 3);

    // Form the pair with CTRL.ENABLE clear, so that both carriers take it at once
    write_pair_shadow(cause != CAUSE_DISABLED_COMMIT);
    write_reg(carrier_addr(PRIMARY, REG_C_COMMIT), 32'd1);
    idle(3);
    check(
        restart_edges[PRIMARY].size() == 1 && restart_edges[SECONDARY].size() == 1 &&
              restart_edges[PRIMARY][0] == restart_edges[SECONDARY][0],
        {what, ": both carriers restart at once with CTRL.ENABLE clear"});
    foreach (restart_edges[c]) restart_edges[c].delete();
    if (cause != CAUSE_ENABLE) write_reg(REG_CTRL, 32'h1);
    beats_on = 1'b1;
    setup_instant = -1;
    if (cause != CAUSE_ENABLE) begin
      wait_pair_restart(1, {what, " setup"});
      setup_instant = restart_instant_of(restart_edges[PRIMARY][0]);
      check(setup_instant == 0, $sformatf(
            "%s: CTRL.ENABLE restarts the pair at the first beat, %0d (edges %0d and %0d)",
            what,
            setup_instant,
            restart_edges[PRIMARY][0],
            primary_edge[0]
            ));
    end
    idle(3 * PERIOD);
    foreach (restart_edges[c]) restart_edges[c].delete();

    // Start the cause's write offset cycles after a primary beat, or sweep the commit's
    // admission over the beat period around the slot boundary
    if (cause == CAUSE_BOUNDARY) begin
      boundary_edge = primary_edge[setup_instant+1] + longint'(2 * WINDOW - 1) * PERIOD;
      while (now + 1 < boundary_edge - COMMIT_LEAD + offset) @(negedge clk);
    end else begin
      longint start;
      start = primary_edge[0] + longint'(next_instant + 1) * PERIOD;
      while (now + 1 < start) @(negedge clk);
      idle(offset);
    end
    watch_cause = 1'b1;
    unique case (cause)
      CAUSE_BOUNDARY: write_reg(carrier_addr(PRIMARY, REG_C_COMMIT), 32'd1);
      CAUSE_DISABLED_COMMIT: begin
        write_reg(carrier_addr(PRIMARY, REG_C_CFG0), pair_cfg0(1'b1));
        write_reg(carrier_addr(PRIMARY, REG_C_COMMIT), 32'd1);
      end
      CAUSE_ENABLE: write_reg(REG_CTRL, 32'h1);
      default: write_reg(REG_GOLD_CODE, 32'h0123);
    endcase
    watch_cause = 1'b0;

    // A commit admitted after the boundary beat waits for the next slot boundary
    if (cause == CAUSE_BOUNDARY) begin
      restart_instant = setup_instant + 2 * WINDOW;
      check(primary_edge[restart_instant] < 0 || primary_edge[restart_instant] == boundary_edge, {
            what, ": boundary beat where expected"});
      if (admit_edge > boundary_edge) begin
        logic [31:0] status;
        idle(4 * PERIOD);
        check(restart_edges[PRIMARY].size() == 0 && restart_edges[SECONDARY].size() == 0, {
              what, ": no restart before the next slot boundary"});
        read_reg(carrier_addr(PRIMARY, REG_C_STATUS), status);
        check(status[CSTATUS_PENDING], {what, ": commit still pending"});
        late_commits++;
        return;
      end
    end
    wait_pair_restart(1, what);
    idle(4 * PERIOD);
    if (cause != CAUSE_BOUNDARY) restart_instant = first_primary_at(cause_edge);
    check_restart(restart_instant, what);
  endtask

  int late_commits;
  localparam int unsigned COMMIT_LEAD = 52;

  // Send beats in a given order after a restart of the pair and collect the failing ones
  typedef struct {
    int carrier;
    int instant;
  } step_t;

  task automatic send_steps(input step_t steps[$]);
    foreach (steps[i]) begin
      @(negedge clk);
      offer_beat(steps[i].carrier, steps[i].instant, i);
      @(negedge clk);
      tvalid = 1'b0;
      idle(3);

    end
    idle(8);
  endtask

  // Form a running pair and stop the beat stream just after the secondary's restart beat
  task automatic running_pair(output int restart_instant);
    reset_all();
    gap = 5;
    write_pair_shadow(1'b1);
    write_reg(carrier_addr(PRIMARY, REG_C_COMMIT), 32'd1);
    idle(3);
    foreach (restart_edges[c]) restart_edges[c].delete();
    write_reg(REG_CTRL, 32'h1);
    beats_on = 1'b1;
    wait_pair_restart(1, "running pair");
    beats_on = 1'b0;
    idle(PERIOD);
    restart_instant = restart_instant_of(restart_edges[PRIMARY][0]);
  endtask

  // Order checks on the specification's sequence, a lost beat and a repeated beat
  task automatic run_order(input int which, input int expected[$], input int chips_primary,
                           input int chips_secondary, input string what);
    step_t steps[$];
    logic [31:0] value;
    int r;
    running_pair(r);
    unique case (which)
      0:
      steps = '{
          '{PRIMARY, r + 1},
          '{SECONDARY, r + 1},
          '{PRIMARY, r + 2},
          '{PRIMARY, r + 3},
          '{SECONDARY, r + 2},
          '{SECONDARY, r + 3},
          '{PRIMARY, r + 4},
          '{SECONDARY, r + 4}
      };
      1:
      steps = '{
          '{PRIMARY, r + 1},
          '{SECONDARY, r + 1},
          '{PRIMARY, r + 2},
          '{PRIMARY, r + 3},
          '{SECONDARY, r + 3},
          '{PRIMARY, r + 4},
          '{SECONDARY, r + 4},
          '{PRIMARY, r + 5},
          '{SECONDARY, r + 5}
      };
      default:
      steps = '{
          '{PRIMARY, r + 1},
          '{SECONDARY, r + 1},
          '{PRIMARY, r + 2},
          '{SECONDARY, r + 2},
          '{SECONDARY, r + 2},
          '{PRIMARY, r + 3},
          '{SECONDARY, r + 3}
      };
    endcase
    evt_beats.delete();
    send_steps(steps);
    check(evt_beats == expected, $sformatf(
          "%s: failing beats %p, expected %p", what, evt_beats, expected));
    read_reg(12'(REG_PAIR_ORDER_BASE + 4 * PAIR), value);
    check(value == 32'(expected.size()), $sformatf("%s: PAIR_ORDER1 reads %0d", what, value));
    read_reg(REG_ERROR, value);
    check(value == 32'h8, $sformatf("%s: ERROR reads %0h", what, value));
    check(
        wr_pos[PRIMARY].chip == 32'(chips_primary) &&
              wr_pos[SECONDARY].chip == 32'(chips_secondary),
        $sformatf(
        "%s: failing beats still written, chips %0d and %0d",
        what,
        wr_pos[PRIMARY].chip,
        wr_pos[SECONDARY].chip
        ));
    $display("tb_ingress_pair: %s, failing beats %p", what, evt_beats);
  endtask

  // Clearing CTRL.ENABLE or a reset stops the checks, so that beats out of order count nothing
  task automatic run_stop(input bit by_reset, input string what);
    step_t steps[$];
    logic [31:0] value;
    int r;
    running_pair(r);
    steps = '{'{PRIMARY, r + 1}, '{PRIMARY, r + 2}, '{SECONDARY, r + 1}, '{SECONDARY, r + 2}};
    if (by_reset) begin
      send_steps('{'{PRIMARY, r + 1}});
      @(negedge clk);
      rst_n = 1'b0;
      idle(2);
      rst_n = 1'b1;
      steps.delete(0);
    end else begin
      write_reg(REG_CTRL, 32'h0);
    end
    evt_beats.delete();
    send_steps(steps);
    check(evt_beats.size() == 0, $sformatf("%s: %0d order events", what, evt_beats.size()));
    read_reg(12'(REG_PAIR_ORDER_BASE + 4 * PAIR), value);
    check(value == 0, $sformatf("%s: PAIR_ORDER1 reads %0d", what, value));
    $display("tb_ingress_pair: %s, no order events", what);
  endtask

  // Frame tick between the two beats of an instant, and at the edge of a primary beat. The
  // primary has taken the restart beat's successors up to the tick, and the anchor is the chip
  // that it is filling.
  task automatic run_tick(input int step, input string what);
    int r;
    int samples;
    running_pair(r);
    gap = 9;
    beats_on = 1'b1;
    idle(7 * PERIOD);
    tick_step = step;
    tick_request = 1'b1;
    while (tick_request) @(negedge clk);
    idle(2);
    slot_events[PRIMARY] = 0;
    samples = tick_instant - r - ((step == 0) ? 1 : 0);
    idle((2 * WINDOW + 4) * PERIOD);
    check(
        slot_events[PRIMARY] == 1 && last_slot.slot_num == 0 &&
              last_slot.start_chip == 32'(samples / 2 + WINDOW),
        $sformatf(
        "%s: slot 0 of the pair at chip %0d, expected %0d",
        what,
        last_slot.start_chip,
        samples / 2 + WINDOW
        ));
    check(realigns[PRIMARY] == 1 && realigns[SECONDARY] == 0 && slot_events[SECONDARY] == 0,
          $sformatf("%s: realign of the primary only", what));
    check(evt_beats.size() == 0, {what, ": no order events"});
    beats_on = 1'b0;
  endtask

  initial begin
    if (active) begin
      errors = 0;
      now = 0;
      late_commits = 0;
      rst_n = 1'b0;
      tvalid = 1'b0;
      tdata = '0;
      tuser = '0;
      frame_tick = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = '0;
      pwdata = '0;
      beats_on = 1'b0;
      tick_request = 1'b0;
      gap = 5;
      fork
        beat_stream();
      join_none
      foreach (cause_name[i]) begin
        $display("tb_ingress_pair: restart by %s, cause swept over %0d cycles", cause_name[i],
                 PERIOD);
        for (int offset = 0; offset < PERIOD; offset++) run_cause(cause_e'(i), offset);
      end
      $display("tb_ingress_pair: %0d boundary commits admitted after the boundary beat",
               late_commits);
      check(late_commits > 0 && late_commits < PERIOD, "boundary sweep crosses the beat");

      $display("tb_ingress_pair: order checks");
      run_order(0, '{3, 4, 5}, 2, 2, "sequence of the specification");
      run_order(1, '{3, 4, 6, 8}, 2, 2, "lost secondary beat");
      run_order(2, '{4, 6}, 1, 2, "repeated secondary beat");

      run_stop(1'b0, "beats out of order after CTRL.ENABLE is cleared");
      run_stop(1'b1, "beats out of order after a reset");

      $display("tb_ingress_pair: frame ticks");
      run_tick(5, "tick between the beats of an instant");
      run_tick(0, "tick at the edge of a primary beat");

      if (errors != 0) $fatal(1, "tb_ingress_pair: %0d errors", errors);
      $display("tb_ingress_pair: PASS");
      $finish;
    end
  end

  string cause_name[4] = '{
      "a commit at the slot boundary",
      "a commit of a disabled pair",
      "CTRL.ENABLE",
      "a GOLD_CODE write"
  };

endmodule
