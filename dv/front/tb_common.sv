// Common wrapper testbench

module tb_common;

  localparam int unsigned FIFO_WIDTH = 16;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n;
  bit   active;
  int   errors;
  int   cycles;

  // Drive the clock only for a selected test
  initial begin
    active = $test$plusargs("front_fifo") || $test$plusargs("front_ram");
    if (active) begin
      forever #1 clk = ~clk;
    end
  end

  // Stop a hung test
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_common: watchdog expired after %0d cycles", cycles);
    end
  end

  // FIFO of four and of five entries
  logic push4, pop4, full4, empty4;
  logic [FIFO_WIDTH-1:0] din4, dout4;
  logic [2:0] count4;
  logic push5, pop5, full5, empty5;
  logic [FIFO_WIDTH-1:0] din5, dout5;
  logic [2:0] count5;

  nd_fifo #(
      .DEPTH(4),
      .WIDTH(FIFO_WIDTH)
  ) u_fifo4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push4),
      .i_data (din4),
      .o_full (full4),
      .i_pop  (pop4),
      .o_data (dout4),
      .o_empty(empty4),
      .o_count(count4)
  );

  nd_fifo #(
      .DEPTH(5),
      .WIDTH(FIFO_WIDTH)
  ) u_fifo5 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push5),
      .i_data (din5),
      .o_full (full5),
      .i_pop  (pop5),
      .o_data (dout5),
      .o_empty(empty5),
      .o_count(count5)
  );

  // RAM wrappers at flop and macro sizes
  localparam int unsigned RAM_CHECKS = 17;
  logic ram_start;
  logic ram_done  [RAM_CHECKS];
  int   ram_errors[RAM_CHECKS];

  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(24),
      .SINGLE_PORT(1'b1),
      .SEED(11),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:0 rf128x64:0")
  ) u_sp_small (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[0]),
      .errors(ram_errors[0])
  );

  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(300),
      .SINGLE_PORT(1'b1),
      .SEED(12),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:5 rf128x64:0")
  ) u_sp_64 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[1]),
      .errors(ram_errors[1])
  );

  tb_ram_check #(
      .DEPTH(256),
      .WIDTH(256),
      .SINGLE_PORT(1'b1),
      .SEED(13),
      .MACROS("ram64x256:0 ram256x256:1 rf32x46:0 rf64x64:0 rf128x64:0")
  ) u_sp_256 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[2]),
      .errors(ram_errors[2])
  );

  tb_ram_check #(
      .DEPTH(200),
      .WIDTH(64),
      .SINGLE_PORT(1'b1),
      .SEED(14),
      .MACROS("ram64x256:0 ram256x256:1 rf32x46:0 rf64x64:0 rf128x64:0")
  ) u_sp_200 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[3]),
      .errors(ram_errors[3])
  );

  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(24),
      .SINGLE_PORT(1'b0),
      .SEED(15),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:0 rf128x64:0")
  ) u_1r1w_small (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[4]),
      .errors(ram_errors[4])
  );

  tb_ram_check #(
      .DEPTH(32),
      .WIDTH(200),
      .SINGLE_PORT(1'b0),
      .SEED(16),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:5 rf64x64:0 rf128x64:0")
  ) u_1r1w_32 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[5]),
      .errors(ram_errors[5])
  );

  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(100),
      .SINGLE_PORT(1'b0),
      .SEED(17),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:2 rf128x64:0")
  ) u_1r1w_64 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[6]),
      .errors(ram_errors[6])
  );

  tb_ram_check #(
      .DEPTH(128),
      .WIDTH(40),
      .SINGLE_PORT(1'b0),
      .SEED(18),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:0 rf128x64:1")
  ) u_1r1w_128 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[7]),
      .errors(ram_errors[7])
  );

  tb_ram_check #(
      .DEPTH(32),
      .WIDTH(128),
      .SINGLE_PORT(1'b0),
      .SEED(19),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:3 rf64x64:0 rf128x64:0")
  ) u_1r1w_dma (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[8]),
      .errors(ram_errors[8])
  );

  tb_ram_check #(
      .DEPTH(96),
      .WIDTH(323),
      .SINGLE_PORT(1'b0),
      .SEED(20),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:0 rf128x64:6")
  ) u_1r1w_dpdi (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[9]),
      .errors(ram_errors[9])
  );

  tb_ram_check #(
      .DEPTH(192),
      .WIDTH(323),
      .SINGLE_PORT(1'b0),
      .SEED(21),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:6 rf128x64:6")
  ) u_1r1w_192 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[10]),
      .errors(ram_errors[10])
  );

  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(266),
      .SINGLE_PORT(1'b0),
      .SEED(22),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:5 rf128x64:0")
  ) u_1r1w_dynamic (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[11]),
      .errors(ram_errors[11])
  );

  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(69),
      .SINGLE_PORT(1'b0),
      .SEED(23),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:2 rf128x64:0")
  ) u_1r1w_static (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[12]),
      .errors(ram_errors[12])
  );

  tb_ram_check #(
      .DEPTH(160),
      .WIDTH(50),
      .SINGLE_PORT(1'b0),
      .SEED(24),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:2 rf64x64:0 rf128x64:1")
  ) u_1r1w_160 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[13]),
      .errors(ram_errors[13])
  );

  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(498),
      .SINGLE_PORT(1'b1),
      .SEED(25),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:8 rf128x64:0")
  ) u_sp_segend (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[14]),
      .errors(ram_errors[14])
  );

  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(228),
      .SINGLE_PORT(1'b1),
      .SEED(26),
      .MACROS("ram64x256:0 ram256x256:0 rf32x46:0 rf64x64:4 rf128x64:0")
  ) u_sp_run (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[15]),
      .errors(ram_errors[15])
  );

  tb_ram_check #(
      .DEPTH(320),
      .WIDTH(40),
      .SINGLE_PORT(1'b1),
      .SEED(27),
      .MACROS("ram64x256:0 ram256x256:1 rf32x46:0 rf64x64:1 rf128x64:0")
  ) u_sp_320 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[16]),
      .errors(ram_errors[16])
  );

  // Model queues
  logic [FIFO_WIDTH-1:0] model4[$];
  logic [FIFO_WIDTH-1:0] model5[$];

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("tb_common: FAIL %s", what);
    end
  endtask

  // Compare one FIFO against its model before the edge
  task automatic check_fifo4();
    check(count4 == 3'(model4.size()), $sformatf("fifo4 count %0d model %0d", count4, model4.size()
          ));
    check(empty4 == (model4.size() == 0), "fifo4 empty");
    check(full4 == (model4.size() == 4), "fifo4 full");
    if (model4.size() != 0)
      check(dout4 == model4[0], $sformatf("fifo4 data %h model %h", dout4, model4[0]));
  endtask

  task automatic check_fifo5();
    check(count5 == 3'(model5.size()), $sformatf("fifo5 count %0d model %0d", count5, model5.size()
          ));
    check(empty5 == (model5.size() == 0), "fifo5 empty");
    check(full5 == (model5.size() == 5), "fifo5 full");
    if (model5.size() != 0)
      check(dout5 == model5[0], $sformatf("fifo5 data %h model %h", dout5, model5[0]));
  endtask

  // Random push and pop against a queue, with a reset in mid-traffic
  task automatic run_fifo();
    int seed = 1;
    void'($urandom(seed));
    for (int phase = 0; phase < 3; phase++) begin
      $display("tb_common: fifo phase %0d", phase);
      for (int step = 0; step < 4000; step++) begin
        @(negedge clk);
        check_fifo4();
        check_fifo5();
        push4 = ($urandom_range(0, 99) < (phase == 1 ? 80 : 50)) && !full4;
        pop4  = ($urandom_range(0, 99) < (phase == 2 ? 80 : 50)) && !empty4;
        push5 = ($urandom_range(0, 99) < (phase == 1 ? 80 : 50)) && !full5;
        pop5  = ($urandom_range(0, 99) < (phase == 2 ? 80 : 50)) && !empty5;
        din4  = FIFO_WIDTH'($urandom);
        din5  = FIFO_WIDTH'($urandom);
        @(posedge clk);
        if (pop4) void'(model4.pop_front());
        if (push4) model4.push_back(din4);
        if (pop5) void'(model5.pop_front());
        if (push5) model5.push_back(din5);
      end

      // Reset with data inside, then push in the first cycle after reset
      @(negedge clk);
      rst_n = 1'b0;
      push4 = 1'b0;
      pop4  = 1'b0;
      push5 = 1'b0;
      pop5  = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      model4.delete();
      model5.delete();
      check_fifo4();
      check_fifo5();
      push4 = 1'b1;
      din4  = 16'h1234;
      push5 = 1'b1;
      din5  = 16'h5678;
      @(posedge clk);
      model4.push_back(din4);
      model5.push_back(din5);
    end
    @(negedge clk);
    push4 = 1'b0;
    push5 = 1'b0;
    check_fifo4();
    check_fifo5();
  endtask

  // Run every RAM checker at once
  task automatic run_ram();
    bit all_done;
`ifdef ND_ASAP7_MACROS
    $display("tb_common: RAM wrappers with ASAP7 macro models");
`else
    $display("tb_common: RAM wrappers with behavioural arrays");
`endif
    ram_start = 1'b1;
    do begin
      @(negedge clk);
      all_done = 1'b1;
      for (int index = 0; index < RAM_CHECKS; index++) all_done &= ram_done[index];
    end while (!all_done);
    for (int index = 0; index < RAM_CHECKS; index++) begin
      check(ram_errors[index] == 0, $sformatf(
            "RAM checker %0d has %0d errors", index, ram_errors[index]));
    end
  endtask

  // Run the selected test
  initial begin
    if (active) begin
      errors = 0;
      cycles = 0;
      rst_n = 1'b0;
      push4 = 1'b0;
      pop4 = 1'b0;
      push5 = 1'b0;
      pop5 = 1'b0;
      din4 = '0;
      din5 = '0;
      ram_start = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      if ($test$plusargs("front_fifo")) run_fifo();
      if ($test$plusargs("front_ram")) run_ram();
      if (errors != 0) begin
        $fatal(1, "tb_common: %0d errors", errors);
      end
      $display("tb_common: PASS");
      $finish;
    end
  end

endmodule
