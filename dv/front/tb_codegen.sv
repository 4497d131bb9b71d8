// Code generator testbench

module tb_codegen
  import nd_pkg::*;
();

  localparam int unsigned PERIOD = 8191;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic               clk = 1'b0;
  logic               rst_n;
  bit                 active;
  int                 errors;
  int                 cycles;

  // Table builder under test
  logic        [12:0] gold_code;
  logic               build;
  logic               table_ready;
  code_state_t        table_state [SEG_TABLE_DEPTH];

  nd_codegen u_codegen (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_gold_code  (gold_code),
      .i_build      (build),
      .o_table_ready(table_ready),
      .o_table      (table_state)
  );

  // Block generator under test
  code_state_t                           block_state;
  logic        [               3:0]      block_sig;
  logic        [               3:0]      block_phase0;
  logic        [CHIPS_PER_WORD-1:0]      block_gold;
  logic        [CHIPS_PER_WORD-1:0]      block_walsh_gold;
  logic        [CHIPS_PER_WORD-1:0][1:0] block_cover;
  code_state_t                           block_next;

  nd_code_block u_code_block (
      .i_state     (block_state),
      .i_sig       (block_sig),
      .i_phase0    (block_phase0),
      .o_gold      (block_gold),
      .o_walsh_gold(block_walsh_gold),
      .o_cover     (block_cover),
      .o_next      (block_next)
  );

  // Drive the clock only for a selected test
  initial begin
    active = $test$plusargs("front_codegen") || $test$plusargs("front_gold");
    if (active) begin
      forever #1 clk = ~clk;
    end
  end

  // Stop a hung test
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_codegen: watchdog expired after %0d cycles", cycles);
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("tb_codegen: FAIL %s", what);
    end
  endtask

  // Reference registers written from the polynomial table
  function automatic logic [12:0] ref_step_a(logic [12:0] r);
    return {r[0] ^ r[1] ^ r[3] ^ r[4], r[12:1]};
  endfunction

  function automatic logic [12:0] ref_step_b(logic [12:0] r);
    return {r[0] ^ r[4] ^ r[5] ^ r[7] ^ r[9] ^ r[10], r[12:1]};
  endfunction

  function automatic logic [12:0] ref_step_cover(logic [12:0] r);
    return {r[0] ^ r[1] ^ r[2] ^ r[5], r[12:1]};
  endfunction

  function automatic code_state_t ref_step(code_state_t s);
    code_state_t n;
    n.gold_a = ref_step_a(s.gold_a);
    n.gold_b = ref_step_b(s.gold_b);
    n.cover_state = ref_step_cover(s.cover_state);
    return n;
  endfunction

  function automatic code_state_t ref_state_at(logic [12:0] code, int chip);
    code_state_t s;
    s.gold_a = 13'h0001;
    s.gold_b = code;
    s.cover_state = 13'h1fff;
    for (int n = 0; n < chip; n++) s = ref_step(s);
    return s;
  endfunction

  // Build one table and compare every entry
  task automatic build_and_check(input logic [12:0] code);
    int build_cycles;
    code_state_t expect_state;
    @(negedge clk);
    gold_code = code;
    build = 1'b1;
    @(negedge clk);
    build = 1'b0;
    build_cycles = 1;
    while (!table_ready) begin
      @(negedge clk);
      build_cycles++;
    end
    $display("tb_codegen: code %04h built in %0d cycles", code, build_cycles);
    check(build_cycles <= 3968 + 8, $sformatf("build took %0d cycles", build_cycles));
    expect_state = ref_state_at(code, 0);
    for (int entry = 0; entry < SEG_TABLE_DEPTH; entry++) begin
      check(table_state[entry] == expect_state, $sformatf(
            "code %04h entry %0d %h expect %h", code, entry, table_state[entry], expect_state));
      for (int n = 0; n < TABLE_STRIDE; n++) expect_state = ref_step(expect_state);
    end
  endtask

  // Compare one block against the reference chips
  task automatic check_block(input code_state_t s, input logic [3:0] sig, input logic [3:0] phase0);
    code_state_t r;
    logic gold;
    logic walsh;
    block_state = s;
    block_sig = sig;
    block_phase0 = phase0;
    #0;
    @(negedge clk);
    r = s;
    for (int chip = 0; chip < CHIPS_PER_WORD; chip++) begin
      logic [3:0] phase;
      phase = phase0 + 4'(chip);
      gold  = r.gold_a[0] ^ r.gold_b[0];
      walsh = ($countones(sig & phase) % 2) == 1;
      check(block_gold[chip] == gold, $sformatf("gold chip %0d", chip));
      check(block_walsh_gold[chip] == (gold ^ walsh), $sformatf(
            "walsh gold chip %0d sig %0d", chip, sig));
      check(block_cover[chip] == r.cover_state[1:0], $sformatf("cover chip %0d", chip));
      r = ref_step(r);
    end
    check(block_next == r, "next state");
  endtask

  // Table build, rebuild during a build, and the block generator
  task automatic run_codegen();
    code_state_t s;
    int seed = 3;
    void'($urandom(seed));
    check(!table_ready, "table ready after reset");
    build_and_check(13'h0001);
    build_and_check(13'h1abc);

    // Restart a build halfway
    $display("tb_codegen: rebuild during a build");
    @(negedge clk);
    gold_code = 13'h0555;
    build = 1'b1;
    @(negedge clk);
    build = 1'b0;
    repeat (2000) begin
      @(negedge clk);
      check(!table_ready, "ready during build");
    end
    build_and_check(13'h1fff);

    // Reset halfway through a build, then build in the first cycle after reset
    $display("tb_codegen: reset during a build");
    @(negedge clk);
    gold_code = 13'h0777;
    build = 1'b1;
    @(negedge clk);
    build = 1'b0;
    repeat (1000) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    check(!table_ready, "table ready after reset");
    build_and_check(13'h0777);

    // Random blocks across the word
    $display("tb_codegen: block generator");
    for (int trial = 0; trial < 300; trial++) begin
      s = ref_state_at(13'($urandom_range(1, 8191)), $urandom_range(0, 300));
      check_block(s, 4'($urandom), (trial < 150) ? 4'd0 : 4'($urandom));
    end
  endtask

  // Cross-correlation of the two m-sequences over one period
  task automatic run_gold();
    bit seq_a[PERIOD];
    bit seq_b[PERIOD];
    code_state_t s;
    code_state_t start;
    int values[$];
    int first_return;

    // Read each m-sequence through the block generator with the other register zero
    for (int which = 0; which < 2; which++) begin
      s.gold_a = (which == 0) ? 13'h0001 : 13'h0000;
      s.gold_b = (which == 1) ? 13'h0001 : 13'h0000;
      s.cover_state = 13'h1fff;
      start = s;
      first_return = 0;
      for (int block = 0; block < (PERIOD + 15) / 16; block++) begin
        check_block(s, 4'd0, 4'd0);
        for (int chip = 0; chip < 16; chip++) begin
          if (block * 16 + chip < PERIOD) begin
            if (which == 0) seq_a[block*16+chip] = block_gold[chip];
            else seq_b[block*16+chip] = block_gold[chip];
          end
        end
        s = block_next;
      end
      $display("tb_codegen: m-sequence %s read, %0d chips", which == 0 ? "A" : "B", PERIOD);
    end

    // Check both periods and the three cross-correlation values
    for (int n = 0; n < 13; n++) begin
      check(seq_a[n] == ((n == 0) ? 1'b1 : 1'b0), "A starts at state 1");
    end
    for (int shift = 0; shift < PERIOD; shift++) begin
      int sum = 0;
      for (int n = 0; n < PERIOD; n++) begin
        sum += (seq_a[n] == seq_b[(n+shift)%PERIOD]) ? 1 : -1;
      end
      if (!(sum inside {values})) values.push_back(sum);
      if (shift % 2048 == 0) $display("tb_codegen: cross-correlation shift %0d", shift);
    end
    $display("tb_codegen: %0d distinct cross-correlation values", values.size());
    foreach (values[index]) begin
      $display("tb_codegen: value %0d", values[index]);
      check(values[index] inside {-129, -1, 127}, "cross-correlation value");
    end
    check(values.size() == 3, "three-valued cross-correlation");
  endtask

  // Run the selected test
  initial begin
    if (active) begin
      errors = 0;
      cycles = 0;
      rst_n = 1'b0;
      build = 1'b0;
      gold_code = 13'h0001;
      block_state = '0;
      block_sig = '0;
      block_phase0 = '0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      if ($test$plusargs("front_codegen")) run_codegen();
      if ($test$plusargs("front_gold")) run_gold();
      if (errors != 0) begin
        $fatal(1, "tb_codegen: %0d errors", errors);
      end
      $display("tb_codegen: PASS");
      $finish;
    end
  end

endmodule
