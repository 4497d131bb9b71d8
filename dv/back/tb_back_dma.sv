// Report DMA testbench

module tb_back_dma;
  import nd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam longint RING_BASE = 40'h12_3456_7800;

  logic clk = 1'b0;
  logic rst_n;
  bit active;
  bit test_burst;
  bit test_backpressure;
  bit test_drop;
  bit test_error;
  bit test_coalesce;
  bit test_disable;
  bit test_resize;
  int errors;
  int cycle;

  // Reports
  logic [REPORT_W-1:0] report;
  logic report_valid;
  logic report_ready;

  // AXI
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awlock;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;

  global_cfg_t glb;
  logic err_clear;
  dma_status_t status;

  nd_report_dma u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_report       (report),
      .i_report_valid (report_valid),
      .o_report_ready (report_ready),
      .o_m_axi_awvalid(awvalid),
      .i_m_axi_awready(awready),
      .o_m_axi_awid   (awid),
      .o_m_axi_awaddr (awaddr),
      .o_m_axi_awlen  (awlen),
      .o_m_axi_awsize (awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_awcache(awcache),
      .o_m_axi_awprot (awprot),
      .o_m_axi_awlock (awlock),
      .o_m_axi_wvalid (wvalid),
      .i_m_axi_wready (wready),
      .o_m_axi_wdata  (wdata),
      .o_m_axi_wstrb  (wstrb),
      .o_m_axi_wlast  (wlast),
      .i_m_axi_bvalid (bvalid),
      .o_m_axi_bready (bready),
      .i_m_axi_bid    (4'd0),
      .i_m_axi_bresp  (bresp),
      .i_glb          (glb),
      .i_axi_err_clear(err_clear),
      .o_status       (status)
  );

  initial begin
    test_burst = $test$plusargs("back_dma_burst");
    test_backpressure = $test$plusargs("back_dma_backpressure");
    test_drop = $test$plusargs("back_dma_drop");
    test_error = $test$plusargs("back_dma_error");
    test_coalesce = $test$plusargs("back_dma_coalesce");
    test_disable = $test$plusargs("back_dma_disable");
    test_resize = $test$plusargs("back_dma_resize");
    active = test_burst || test_backpressure || test_drop || test_error || test_coalesce ||
        test_disable || test_resize;
    if (active) begin
      forever #5 clk = ~clk;
    end
  end

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("tb_back_dma: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Report number n, word 0 carries n
  function automatic logic [REPORT_W-1:0] make_report(int n);
    logic [7:0][31:0] words;
    for (int i = 0; i < 8; i++) words[i] = 32'(n * 32'h9e37_79b9 + i * 32'h0101_0101);
    words[0] = 32'(n);
    return words;
  endfunction

  // Scenario knobs
  int reports_to_send;
  int sent;
  int ready_percent_aw;
  int ready_percent_w;
  int latency_min;
  int latency_max;
  int error_bursts[$];
  logic [1:0] error_resp;
  bit consumer_on;
  int consumer_delay;

  // Slave model state
  typedef struct {
    longint due;
    bit error;
    longint addr;
    logic [REPORT_W-1:0] data;
  } response_t;
  longint aw_queue[$];
  logic [AXI_DATA_W-1:0] w_queue[$];
  response_t b_queue[$];
  logic [REPORT_W-1:0] memory[longint];
  int bursts_accepted;
  int aw_popped;
  int responses_given;
  int max_outstanding;
  int w_beat;
  bit b_taken;
  bit send_taken;
  int drops_seen;
  int errors_seen;
  longint okay_slots[$];
  longint aw_log[$];
  bit busy_watch;
  int idle_cycles;

  function automatic int chance(int percent);
    return ($urandom_range(0, 99) < percent) ? 1 : 0;
  endfunction

  // Run the report source, the AXI slave and the monitors once a cycle
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_back_dma: watchdog expired after %0d cycles", cycle);
    end
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      awready = 1'b0;
      wready = 1'b0;
      bvalid = 1'b0;
      bresp = 2'd0;
      report_valid = 1'b0;
      b_taken = 1'b0;
      send_taken = 1'b0;
      w_beat = 0;
    end else begin
      // Retire what the last edge took
      if (b_taken) begin
        response_t response;
        response = b_queue.pop_front();
        responses_given++;
        if (!response.error) begin
          memory[response.addr] = response.data;
          okay_slots.push_back((response.addr - RING_BASE) / 32);
        end
      end
      if (send_taken) sent++;

      // Offer the next report
      report_valid = (sent < reports_to_send);
      report = make_report(sent);

      // Drive the slave ready and response signals
      awready = chance(ready_percent_aw);
      wready = chance(ready_percent_w);
      bvalid = (b_queue.size() != 0) && (b_queue[0].due <= cycle);
      bresp = (bvalid && b_queue[0].error) ? error_resp : 2'b00;
      #1;
      send_taken = report_valid && report_ready;
      b_taken = bvalid && bready;
      if (awvalid && awready) begin
        check(awid == 0 && awlen == 8'd1 && awsize == 3'd4 && awburst == 2'd1, "AW burst fields");
        check(awcache == 4'b0010 && awprot == 3'd0 && awlock == 1'b0, "AW attribute fields");
        check(awaddr[4:0] == 0, "AW address 32-byte aligned");
        aw_queue.push_back(longint'(awaddr));
        aw_log.push_back(longint'(awaddr));
        bursts_accepted++;
        if (bursts_accepted - responses_given > max_outstanding) begin
          max_outstanding = bursts_accepted - responses_given;
        end
      end
      if (wvalid && wready) begin
        check(wlast == (w_beat == 1), "WLAST on the second beat");
        check(wstrb == '1, "WSTRB all ones");
        w_queue.push_back(wdata);
        w_beat = 1 - w_beat;
      end
      while (aw_queue.size() != 0 && w_queue.size() >= 2) begin
        response_t response;
        response.addr = aw_queue.pop_front();
        response.data[AXI_DATA_W-1:0] = w_queue.pop_front();
        response.data[REPORT_W-1:AXI_DATA_W] = w_queue.pop_front();
        response.due = cycle + $urandom_range(latency_min, latency_max);
        if (b_queue.size() != 0 && response.due < b_queue[$].due) response.due = b_queue[$].due;
        response.error = 1'b0;
        foreach (error_bursts[i]) begin
          if (error_bursts[i] == aw_popped) response.error = 1'b1;
        end
        aw_popped++;
        b_queue.push_back(response);
      end
      check(bursts_accepted - responses_given <= 16, "at most 16 bursts outstanding");

      // Check BUSY against the bursts presented and answered
      if (busy_watch) begin
        if (awvalid || wvalid || bursts_accepted != responses_given) begin
          check(status.busy, "BUSY while a burst is presented or unanswered");
          idle_cycles = 0;
        end else begin
          idle_cycles++;
          if (idle_cycles > 40) check(!status.busy, "BUSY low once nothing is in flight");
        end
      end
      if (status.drop) drops_seen++;
      if (status.error) errors_seen++;
    end
  end

  // Software reads the ring in order and checks each report
  int next_expected;
  int consumed;
  int skipped;
  always @(negedge clk) begin
    if (rst_n && consumer_on && status.wr_index != glb.ring_rd) begin
      repeat (consumer_delay) @(negedge clk);
      if (consumer_on) begin
        logic [REPORT_W-1:0] data;
        longint addr;
        addr = RING_BASE + 32 * longint'(glb.ring_rd);
        check(memory.exists(addr), $sformatf(
              "slot %0d written before RING_WR passed it", glb.ring_rd));
        data = memory[addr];
        if (32'(data[31:0]) < 32'(next_expected)) begin
          check(0, $sformatf("report %0d out of order", data[31:0]));
        end
        skipped += int'(data[31:0]) - next_expected;
        check(data == make_report(int'(data[31:0])), "report contents");
        next_expected = int'(data[31:0]) + 1;
        memory.delete(addr);
        consumed++;
        glb.ring_rd = (glb.ring_rd + 1 == glb.ring_size) ? 16'd0 : glb.ring_rd + 1'b1;
      end
    end
  end

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      #2;
      check(!awvalid && !wvalid && !bready && !report_ready, "AXI and report ports quiet in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic setup(int size, int count);
    glb = '0;
    glb.dma_enable = 1'b1;
    glb.ring_base = RING_BASE;
    glb.ring_size = 16'(size);
    glb.ring_rd = '0;
    glb.coal_count = 16'(count);
    glb.coal_timer = '0;
    err_clear = 1'b0;
    reports_to_send = 0;
    sent = 0;
    ready_percent_aw = 100;
    ready_percent_w = 100;
    latency_min = 425;
    latency_max = 425;
    error_bursts.delete();
    error_resp = 2'b10;
    consumer_on = 1'b0;
    consumer_delay = 0;
    memory.delete();
    okay_slots.delete();
    aw_log.delete();
    busy_watch = 1'b0;
    idle_cycles = 0;
    bursts_accepted = 0;
    aw_popped = 0;
    responses_given = 0;
    max_outstanding = 0;
    drops_seen = 0;
    errors_seen = 0;
    next_expected = 0;
    consumed = 0;
    skipped = 0;
    reset_dut();
    busy_watch = 1'b1;
  endtask

  // Wait until the DMA is idle with every report answered
  task automatic drain(int limit, int expect_reports = -1);
    int waited;
    waited = 0;
    while ((sent < reports_to_send || b_queue.size() != 0 || aw_queue.size() != 0 ||
            bursts_accepted != responses_given || awvalid || wvalid ||
            (expect_reports >= 0 && status.reports != 32'(expect_reports))) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    check(waited < limit, "traffic drains in time");
    check(!status.busy, "BUSY low once every response is retired");
  endtask

  // Forty reports at 1 us response latency
  task automatic run_burst();
    int start;
    $display("tb_back_dma: 40 reports, 425-cycle responses, ready always high");
    setup(64, 1);
    reports_to_send = 40;
    start = cycle;
    drain(20000);
    $display("tb_back_dma: %0d bursts in %0d cycles, at most %0d outstanding", bursts_accepted,
             cycle - start, max_outstanding);
    check(bursts_accepted == 40, "40 bursts");
    check(max_outstanding == 16, "16 bursts outstanding at the peak");
    check(status.wr_index == 40 && status.reports == 40, "RING_WR and REPORTS after 40 reports");
    for (int n = 0; n < 40; n++) begin
      check(memory.exists(RING_BASE + 32 * n) && memory[RING_BASE+32*n] == make_report(n),
            $sformatf("ring slot %0d holds report %0d", n, n));
    end

    $display("tb_back_dma: reset in mid-traffic");
    reports_to_send = 70;
    repeat (700) @(negedge clk);
    check(bursts_accepted > 40 && bursts_accepted != responses_given, "traffic in flight at reset");
    setup(8, 1);
    check(status.wr_index == 0 && status.reports == 0, "RING_WR and REPORTS after reset");
    reports_to_send = 5;
    latency_min = 3;
    latency_max = 3;
    drain(5000);
    check(bursts_accepted == 5 && status.wr_index == 5, "five reports after reset");
    for (int n = 0; n < 5; n++) begin
      check(memory.exists(RING_BASE + 32 * n) && memory[RING_BASE+32*n] == make_report(n),
            $sformatf("ring slot %0d after reset", n));
    end
  endtask

  // Random ready on AW and W, random latency, software consuming a small ring
  task automatic run_backpressure();
    $display("tb_back_dma: 300 reports with 30 percent AW and W ready, ring of 16 slots");
    setup(16, 1);
    ready_percent_aw = 30;
    ready_percent_w = 30;
    latency_min = 1;
    latency_max = 60;
    consumer_on = 1'b1;
    consumer_delay = 2;
    reports_to_send = 300;
    drain(100000);
    repeat (100) @(negedge clk);
    $display("tb_back_dma: consumed %0d, dropped %0d, skipped %0d", consumed, drops_seen, skipped);
    check(consumed + drops_seen == 300, "every report consumed or dropped");
    check(skipped == drops_seen, "the reports missing from the ring are the dropped ones");
    check(status.reports == 32'(consumed), "REPORTS counts OKAY reports");
  endtask

  // A full host ring drops reports
  task automatic run_drop();
    $display("tb_back_dma: ring of 4 slots, no consumer, 6 reports");
    setup(4, 1);
    latency_min = 5;
    latency_max = 5;
    reports_to_send = 6;
    drain(5000);
    check(drops_seen == 3, $sformatf("three drops (%0d)", drops_seen));
    check(status.wr_index == 3, "RING_WR stops one short of RING_RD");
    for (int n = 0; n < 3; n++) begin
      check(memory[RING_BASE+32*n] == make_report(n), $sformatf("slot %0d", n));
    end

    $display("tb_back_dma: software frees slots, two more reports wrap the ring");
    glb.ring_rd = 16'd3;
    reports_to_send = 8;
    drain(5000);
    check(drops_seen == 3, "no more drops");
    check(status.wr_index == 1, "RING_WR wraps to 1");
    check(memory[RING_BASE+32*3] == make_report(6), "slot 3 holds report 6");
    check(memory[RING_BASE+32*0] == make_report(7), "slot 0 holds report 7");
  endtask

  // SLVERR on the first of sixteen outstanding bursts, then clear and reissue
  task automatic run_error();
    int failed_seen_cycle;
    $display("tb_back_dma: 16 reports, SLVERR on the first burst, the others OKAY");
    setup(64, 1);
    error_bursts.push_back(0);
    reports_to_send = 16;
    fork
      begin
        while (errors_seen == 0) @(negedge clk);
        failed_seen_cycle = cycle;
      end
      begin
        while (errors_seen == 0 || bursts_accepted != responses_given) begin
          @(negedge clk);
          check(status.wr_index == 0, "RING_WR stays at the failed slot");
        end
      end
    join
    repeat (50) @(negedge clk);
    check(status.halted, "DMA halted after the error");
    check(errors_seen == 1, "one error event");
    check(bursts_accepted == 16, "no burst issued while halted");
    check(status.wr_index == 0 && status.reports == 0, "no report counted while halted");
    check(okay_slots.size() == 15, "fifteen OKAY responses collected");
    check(!status.busy, "BUSY low while halted with every response collected");

    $display("tb_back_dma: clear the error, the DMA reissues from slot 0");
    error_bursts.delete();
    okay_slots.delete();
    @(negedge clk);
    err_clear = 1'b1;
    @(negedge clk);
    err_clear = 1'b0;
    while (okay_slots.size() == 0) begin
      @(negedge clk);
      check(status.wr_index == 0 || okay_slots.size() != 0,
            "RING_WR holds until the failed slot is rewritten");
    end
    check(okay_slots[0] == 0, "the failed slot is rewritten first");
    drain(20000);
    check(!status.halted, "DMA running after the clear");
    check(bursts_accepted == 32, "sixteen bursts reissued");
    check(status.wr_index == 16 && status.reports == 16, "RING_WR and REPORTS after the reissue");
    foreach (okay_slots[i]) check(okay_slots[i] == i, "reissue in order");
    for (int n = 0; n < 16; n++) begin
      check(memory.exists(RING_BASE + 32 * n) && memory[RING_BASE+32*n] == make_report(n),
            $sformatf("final ring slot %0d", n));
    end

    $display("tb_back_dma: EXOKAY on burst 5 and SLVERR on burst 9 of 16, the others OKAY");
    setup(64, 1);
    error_bursts.push_back(5);
    error_bursts.push_back(9);
    error_resp = 2'b01;
    reports_to_send = 16;
    while (errors_seen == 0 || bursts_accepted != responses_given || b_queue.size() != 0) begin
      @(negedge clk);
      check(status.wr_index <= 5, "RING_WR never passes the failed slot 5");
    end
    repeat (50) @(negedge clk);
    check(status.halted && errors_seen == 1, "halted with one error event");
    check(status.wr_index == 5 && status.reports == 5, "RING_WR stops at the failed report");
    error_bursts.delete();
    okay_slots.delete();
    @(negedge clk);
    err_clear = 1'b1;
    @(negedge clk);
    err_clear = 1'b0;
    drain(20000, 16);
    check(bursts_accepted == 27, $sformatf("eleven bursts reissued (%0d)", bursts_accepted - 16));
    check(status.wr_index == 16 && status.reports == 16, "RING_WR and REPORTS after the reissue");
    foreach (okay_slots[i]) check(okay_slots[i] == i + 5, "reissue in order from slot 5");
    for (int n = 0; n < 16; n++) begin
      check(memory.exists(RING_BASE + 32 * n) && memory[RING_BASE+32*n] == make_report(n),
            $sformatf("final ring slot %0d", n));
    end
  endtask

  // DMA_ENABLE low holds reports in the queue, then lets them go in order
  task automatic run_disable();
    int issued_before;
    $display("tb_back_dma: DMA_ENABLE low, 40 reports offered");
    setup(64, 1);
    glb.dma_enable = 1'b0;
    latency_min = 20;
    latency_max = 20;
    reports_to_send = 40;
    repeat (200) @(negedge clk);
    check(sent == 32, $sformatf("the queue takes 32 reports (%0d)", sent));
    check(!report_ready, "report input stalls when the queue is full");
    check(bursts_accepted == 0 && !awvalid, "no burst while DMA_ENABLE is low");

    $display("tb_back_dma: DMA_ENABLE set, then cleared in mid-traffic");
    glb.dma_enable = 1'b1;
    while (bursts_accepted < 10) @(negedge clk);
    glb.dma_enable = 1'b0;
    issued_before  = bursts_accepted;
    repeat (300) @(negedge clk);
    check(bursts_accepted <= issued_before + 1,
          "at most the current burst after DMA_ENABLE clears");
    check(status.wr_index == 16'(bursts_accepted), "every issued burst answered");
    glb.dma_enable = 1'b1;
    drain(20000, 40);
    check(status.wr_index == 40, "all 40 reports written");
    for (int n = 0; n < 40; n++) begin
      check(memory.exists(RING_BASE + 32 * n) && memory[RING_BASE+32*n] == make_report(n),
            $sformatf("ring slot %0d", n));
    end
  endtask

  // Expected address of each report from the ring rule, -1 where the report finds the ring full
  longint model_addr[$];
  int model_wr;
  int model_drops;
  int model_wr_steps[$];

  // Predict the next reports at the ring base, size and RING_RD in force
  function automatic void predict(int count);
    for (int n = 0; n < count; n++) begin
      int next;
      next = (model_wr + 1) % int'(glb.ring_size);
      if (next == int'(glb.ring_rd)) begin
        model_addr.push_back(-1);
        model_drops++;
      end else begin
        model_addr.push_back(longint'(glb.ring_base) + 32 * longint'(model_wr));
        model_wr = next;
        model_wr_steps.push_back(model_wr);
      end
    end
  endfunction

  // Send reports and compare every AW address, slot content and RING_WR step with the prediction
  task automatic send_and_check(int count, string what);
    int first_report;
    int first_burst;
    int burst;
    int wr_seen[$];
    bit steps_match;
    bit watching;
    first_report = reports_to_send;
    first_burst = aw_log.size();
    burst = first_burst;
    model_wr_steps.delete();
    predict(count);
    reports_to_send = first_report + count;
    watching = 1'b1;
    fork
      begin
        drain(5000);
        watching = 1'b0;
      end
      begin
        logic [15:0] last;
        last = status.wr_index;
        while (watching) begin
          @(negedge clk);
          if (status.wr_index != last) wr_seen.push_back(int'(status.wr_index));
          last = status.wr_index;
        end
      end
    join
    for (int n = first_report; n < first_report + count; n++) begin
      if (model_addr[n] < 0) continue;
      if (burst >= aw_log.size()) begin
        check(0, $sformatf("%s: report %0d never presented on AW", what, n));
        continue;
      end
      check(aw_log[burst] == model_addr[n], $sformatf(
            "%s: report %0d at slot %0d, expected slot %0d",
            what,
            n,
            (aw_log[burst] - longint'(glb.ring_base)) / 32,
            (model_addr[n] - longint'(glb.ring_base)) / 32
            ));
      check(memory.exists(model_addr[n]) && memory[model_addr[n]] == make_report(n), $sformatf(
            "%s: slot of report %0d holds it", what, n));
      burst++;
    end
    check(burst == aw_log.size(), $sformatf(
          "%s: %0d bursts beyond the prediction", what, aw_log.size() - burst));
    check(drops_seen == model_drops, $sformatf(
          "%s: %0d drops, expected %0d", what, drops_seen, model_drops));
    steps_match = wr_seen.size() == model_wr_steps.size();
    foreach (wr_seen[i]) begin
      if (steps_match && wr_seen[i] != model_wr_steps[i]) steps_match = 1'b0;
    end
    check(steps_match, $sformatf("%s: RING_WR steps %p, expected %p", what, wr_seen, model_wr_steps
          ));
    check(int'(status.wr_index) == model_wr, $sformatf(
          "%s: RING_WR %0d, expected %0d", what, status.wr_index, model_wr));
    $display("tb_back_dma: %s: %0d bursts, %0d drops since the reset, RING_WR %0d", what,
             aw_log.size() - first_burst, drops_seen, status.wr_index);
  endtask

  // Change the ring with nothing in flight and DMA_ENABLE low, as the registers allow
  task automatic move_ring(int size, int rd, longint base);
    check(!status.busy && !awvalid && !wvalid && bursts_accepted == responses_given,
          "nothing in flight before the ring changes");
    glb.dma_enable = 1'b0;
    @(negedge clk);
    glb.ring_size = 16'(size);
    glb.ring_rd   = 16'(rd);
    glb.ring_base = base;
    repeat (2) @(negedge clk);
    glb.dma_enable = 1'b1;
  endtask

  // Start a ring with short responses and an empty slot model
  task automatic start_ring(int size);
    setup(size, 1);
    latency_min = 5;
    latency_max = 5;
    model_addr.delete();
    model_wr = 0;
    model_drops = 0;
  endtask

  // RING_SIZE changes with nothing in flight, the next slot at the size in force
  task automatic run_resize();
    $display("tb_back_dma: ring of 4 slots, 4 reports, the last finds the ring full");
    start_ring(4);
    send_and_check(4, "ring of 4");

    $display("tb_back_dma: RING_SIZE 4 -> 16 at RING_WR 3, RING_RD 2");
    move_ring(16, 2, RING_BASE);
    send_and_check(4, "enlarged to 16");

    $display("tb_back_dma: ring of 16 slots, 3 reports");
    start_ring(16);
    send_and_check(3, "ring of 16");

    $display("tb_back_dma: RING_SIZE 16 -> 4 at RING_WR 3, RING_RD 2");
    move_ring(4, 2, RING_BASE);
    send_and_check(4, "shrunk to 4");

    $display("tb_back_dma: ring read empty and moved, 4 reports wrap it");
    move_ring(4, model_wr, RING_BASE + 40'h1000);
    send_and_check(4, "moved ring of 4");
  endtask

  // Count threshold and timer
  task automatic run_coalesce();
    int written_cycle;
    int rise_cycle;
    $display("tb_back_dma: count threshold of 4");
    setup(16, 4);
    latency_min = 2;
    latency_max = 2;
    reports_to_send = 3;
    drain(2000);
    check(status.wr_index == 3 && !status.irq_count, "three unread reports stay below 4");
    reports_to_send = 4;
    drain(2000);
    check(status.irq_count, "four unread reports reach the threshold");
    glb.ring_rd = 16'd1;
    #1;
    check(status.irq_count, "COUNT holds until RING_RD is written");
    @(negedge clk);
    check(!status.irq_count, "COUNT is a level that follows RING_RD");
    glb.ring_rd = 16'd0;
    @(negedge clk);
    check(status.irq_count, "COUNT rises again when RING_RD moves back");
    glb.coal_count = 16'd5;
    @(negedge clk);
    check(!status.irq_count, "COUNT follows COAL_COUNT");
    glb.coal_count = 16'd4;
    @(negedge clk);
    check(status.irq_count, "COUNT at COAL_COUNT equal to the unread count");
    glb.coal_count = 16'd0;
    @(negedge clk);
    check(!status.irq_count, "COAL_COUNT of zero disables COUNT");

    $display("tb_back_dma: count threshold across the ring wrap");
    setup(8, 6);
    latency_min = 2;
    latency_max = 2;
    reports_to_send = 6;
    drain(2000);
    check(status.wr_index == 6 && status.irq_count, "six unread reports reach 6");
    glb.ring_rd = 16'd5;
    @(negedge clk);
    check(!status.irq_count, "one unread report after RING_RD moves to 5");
    reports_to_send = 11;
    drain(2000);
    check(status.wr_index == 3 && status.irq_count, "RING_WR wraps to 3, six reports unread");
    glb.coal_count = 16'd7;
    @(negedge clk);
    check(!status.irq_count, "six unread reports stay below 7");
    reports_to_send = 12;
    drain(2000);
    check(status.wr_index == 4 && status.irq_count, "seven unread reports across the wrap");
    glb.ring_rd = 16'd4;
    @(negedge clk);
    check(!status.irq_count, "no report unread");

    $display("tb_back_dma: timer of 1000 cycles");
    setup(16, 0);
    glb.coal_timer = 32'd1000;
    latency_min = 2;
    latency_max = 2;
    reports_to_send = 1;
    while (status.wr_index == 0) @(negedge clk);
    written_cycle = cycle;
    while (!status.irq_timer && cycle < written_cycle + 2000) @(negedge clk);
    rise_cycle = cycle;
    $display("tb_back_dma: TIMER rose %0d cycles after RING_WR advanced",
             rise_cycle - written_cycle);
    check(rise_cycle - written_cycle >= 1000 && rise_cycle - written_cycle <= 1002,
          "TIMER rises after 1000 cycles");
    glb.ring_rd = 16'd0;
    @(negedge clk);
    @(negedge clk);
    check(status.irq_timer, "TIMER holds while nothing changes");
    glb.ring_rd = 16'd1;
    @(negedge clk);
    @(negedge clk);
    check(!status.irq_timer, "TIMER clears when no report is unread");
    reports_to_send = 2;
    while (status.wr_index != 2) @(negedge clk);
    repeat (600) @(negedge clk);
    check(!status.irq_timer, "timer restarted from zero when RING_RD moved");
    repeat (500) @(negedge clk);
    check(status.irq_timer, "timer counts on while a report is unread");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    report_valid = 1'b0;
    report = '0;
    glb = '0;
    err_clear = 1'b0;
    if (active) begin
      void'($urandom(11));
      if (test_burst) run_burst();
      if (test_backpressure) run_backpressure();
      if (test_drop) run_drop();
      if (test_error) run_error();
      if (test_coalesce) run_coalesce();
      if (test_disable) run_disable();
      if (test_resize) run_resize();
      repeat (4) @(negedge clk);
      if (errors != 0) begin
        $fatal(1, "tb_back_dma: %0d checks failed", errors);
      end
      $display("tb_back_dma: PASS after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
