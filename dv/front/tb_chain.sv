// Ingress to sample memory testbench

module tb_chain
  import nd_pkg::*;
();

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned CARRIERS_USED = 4;

  logic                clk = 1'b0;
  logic                rst_n;
  bit                  active;
  int                  errors;
  int                  cycles;

  logic                tvalid;
  logic                tready;
  logic         [31:0] tdata;
  logic         [ 3:0] tuser;
  carrier_cfg_t        cfg          [NUM_CARRIERS];
  global_cfg_t         glb;
  logic                restart      [NUM_CARRIERS];
  pin_t                pins         [NUM_CARRIERS];
  logic                commit_ready [NUM_CARRIERS];
  logic                beat         [NUM_CARRIERS];
  pair_evt_t           pair_evt;
  smem_wr_t            smem_wr;
  wr_pos_t             wr_pos       [NUM_CARRIERS];
  slot_evt_t           slot_evt;
  logic                realign      [NUM_CARRIERS];
  logic                realign_drop [NUM_CARRIERS];
  logic         [15:0] gain         [NUM_CARRIERS];
  evt_t                evt_discard;
  evt_t                evt_overflow;
  smem_req_t           vreq;
  smem_req_t           sreq;
  logic                vgnt;
  logic                sgnt;
  smem_rd_t            rd;

  nd_ingress u_ingress (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(tvalid),
      .o_s_axis_tready(tready),
      .i_s_axis_tdata (tdata),
      .i_s_axis_tuser (tuser),
      .i_frame_tick   (1'b0),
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

  nd_smem_arb u_smem_arb (
      .i_wr_valid  (smem_wr.valid),
      .i_vreq_valid(vreq.valid),
      .i_sreq_valid(sreq.valid),
      .o_vgnt      (vgnt),
      .o_sgnt      (sgnt)
  );

  nd_sample_mem u_sample_mem (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_wr   (smem_wr),
      .i_vreq (vreq),
      .i_sreq (sreq),
      .i_vgnt (vgnt),
      .i_sgnt (sgnt),
      .o_rd   (rd)
  );

  // Expected ring, one chip per ring position, from the stimulus alone
  logic        [15:0] ring_chip[NUM_CARRIERS] [MAX_RING_CHIPS];
  int unsigned        chips    [NUM_CARRIERS];
  bit                 phase    [NUM_CARRIERS];
  logic        [ 7:0] even     [NUM_CARRIERS];

  // Drive the clock only for a selected test
  initial begin
    active = $test$plusargs("front_chain");
    if (active) begin
      forever #1 clk = ~clk;
    end
  end

  // Stop a hung test
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_chain: watchdog expired after %0d cycles", cycles);
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("tb_chain: FAIL %s", what);
    end
  endtask

  function automatic int unsigned ring_length(nw_e nw);
    return 2 * ((nw == NW_1024) ? 1024 : (nw == NW_2048) ? 2048 : 4096) + 96;
  endfunction

  // Record each accepted beat; unity gain maps a level x in [-8, 7] to itself
  always @(posedge clk) begin
    int c;
    if (active && rst_n && tvalid && tready) begin
      c = int'(tuser);
      if (!phase[c]) begin
        even[c]  = {tdata[19:16], tdata[3:0]};
        phase[c] = 1'b1;
      end else begin
        ring_chip[c][chips[c]%ring_length(cfg[c].nw)] = {tdata[19:16], tdata[3:0], even[c]};
        chips[c]++;
        phase[c] = 1'b0;
      end
    end
  end

  // Read one ring word back through the search port
  task automatic read_word(input int c, input int word, output logic [RING_WORD_W-1:0] data);
    @(negedge clk);
    sreq.valid = 1'b1;
    sreq.carrier = 4'(c);
    sreq.word = 10'(word);
    sreq.tag = 8'(word);
    @(negedge clk);
    sreq.valid = 1'b0;
    repeat (2) @(negedge clk);
    check(rd.valid && rd.src == SRC_SEARCH && rd.tag == 8'(word), "read bus handshake");
    data = rd.data;
  endtask

  // Compare every written word of every carrier with the expected ring
  task automatic compare_rings();
    logic        [RING_WORD_W-1:0] data;
    logic        [RING_WORD_W-1:0] expect_word;
    int unsigned                   length;
    int unsigned                   last;
    for (int c = 0; c < CARRIERS_USED; c++) begin
      length = ring_length(cfg[c].nw);
      check(wr_pos[c].chip == chips[c], $sformatf(
            "carrier %0d wr_pos %0d expect %0d", c, wr_pos[c].chip, chips[c]));
      last = (chips[c] - 1) % length;
      for (int word = 0; word < int'(length / 16); word++) begin
        if (chips[c] > unsigned'(word * 16)) begin
          for (int slot = 0; slot < 16; slot++) begin
            int unsigned position = word * 16 + slot;
            bit in_open_word = (word == int'(last / 16));
            bit filled = (chips[c] > position) && (!in_open_word || position <= last);
            expect_word[slot*16+:16] = filled ? ring_chip[c][position] : 16'h0000;
          end
          read_word(c, word, data);
          check(data == expect_word, $sformatf(
                "carrier %0d ring word %0d\n  %h\n  expect %h", c, word, data, expect_word));
        end
      end
      $display("tb_chain: carrier %0d, %0d chips, ring of %0d words compared", c, chips[c],
               length / 16);
    end
  endtask

  task automatic run_chain();
    int seed = 6;
    void'($urandom(seed));

    // Enable four carriers at unity gain with the AGC frozen
    for (int c = 0; c < CARRIERS_USED; c++) begin
      cfg[c].enable = 1'b1;
      cfg[c].nw = nw_e'(c % 3);
      cfg[c].agc_gain_init = 16'h2000;
      cfg[c].agc_freeze = 1'b1;
      cfg[c].agc_target = 8'h40;
    end
    @(negedge clk);
    for (int c = 0; c < NUM_CARRIERS; c++) restart[c] = 1'b1;
    @(negedge clk);
    for (int c = 0; c < NUM_CARRIERS; c++) restart[c] = 1'b0;

    // Stream beats, mostly back to back on one carrier
    for (int round = 0; round < 3; round++) begin
      $display("tb_chain: traffic round %0d", round);
      for (int step = 0; step < 40000; step++) begin
        @(negedge clk);
        tvalid = $urandom_range(0, 99) < 95;
        tuser = ($urandom_range(0, 99) < 70) ? 4'(round) : 4'($urandom_range(0, CARRIERS_USED - 1));
        tdata = {
          4'($urandom),
          12'(int'($urandom_range(0, 15)) - 8),
          4'($urandom),
          12'(int'($urandom_range(0, 15)) - 8)
        };
      end
      @(negedge clk);
      tvalid = 1'b0;
      repeat (12) @(negedge clk);
      compare_rings();
    end
  endtask

  // Run the selected test
  initial begin
    if (active) begin
      errors = 0;
      cycles = 0;
      rst_n = 1'b0;
      tvalid = 1'b0;
      tdata = '0;
      tuser = '0;
      glb = '0;
      glb.enable = 1'b1;
      vreq = '0;
      sreq = '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        cfg[c] = '0;
        restart[c] = 1'b0;
        pins[c] = '0;
        chips[c] = 0;
        phase[c] = 1'b0;
      end
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      run_chain();
      if (errors != 0) begin
        $fatal(1, "tb_chain: %0d errors", errors);
      end
      $display("tb_chain: PASS");
      $finish;
    end
  end

endmodule
