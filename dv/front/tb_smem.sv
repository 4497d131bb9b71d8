// Sample memory testbench

module tb_smem
  import nd_pkg::*;
();

  localparam int unsigned WATCHDOG_CYCLES = 100000;

  // Expected grants by {write, verify, search} valid bits
  localparam logic [7:0] VGNT_TABLE = 8'b0000_1100;
  localparam logic [7:0] SGNT_TABLE = 8'b0000_0010;

  typedef struct {
    int                     due;
    smem_src_e              src;
    logic [7:0]             tag;
    logic [RING_WORD_W-1:0] data;
  } expect_t;

  logic      clk = 1'b0;
  logic      rst_n;
  bit        active;
  int        errors;
  int        cycles;
  int        edge_count;

  smem_wr_t  wr;
  smem_req_t vreq;
  smem_req_t sreq;
  logic      vgnt;
  logic      sgnt;
  smem_rd_t  rd;

  nd_smem_arb u_smem_arb (
      .i_wr_valid  (wr.valid),
      .i_vreq_valid(vreq.valid),
      .i_sreq_valid(sreq.valid),
      .o_vgnt      (vgnt),
      .o_sgnt      (sgnt)
  );

  nd_sample_mem u_sample_mem (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_wr   (wr),
      .i_vreq (vreq),
      .i_sreq (sreq),
      .i_vgnt (vgnt),
      .i_sgnt (sgnt),
      .o_rd   (rd)
  );

  // Reference memory by carrier and ring word
  logic    [RING_WORD_W-1:0] model      [NUM_CARRIERS] [REGION_WORDS];
  bit                        written    [NUM_CARRIERS] [REGION_WORDS];
  expect_t                   expected   [           $];
  int                        reads_seen;
  int                        vgrants;
  int                        sgrants;
  bit                        vgnt_last;
  bit                        sgnt_last;

  // Drive the clock only for a selected test
  initial begin
    active = $test$plusargs("front_smem");
    if (active) begin
      forever #1 clk = ~clk;
    end
  end

  // Stop a hung test
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_smem: watchdog expired after %0d cycles", cycles);
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("tb_smem: FAIL %s", what);
    end
  endtask

  function automatic logic [RING_WORD_W-1:0] random_word();
    logic [RING_WORD_W-1:0] value;
    for (int part = 0; part < RING_WORD_W / 32; part++) value[part*32+:32] = $urandom;
    return value;
  endfunction

  // Check the read bus against the expected queue
  task automatic check_read_bus();
    if (expected.size() != 0 && expected[0].due == edge_count) begin
      check(rd.valid, $sformatf("read missing at edge %0d", edge_count));
      check(rd.src == expected[0].src, "read source");
      check(rd.tag == expected[0].tag, $sformatf("read tag %0d expect %0d", rd.tag, expected[0].tag
            ));
      check(rd.data == expected[0].data, $sformatf("read data at edge %0d", edge_count));
      void'(expected.pop_front());
      reads_seen++;
    end else begin
      check(!rd.valid, $sformatf("unexpected read at edge %0d", edge_count));
    end
  endtask

  // Check grants and record the accesses at each edge
  always @(posedge clk) begin
    if (active && rst_n) begin
      check(vgnt == (vreq.valid && !wr.valid), "verify grant rule");
      check(sgnt == (sreq.valid && !wr.valid && !vreq.valid), "search grant rule");
      if (vgnt) begin
        check(written[vreq.carrier][vreq.word], "verify read of unwritten word");
        expected.push_back('{edge_count + 3, SRC_VERIFY, vreq.tag, model[vreq.carrier][vreq.word]});
        vgrants++;
      end
      if (sgnt) begin
        check(written[sreq.carrier][sreq.word], "search read of unwritten word");
        expected.push_back('{edge_count + 3, SRC_SEARCH, sreq.tag, model[sreq.carrier][sreq.word]});
        sgrants++;
      end
      if (wr.valid) begin
        model[wr.carrier][wr.word]   = wr.data;
        written[wr.carrier][wr.word] = 1'b1;
      end
      vgnt_last = vgnt;
      sgnt_last = sgnt;
    end
  end

  task automatic next_edge();
    @(negedge clk);
    edge_count++;
    check_read_bus();
  endtask

  // Pick a word that has been written
  task automatic random_written(output logic [CARRIER_W-1:0] carrier,
                                output logic [REGION_W-1:0] word);
    do begin
      carrier = 4'($urandom);
      word = 10'($urandom_range(0, REGION_WORDS - 1));
    end while (!written[carrier][word]);
  endtask

  // Random traffic with requesters that hold until granted
  task automatic random_traffic(input int steps, input int write_pct, input int read_pct);
    for (int step = 0; step < steps; step++) begin
      next_edge();
      if (vgnt_last) vreq.valid = 1'b0;
      if (sgnt_last) sreq.valid = 1'b0;
      wr.valid = $urandom_range(0, 99) < write_pct;
      wr.carrier = 4'($urandom);
      wr.word = 10'($urandom_range(0, REGION_WORDS - 1));
      wr.data = random_word();
      if (!vreq.valid && $urandom_range(0, 99) < read_pct) begin
        vreq.valid = 1'b1;
        random_written(vreq.carrier, vreq.word);
        vreq.tag = 8'($urandom);
      end
      if (!sreq.valid && $urandom_range(0, 99) < read_pct) begin
        sreq.valid = 1'b1;
        random_written(sreq.carrier, sreq.word);
        sreq.tag = 8'($urandom);
      end
    end
  endtask

  task automatic idle_ports();
    wr.valid   = 1'b0;
    vreq.valid = 1'b0;
    sreq.valid = 1'b0;
  endtask

  // Fill, arbitrate, reset in mid-traffic, read first after reset
  task automatic run_smem();
    int seed = 4;
    void'($urandom(seed));

    // Write every word of every region
    $display("tb_smem: fill 16 regions of %0d words", REGION_WORDS);
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      for (int word = 0; word < REGION_WORDS; word++) begin
        next_edge();
        wr.valid = 1'b1;
        wr.carrier = 4'(carrier);
        wr.word = 10'(word);
        wr.data = random_word();
      end
    end
    next_edge();
    idle_ports();

    // Read every word back through the search port
    $display("tb_smem: read back every word");
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      for (int word = 0; word < REGION_WORDS; word++) begin
        next_edge();
        sreq.valid = 1'b1;
        sreq.carrier = 4'(carrier);
        sreq.word = 10'(word);
        sreq.tag = 8'(word);
      end
    end
    next_edge();
    idle_ports();

    // Try every mix of the three valid bits, indexed {write, verify, search}
    $display("tb_smem: arbiter priority over 8 request mixes");
    for (int mix = 0; mix < 8; mix++) begin
      next_edge();
      wr.valid = mix[2];
      wr.carrier = 4'($urandom);
      wr.word = 10'($urandom_range(0, REGION_WORDS - 1));
      wr.data = random_word();
      vreq.valid = mix[1];
      random_written(vreq.carrier, vreq.word);
      vreq.tag   = 8'(mix);
      sreq.valid = mix[0];
      random_written(sreq.carrier, sreq.word);
      sreq.tag = 8'(mix);
      #0.2;
      check(vgnt == VGNT_TABLE[mix] && sgnt == SGNT_TABLE[mix], $sformatf(
            "arbiter mix %03b gave grants %b%b", mix[2:0], vgnt, sgnt));
    end
    next_edge();
    idle_ports();

    // All three requesters at once, then random mixes
    $display("tb_smem: three requests in one cycle");
    next_edge();
    wr.valid = 1'b1;
    wr.carrier = 4'd3;
    wr.word = 10'd7;
    wr.data = random_word();
    vreq.valid = 1'b1;
    vreq.carrier = 4'd3;
    vreq.word = 10'd7;
    vreq.tag = 8'h11;
    sreq.valid = 1'b1;
    sreq.carrier = 4'd3;
    sreq.word = 10'd7;
    sreq.tag = 8'h22;
    next_edge();
    check(!vgnt_last && !sgnt_last, "write wins over both reads");
    wr.valid = 1'b0;
    next_edge();
    check(vgnt_last && !sgnt_last, "verify wins over search");
    vreq.valid = 1'b0;
    next_edge();
    check(sgnt_last, "search granted last");
    idle_ports();

    // Read then write one word in consecutive cycles
    $display("tb_smem: read before write of one word");
    next_edge();
    vreq.valid = 1'b1;
    vreq.carrier = 4'd15;
    vreq.word = 10'd517;
    vreq.tag = 8'h33;
    next_edge();
    vreq.valid = 1'b0;
    wr.valid = 1'b1;
    wr.carrier = 4'd15;
    wr.word = 10'd517;
    wr.data = random_word();
    next_edge();
    idle_ports();

    $display("tb_smem: random traffic");
    random_traffic(20000, 30, 40);
    random_traffic(5000, 80, 60);

    // Reset with reads in flight
    $display("tb_smem: reset in mid-traffic");
    random_traffic(10, 20, 90);
    @(negedge clk);
    rst_n = 1'b0;
    idle_ports();
    expected.delete();
    @(negedge clk);
    check(!rd.valid, "read bus idle in reset");
    @(negedge clk);
    rst_n = 1'b1;
    check(!rd.valid, "read bus idle after reset");

    // Read in the first cycle after reset
    edge_count = 0;
    vreq.valid = 1'b1;
    random_written(vreq.carrier, vreq.word);
    vreq.tag = 8'h44;
    random_traffic(2000, 30, 40);
    idle_ports();
    repeat (3) next_edge();
    check(expected.size() == 0, "reads left over");
    $display("tb_smem: %0d reads checked, %0d verify and %0d search grants", reads_seen, vgrants,
             sgrants);
  endtask

  // Run the selected test
  initial begin
    if (active) begin
      errors = 0;
      cycles = 0;
      edge_count = 0;
      reads_seen = 0;
      vgrants = 0;
      sgrants = 0;
      rst_n = 1'b0;
      wr = '0;
      vreq = '0;
      sreq = '0;
      idle_ports();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      run_smem();
      if (errors != 0) begin
        $fatal(1, "tb_smem: %0d errors", errors);
      end
      $display("tb_smem: PASS");
      $finish;
    end
  end

endmodule
