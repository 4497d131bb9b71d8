// Register block testbench

module tb_back_regs;
  import nd_pkg::*;
  import nd_regs_pkg::*;

  import "DPI-C" function longint nd_header_value(input string name);
  import "DPI-C" function int nd_header_count();

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned LIMIT = 332 * 62259;

  logic clk = 1'b0;
  logic rst_n;
  bit active;
  bit test_apb;
  bit test_events;
  bit test_commit;
  bit test_admission;
  bit test_admission_limit;
  bit test_header;
  bit test_nearfar;
  bit test_pair;
  bit test_pair_admission;
  bit test_ring_lock;
  int errors;
  int cycles;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Unit inputs
  logic commit_ready[NUM_CARRIERS];
  logic beat[NUM_CARRIERS];
  pair_evt_t pair_evt;
  logic table_building;
  dma_status_t dma_status;
  thr_t thr[NUM_CARRIERS];
  logic [GAIN_W-1:0] gain[NUM_CARRIERS];
  logic carrier_active[NUM_CARRIERS];
  evt_t evt_pti;
  evt_t evt_mdp;
  evt_t evt_reject;
  evt_t evt_drop_hyp_s;
  evt_t evt_drop_hyp_v;
  evt_t evt_drop_cand_p;
  evt_t evt_drop_cand_c;
  evt_t evt_discard;
  evt_t evt_overflow;

  // Unit outputs
  carrier_cfg_t cfg[NUM_CARRIERS];
  global_cfg_t glb;
  logic restart[NUM_CARRIERS];
  logic build;
  logic axi_err_clear;
  logic irq;

  nd_regs u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_apb_psel       (psel),
      .i_apb_penable    (penable),
      .i_apb_pwrite     (pwrite),
      .i_apb_paddr      (paddr),
      .i_apb_pwdata     (pwdata),
      .i_apb_pstrb      (pstrb),
      .i_apb_pprot      (3'd0),
      .o_apb_pready     (pready),
      .o_apb_prdata     (prdata),
      .o_apb_pslverr    (pslverr),
      .i_commit_ready   (commit_ready),
      .i_beat           (beat),
      .i_pair_evt       (pair_evt),
      .i_table_building (table_building),
      .i_dma_status     (dma_status),
      .i_thr            (thr),
      .i_gain           (gain),
      .i_active         (carrier_active),
      .i_evt_pti        (evt_pti),
      .i_evt_mdp        (evt_mdp),
      .i_evt_reject     (evt_reject),
      .i_evt_drop_hyp_s (evt_drop_hyp_s),
      .i_evt_drop_hyp_v (evt_drop_hyp_v),
      .i_evt_drop_cand_p(evt_drop_cand_p),
      .i_evt_drop_cand_c(evt_drop_cand_c),
      .i_evt_discard    (evt_discard),
      .i_evt_overflow   (evt_overflow),
      .o_cfg            (cfg),
      .o_glb            (glb),
      .o_restart        (restart),
      .o_build          (build),
      .o_axi_err_clear  (axi_err_clear),
      .o_irq            (irq)
  );

  // Select the test and run the clock
  initial begin
    test_apb = $test$plusargs("back_regs_apb");
    test_events = $test$plusargs("back_regs_events");
    test_commit = $test$plusargs("back_regs_commit");
    test_admission = $test$plusargs("back_regs_admission_model");
    test_admission_limit = $test$plusargs("back_regs_admission_limit");
    test_header = $test$plusargs("back_header");
    test_nearfar = $test$plusargs("back_regs_nearfar");
    test_pair = $test$plusargs("back_regs_pair") && !$test$plusargs("back_regs_pair_admission");
    test_pair_admission = $test$plusargs("back_regs_pair_admission");
    test_ring_lock = $test$plusargs("back_regs_ring_lock");
    active = test_apb || test_events || test_commit || test_admission || test_admission_limit ||
        test_header || test_nearfar || test_pair || test_pair_admission || test_ring_lock;
    if (active) begin
      forever #5 clk = ~clk;
    end
  end

  // Stop a hung test
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_back_regs: watchdog expired after %0d cycles", cycles);
    end
  end

  // Count restart and build pulses
  int build_pulses;
  int restart_pulses[NUM_CARRIERS];
  int clear_pulses;
  always @(posedge clk) begin
    if (rst_n) begin
      if (build) build_pulses <= build_pulses + 1;
      if (axi_err_clear) clear_pulses <= clear_pulses + 1;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (restart[c]) restart_pulses[c] <= restart_pulses[c] + 1;
      end
    end
  end

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("tb_back_regs: FAIL %s", what);
    end
  endfunction

  function automatic void check_eq(longint seen, longint expected, string what);
    if (seen != expected) begin
      errors++;
      $display("tb_back_regs: FAIL %s: seen 0x%0h, expected 0x%0h", what, seen, expected);
    end
  endfunction

  // Quiet every unit input
  task automatic idle_inputs();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    table_building = 1'b0;
    dma_status = '0;
    pair_evt = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      commit_ready[c] = 1'b0;
      beat[c] = 1'b0;
      thr[c] = '0;
      gain[c] = '0;
      carrier_active[c] = 1'b0;
    end
    evt_pti = '0;
    evt_mdp = '0;
    evt_reject = '0;
    evt_drop_hyp_s = '0;
    evt_drop_hyp_v = '0;
    evt_drop_cand_p = '0;
    evt_drop_cand_c = '0;
    evt_discard = '0;
    evt_overflow = '0;
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    build_pulses = 0;
    clear_pulses = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) restart_pulses[c] = 0;
  endtask

  // One APB transfer, counting the access cycles with PREADY low
  bit complete_hook;
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    do begin
      @(negedge clk);
      waits++;
      check(waits <= 70, "PREADY within 64 wait states");
    end while (!pready && waits <= 70);
    complete_hook = 1'b1;
    rdata = prdata;
    err = pslverr;
    @(negedge clk);
    complete_hook = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, addr, data, 4'hf, rdata, err, waits);
    check_eq(err, expect_err, $sformatf("PSLVERR of write 0x%03h <- 0x%08h", addr, data));
    check_eq(waits, 1, $sformatf("wait states of write 0x%03h", addr));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    int waits;
    apb(1'b0, addr, 32'd0, 4'h0, data, err, waits);
    check_eq(err, 0, $sformatf("PSLVERR of read 0x%03h", addr));
    check_eq(waits, 1, $sformatf("wait states of read 0x%03h", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    check_eq(data, expected, $sformatf("read 0x%03h", addr));
  endtask

  // COMMIT write, returns its wait states
  task automatic commit(input int carrier, output int waits);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, 12'(REG_CARRIER_BASE + REG_CARRIER_STRIDE * carrier + REG_C_COMMIT), 32'd1, 4'hf,
        rdata, err, waits);
    check_eq(err, 0, $sformatf("PSLVERR of COMMIT %0d", carrier));
  endtask

  function automatic logic [11:0] carrier_addr(int carrier, logic [5:0] offset);
    return 12'(REG_CARRIER_BASE + REG_CARRIER_STRIDE * carrier + offset);
  endfunction

  function automatic logic [31:0] make_cfg0(bit enable, int rate, int nw, int m, int r, int nmd);
    return 32'(enable) | (32'(rate) << 1) | (32'(nw) << 3) | (32'(m) << 5) | (32'(r) << 7) |
        (32'(nmd) << 12);
  endfunction

  // Admission formula of the interface specification, written from its text
  typedef struct {
    bit enable;
    int rate;
    int nw;
    int m;
    bit pair;
  } admit_cfg_t;

  import "DPI-C" function int nd_admission_model(
    input int enable_mask,
    input int pair_mask,
    input int rate_bits,
    input int nw_bits,
    input int m_bits,
    input int capacity
  );

  function automatic bit model_admits(admit_cfg_t c[NUM_CARRIERS], int capacity);
    int enable_mask;
    int rate_bits;
    int nw_bits;
    int m_bits;
    int pair_mask;
    enable_mask = 0;
    pair_mask = 0;
    rate_bits = 0;
    nw_bits = 0;
    m_bits = 0;
    for (int j = 0; j < NUM_CARRIERS; j++) begin
      enable_mask |= int'(c[j].enable) << j;
      pair_mask |= int'(c[j].pair) << j;
      rate_bits |= c[j].rate << (2 * j);
      nw_bits |= c[j].nw << (2 * j);
      m_bits |= c[j].m << (2 * j);
    end
    return nd_admission_model(enable_mask, pair_mask, rate_bits, nw_bits, m_bits, capacity) != 0;
  endfunction

  admit_cfg_t model_active[NUM_CARRIERS];
  int model_capacity = 332;

  // Write a carrier configuration, commit it and apply it when admitted
  task automatic configure(input int carrier, input bit enable, input int rate, input int nw,
                           input int m, output bit admitted);
    int waits;
    logic [31:0] status;
    logic [31:0] error;
    admit_cfg_t next[NUM_CARRIERS];
    bit expected;
    next = model_active;
    next[carrier] = '{enable, rate, nw, m, 0};
    expected = !enable || model_admits(next, model_capacity);
    write_reg(carrier_addr(carrier, REG_C_CFG0), make_cfg0(enable, rate, nw, m, 8, 1));
    commit(carrier, waits);
    check(waits > 1 && waits <= 65, $sformatf("COMMIT wait states %0d", waits));
    read_reg(carrier_addr(carrier, REG_C_STATUS), status);
    read_reg(REG_ERROR, error);
    admitted = status[CSTATUS_PENDING];
    check_eq(admitted, expected, $sformatf("admission of carrier %0d against the model", carrier));
    check_eq(error[ERROR_ADMISSION], !admitted, "ERROR.ADMISSION after a commit");
    if (error != 0) write_reg(REG_ERROR, error);
    if (admitted) begin
      @(negedge clk);
      commit_ready[carrier] = 1'b1;
      @(negedge clk);
      commit_ready[carrier] = 1'b0;
      model_active = next;
    end
  endtask

  // Reset values, read-write registers and every PSLVERR case
  task automatic run_apb();
    logic [11:0] unmapped[7] = '{12'h02c, 12'h054, 12'h0fc, 12'h080, 12'h7fc, 12'h500, 12'hffc};
    logic [11:0] read_only[5] = '{12'h000, 12'h004, 12'h01c, 12'h03c, 12'h04c};
    logic [5:0] carrier_read_only[4] = '{6'h10, 6'h14, 6'h18, 6'h1c};
    logic [3:0] strobes[4] = '{4'h0, 4'h1, 4'h7, 4'he};
    logic [31:0] data;
    bit err;
    int waits;
    $display("tb_back_regs: PREADY low through reset with an access pending");
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    psel = 1'b1;
    penable = 1'b0;
    paddr = REG_ID;
    @(negedge clk);
    penable = 1'b1;
    repeat (6) begin
      @(negedge clk);
      check(!pready, "PREADY low in reset");
    end
    psel = 1'b0;
    penable = 1'b0;

    $display("tb_back_regs: access in the first cycle after reset");
    @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    paddr  = REG_ID;
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready, "first access after reset completes after one wait state");
    check_eq(prdata, 32'h4e44_5241, "ID in the first access after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    $display("tb_back_regs: reset values");
    expect_reg(12'h000, 32'h4e44_5241);
    expect_reg(12'h004, 32'h0001_0100);
    expect_reg(12'h008, 32'h0);
    expect_reg(12'h00c, 32'h1);
    expect_reg(12'h010, 32'd332);
    expect_reg(12'h014, 32'h0004_4030);
    expect_reg(12'h018, 32'h1);
    expect_reg(12'h01c, 32'h0);
    expect_reg(12'h020, 32'h0);
    expect_reg(12'h024, 32'h0);
    expect_reg(12'h028, 32'h0);
    expect_reg(12'h030, 32'h0);
    expect_reg(12'h034, 32'h0);
    expect_reg(12'h038, 32'd16);
    expect_reg(12'h03c, 32'h0);
    expect_reg(12'h040, 32'h0);
    expect_reg(12'h044, 32'h1);
    expect_reg(12'h048, 32'h0);
    expect_reg(12'h04c, 32'h0);
    expect_reg(12'h050, 32'h0);
    for (int c = 0; c < NUM_CARRIERS; c += 15) begin
      expect_reg(carrier_addr(c, 6'h00), make_cfg0(0, 0, 0, 0, 8, 1));
      expect_reg(carrier_addr(c, 6'h04), 32'h0050_3030);
      expect_reg(carrier_addr(c, 6'h08), 32'h0000_1000);
      expect_reg(carrier_addr(c, 6'h0c), 32'h0);
      expect_reg(carrier_addr(c, 6'h10), 32'h0);
      expect_reg(carrier_addr(c, 6'h1c), make_cfg0(0, 0, 0, 0, 8, 1));
      expect_reg(carrier_addr(c, 6'h3c), 32'h0000_0030);
      check_eq(cfg[c].xi_ver, 8'h30, "XI_VER reset value in force");
      for (int k = 0; k < 7; k++) expect_reg(carrier_addr(c, 6'(6'h20 + 4 * k)), 32'h0);
    end

    $display("tb_back_regs: read-write registers");
    write_reg(12'h008, 32'h3);
    expect_reg(12'h008, 32'h3);
    check(glb.enable && glb.dma_enable, "CTRL drives the global configuration");
    write_reg(12'h008, 32'h0);
    write_reg(12'h00c, 32'h1abc);
    expect_reg(12'h00c, 32'h1abc);
    write_reg(12'h010, 32'h0000_1234);
    expect_reg(12'h010, 32'h1234);
    write_reg(12'h010, 32'd332);
    write_reg(12'h014, 32'h0007_8031);
    expect_reg(12'h014, 32'h0007_8031);
    check(glb.exclusion == 8'h31 && glb.sidelobe == 8'h80 && glb.noise_shift == 3'd7,
          "SEARCH_CFG fields");
    write_reg(12'h018, 32'hdead_beef);
    expect_reg(12'h018, 32'hdead_beef);
    write_reg(12'h028, 32'hffff_ffff);
    expect_reg(12'h028, 32'hf);
    write_reg(12'h028, 32'h0);
    write_reg(12'h030, 32'h1234_567f);
    expect_reg(12'h030, 32'h1234_5660);
    write_reg(12'h034, 32'hffff_ffa5);
    expect_reg(12'h034, 32'ha5);
    check_eq(glb.ring_base, 40'ha5_1234_5660, "RING_BASE in the global configuration");
    write_reg(12'h038, 32'd64);
    expect_reg(12'h038, 32'd64);
    write_reg(12'h040, 32'd63);
    expect_reg(12'h040, 32'd63);
    write_reg(12'h040, 32'd0);
    write_reg(12'h044, 32'd9);
    expect_reg(12'h044, 32'd9);
    write_reg(12'h048, 32'h8000_0001);
    expect_reg(12'h048, 32'h8000_0001);
    write_reg(carrier_addr(7, 6'h04), 32'hffff_ffff);
    expect_reg(carrier_addr(7, 6'h04), 32'h01ff_ffff);
    write_reg(carrier_addr(7, 6'h08), 32'hffff_ffff);
    expect_reg(carrier_addr(7, 6'h08), 32'h0fff_ffff);
    write_reg(carrier_addr(7, 6'h3c), 32'hffff_ffff);
    expect_reg(carrier_addr(7, 6'h3c), 32'h0fff_00ff);
    check_eq(cfg[7].xi_ver, 8'h30, "CFG3 write stays in the shadow until a commit");

    $display("tb_back_regs: unmapped addresses");
    foreach (unmapped[i]) begin
      logic [11:0] addr;
      addr = unmapped[i];
      apb(1'b0, addr, 0, 0, data, err, waits);
      check(err && waits == 1, $sformatf("PSLVERR on read of unmapped 0x%03h", addr));
      apb(1'b1, addr, 32'hffff_ffff, 4'hf, data, err, waits);
      check(err && waits == 1, $sformatf("PSLVERR on write of unmapped 0x%03h", addr));
    end

    $display("tb_back_regs: writes to read-only registers");
    foreach (read_only[i]) begin
      logic [11:0] addr;
      addr = read_only[i];
      write_reg(addr, 32'hffff_ffff, 1'b1);
    end
    expect_reg(12'h000, 32'h4e44_5241);
    expect_reg(12'h01c, 32'h0);
    foreach (carrier_read_only[i]) begin
      write_reg(carrier_addr(3, carrier_read_only[i]), 32'hffff_ffff, 1'b1);
    end
    expect_reg(carrier_addr(3, 6'h1c), make_cfg0(0, 0, 0, 0, 8, 1));

    $display("tb_back_regs: partial strobes");
    foreach (strobes[i]) begin
      apb(1'b1, 12'h008, 32'h3, strobes[i], data, err, waits);
      check(err && waits == 1, "PSLVERR on a partial write");
    end
    expect_reg(12'h008, 32'h0);
    apb(1'b1, carrier_addr(2, 6'h04), 32'h0, 4'h3, data, err, waits);
    check(err, "PSLVERR on a partial carrier write");
    expect_reg(carrier_addr(2, 6'h04), 32'h0050_3030);

    $display("tb_back_regs: refused values");
    write_reg(12'h00c, 32'h0, 1'b1);
    write_reg(12'h00c, 32'hffff_e000, 1'b1);
    expect_reg(12'h00c, 32'h1abc);
    write_reg(12'h014, 32'h0000_002f, 1'b1);
    expect_reg(12'h014, 32'h0007_8031);
    write_reg(12'h014, 32'h0000_0030);
    write_reg(12'h018, 32'h0, 1'b1);
    expect_reg(12'h018, 32'hdead_beef);
    write_reg(12'h038, 32'd1, 1'b1);
    write_reg(12'h038, 32'd0, 1'b1);
    expect_reg(12'h038, 32'd64);
    write_reg(12'h038, 32'd2);
    write_reg(12'h040, 32'd2, 1'b1);
    write_reg(12'h040, 32'd1);
    write_reg(12'h008, 32'h2);
    write_reg(12'h038, 32'd32, 1'b1);
    expect_reg(12'h038, 32'd2);
    write_reg(12'h008, 32'h0);
    write_reg(12'h038, 32'd32);
    expect_reg(12'h038, 32'd32);

    $display("tb_back_regs: the write-only COMMIT reads as zero");
    expect_reg(carrier_addr(9, 6'h0c), 32'h0);
  endtask

  // Drive one event for one cycle from the negedge
  task automatic pulse_event(ref evt_t event_signal, input int carrier, input int amount);
    event_signal = '{valid: 1'b1, carrier: CARRIER_W'(carrier), amount: 8'(amount)};
    @(negedge clk);
    event_signal = '0;
  endtask

  // W1C and counter clears that meet an event, counters, interrupt
  task automatic run_events();
    logic [31:0] data;
    longint expected[NUM_CARRIERS][7];
    $display("tb_back_regs: ERROR.AXI set by the DMA");
    @(negedge clk);
    dma_status.error = 1'b1;
    @(negedge clk);
    dma_status.error = 1'b0;
    expect_reg(REG_ERROR, 32'h2);
    expect_reg(REG_INT_STATUS, 32'h4);

    $display("tb_back_regs: W1C of ERROR.AXI with a new error in the same cycle");
    fork
      write_reg(REG_ERROR, 32'h2);
      begin
        wait (complete_hook);
        dma_status.error = 1'b1;
        @(negedge clk);
        dma_status.error = 1'b0;
      end
    join
    expect_reg(REG_ERROR, 32'h2);
    check_eq(clear_pulses, 0, "no AXI clear pulse when the set wins");

    $display("tb_back_regs: W1C of ERROR.AXI alone");
    write_reg(REG_ERROR, 32'h2);
    expect_reg(REG_ERROR, 32'h0);
    check_eq(clear_pulses, 1, "one AXI clear pulse");

    $display("tb_back_regs: INT_STATUS.DROP latch, W1C and interrupt");
    write_reg(REG_INT_ENABLE, 32'h8);
    @(negedge clk);
    dma_status.drop = 1'b1;
    check(!irq, "irq low before the drop");
    @(negedge clk);
    dma_status.drop = 1'b0;
    check(irq, "irq one cycle after the drop");
    expect_reg(REG_INT_STATUS, 32'h8);
    expect_reg(REG_REPORT_DROPS, 32'h1);
    fork
      write_reg(REG_INT_STATUS, 32'h8);
      begin
        wait (complete_hook);
        dma_status.drop = 1'b1;
        @(negedge clk);
        dma_status.drop = 1'b0;
      end
    join
    expect_reg(REG_INT_STATUS, 32'h8);
    write_reg(REG_INT_STATUS, 32'hf);
    expect_reg(REG_INT_STATUS, 32'h0);
    @(negedge clk);
    check(!irq, "irq low after the clear");

    $display("tb_back_regs: REPORT_DROPS clear with a drop in the same cycle");
    expect_reg(REG_REPORT_DROPS, 32'h2);
    fork
      write_reg(REG_REPORT_DROPS, 32'h0);
      begin
        wait (complete_hook);
        dma_status.drop = 1'b1;
        @(negedge clk);
        dma_status.drop = 1'b0;
      end
    join
    expect_reg(REG_REPORT_DROPS, 32'h1);
    write_reg(REG_REPORT_DROPS, 32'h0);
    expect_reg(REG_REPORT_DROPS, 32'h0);
    write_reg(REG_INT_STATUS, 32'h8);

    $display("tb_back_regs: interrupt levels from the DMA");
    write_reg(REG_INT_ENABLE, 32'h3);
    @(negedge clk);
    dma_status.irq_count = 1'b1;
    @(negedge clk);
    check(irq, "irq from COUNT");
    expect_reg(REG_INT_STATUS, 32'h1);
    dma_status.irq_count = 1'b0;
    dma_status.irq_timer = 1'b1;
    @(negedge clk);
    check(irq, "irq from TIMER");
    dma_status.irq_timer = 1'b0;
    @(negedge clk);
    check(!irq, "irq follows the levels");
    write_reg(REG_INT_ENABLE, 32'h0);

    $display("tb_back_regs: status readback");
    table_building = 1'b1;
    dma_status.halted = 1'b1;
    dma_status.wr_index = 16'd11;
    dma_status.reports = 32'h1234_5678;
    thr[4] = '{valid: 1'b1, noise: 32'h0bad_cafe, cpre: 32'd0, cuw: 32'd0, ver: 32'd0};
    gain[4] = 16'h4321;
    carrier_active[4] = 1'b1;
    expect_reg(REG_STATUS, 32'h3);
    expect_reg(REG_RING_WR, 32'd11);
    expect_reg(REG_REPORTS, 32'h1234_5678);
    expect_reg(carrier_addr(4, 6'h10), 32'h5);
    expect_reg(carrier_addr(4, 6'h14), 32'h0bad_cafe);
    expect_reg(carrier_addr(4, 6'h18), 32'h4321);
    table_building = 1'b0;
    dma_status = '0;

    $display("tb_back_regs: counter clear with an increment in the same cycle");
    for (int c = 0; c < NUM_CARRIERS; c++) for (int k = 0; k < 7; k++) expected[c][k] = 0;
    @(negedge clk);
    evt_pti = '{valid: 1'b1, carrier: 4'd5, amount: 8'd7};
    @(negedge clk);
    evt_pti = '0;
    expect_reg(carrier_addr(5, 6'h20), 32'd7);
    fork
      write_reg(carrier_addr(5, 6'h20), 32'h0);
      begin
        wait (complete_hook);
        evt_pti = '{valid: 1'b1, carrier: 4'd5, amount: 8'd3};
        @(negedge clk);
        evt_pti = '0;
      end
    join
    expect_reg(carrier_addr(5, 6'h20), 32'd3);
    write_reg(carrier_addr(5, 6'h20), 32'h0);
    expect_reg(carrier_addr(5, 6'h20), 32'd0);

    $display("tb_back_regs: two sources on one counter in one cycle");
    @(negedge clk);
    evt_drop_hyp_s  = '{valid: 1'b1, carrier: 4'd9, amount: 8'd192};
    evt_drop_hyp_v  = '{valid: 1'b1, carrier: 4'd9, amount: 8'd1};
    evt_drop_cand_p = '{valid: 1'b1, carrier: 4'd9, amount: 8'd255};
    evt_drop_cand_c = '{valid: 1'b1, carrier: 4'd9, amount: 8'd255};
    @(negedge clk);
    evt_drop_hyp_s  = '0;
    evt_drop_hyp_v  = '0;
    evt_drop_cand_p = '0;
    evt_drop_cand_c = '0;
    expect_reg(carrier_addr(9, 6'h2c), 32'd193);
    expect_reg(carrier_addr(9, 6'h30), 32'd510);
    write_reg(carrier_addr(9, 6'h2c), 32'h0);
    write_reg(carrier_addr(9, 6'h30), 32'h0);

    $display("tb_back_regs: random events on every counter");
    for (int cycle = 0; cycle < 3000; cycle++) begin
      evt_t events[9];
      @(negedge clk);
      for (int i = 0; i < 9; i++) begin
        events[i] = '0;
        if ($urandom_range(0, 3) == 0) begin
          events[i] = '{
              valid: 1'b1,
              carrier: 4'($urandom_range(0, 15)),
              amount: 8'($urandom_range(0, 255))
          };
        end
      end
      evt_pti = events[0];
      evt_mdp = events[1];
      evt_reject = events[2];
      evt_drop_hyp_s = events[3];
      evt_drop_hyp_v = events[4];
      evt_drop_cand_p = events[5];
      evt_drop_cand_c = events[6];
      evt_discard = events[7];
      evt_overflow = events[8];
      for (int i = 0; i < 9; i++) begin
        int counter;
        counter = (i <= 2) ? i : (i <= 4) ? 3 : (i <= 6) ? 4 : i - 2;
        if (events[i].valid) begin
          expected[events[i].carrier][counter] += events[i].amount;
        end
      end
    end
    @(negedge clk);
    evt_pti = '0;
    evt_mdp = '0;
    evt_reject = '0;
    evt_drop_hyp_s = '0;
    evt_drop_hyp_v = '0;
    evt_drop_cand_p = '0;
    evt_drop_cand_c = '0;
    evt_discard = '0;
    evt_overflow = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int k = 0; k < 7; k++) begin
        expect_reg(carrier_addr(c, 6'(6'h20 + 4 * k)), 32'(expected[c][k]));
      end
    end
  endtask

  // Pending, apply, restart, refusals and the gateway code
  task automatic run_commit();
    logic [31:0] data;
    int waits;
    logic [31:0] new_cfg0;
    $display("tb_back_regs: one build pulse after reset");
    check_eq(build_pulses, 0, "no build pulse counted yet");
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    build_pulses = 0;
    rst_n = 1'b1;
    repeat (8) @(negedge clk);
    check_eq(build_pulses, 1, "build pulses after reset");

    $display("tb_back_regs: commit, pending, apply and restart");
    write_reg(REG_CTRL, 32'h1);
    repeat (2) @(negedge clk);
    for (int c = 0; c < NUM_CARRIERS; c++) check_eq(restart_pulses[c], 1, "restart on ENABLE set");
    new_cfg0 = make_cfg0(1, 2, 2, 1, 8, 2);
    write_reg(carrier_addr(2, 6'h00), new_cfg0);
    write_reg(carrier_addr(2, 6'h04), 32'h0150_4020);
    write_reg(carrier_addr(2, 6'h08), 32'h0064_2000);
    write_reg(carrier_addr(2, 6'h3c), 32'h0000_005a);
    commit(2, waits);
    check(waits > 1 && waits <= 65, $sformatf("COMMIT completes after the check (%0d)", waits));
    $display("tb_back_regs: COMMIT took %0d wait states", waits);
    expect_reg(carrier_addr(2, 6'h10), 32'h2);
    check(u_dut.pending_r[2], "commit pending");
    expect_reg(REG_ERROR, 32'h0);

    $display("tb_back_regs: writes while pending are refused, a second COMMIT is ignored");
    write_reg(carrier_addr(2, 6'h00), 32'h0, 1'b1);
    write_reg(carrier_addr(2, 6'h04), 32'h0, 1'b1);
    write_reg(carrier_addr(2, 6'h08), 32'h0, 1'b1);
    write_reg(carrier_addr(2, 6'h3c), 32'h0000_0011, 1'b1);
    expect_reg(carrier_addr(2, 6'h00), new_cfg0);
    expect_reg(carrier_addr(2, 6'h3c), 32'h0000_005a);
    commit(2, waits);
    check_eq(waits, 1, "ignored COMMIT takes one wait state");
    write_reg(carrier_addr(3, 6'h04), 32'h0050_3031);
    check(cfg[2].r == 5'd8 && !cfg[2].enable, "active configuration unchanged while pending");
    check_eq(cfg[2].xi_ver, 8'h30, "active XI_VER unchanged while pending");

    $display("tb_back_regs: apply at the ingress edge");
    @(negedge clk);
    commit_ready[2] = 1'b1;
    @(negedge clk);
    commit_ready[2] = 1'b0;
    check(restart[2], "restart in the cycle after the apply");
    check(cfg[2].enable && cfg[2].rate == RATE_5M12 && cfg[2].nw == NW_4096 && cfg[2].m == SEG_256,
          "new CFG0 in the restart cycle");
    check(
        cfg[2].nmd == 4'd2 && cfg[2].xi_cpre == 8'h20 && cfg[2].xi_cuw == 8'h40 &&
              cfg[2].agc_target == 8'h50 && cfg[2].agc_freeze,
        "new CFG1 in the restart cycle");
    check(cfg[2].agc_gain_init == 16'h2000 && cfg[2].window_offset == 12'd100,
          "new CFG2 in the restart cycle");
    check_eq(cfg[2].xi_ver, 8'h5a, "new CFG3 in the restart cycle");
    check(!restart[3] && !u_dut.pending_r[2], "only carrier 2 restarts, pending cleared");
    @(negedge clk);
    check(!restart[2], "restart is one cycle");
    expect_reg(carrier_addr(2, 6'h1c), new_cfg0);
    expect_reg(carrier_addr(2, 6'h10), 32'h0);

    $display("tb_back_regs: illegal fields set ERROR.CONFIG");
    for (int i = 0; i < 10; i++) begin
      logic [31:0] cfg0;
      logic [31:0] cfg1;
      logic [31:0] cfg2;
      logic [31:0] cfg3;
      cfg0 = make_cfg0(1, 2, 0, 1, 8, 1);
      cfg1 = 32'h0050_3030;
      cfg2 = 32'h0000_1000;
      cfg3 = 32'h0000_0030;
      unique case (i)
        0: cfg0 = make_cfg0(1, 3, 0, 1, 8, 1);
        1: cfg0 = make_cfg0(1, 2, 3, 1, 8, 1);
        2: cfg0 = make_cfg0(1, 2, 0, 3, 8, 1);
        3: cfg0 = make_cfg0(1, 2, 0, 1, 3, 1);
        4: cfg0 = make_cfg0(1, 2, 0, 1, 17, 1);
        5: cfg2 = 32'h0400_1000;
        6: cfg2 = 32'h0000_000f;
        7: cfg1 = 32'h0050_3000;
        8: cfg1 = 32'h0050_0030;
        default: cfg3 = 32'hffff_ff00;
      endcase
      write_reg(carrier_addr(6, 6'h00), cfg0);
      write_reg(carrier_addr(6, 6'h04), cfg1);
      write_reg(carrier_addr(6, 6'h08), cfg2);
      write_reg(carrier_addr(6, 6'h3c), cfg3);
      commit(6, waits);
      expect_reg(REG_ERROR, 32'h4);
      expect_reg(carrier_addr(6, 6'h10), 32'h0);
      expect_reg(carrier_addr(6, 6'h1c), make_cfg0(0, 0, 0, 0, 8, 1));
      write_reg(REG_ERROR, 32'h4);
    end
    write_reg(carrier_addr(6, 6'h08), 32'h03ff_0010);
    write_reg(carrier_addr(6, 6'h04), 32'h0000_0101);
    write_reg(carrier_addr(6, 6'h00), make_cfg0(1, 0, 0, 2, 4, 0));
    write_reg(carrier_addr(6, 6'h3c), 32'h0000_0001);
    commit(6, waits);
    expect_reg(REG_ERROR, 32'h0);
    expect_reg(carrier_addr(6, 6'h10), 32'h2);
    @(negedge clk);
    commit_ready[6] = 1'b1;
    @(negedge clk);
    commit_ready[6] = 1'b0;
    check_eq(cfg[6].xi_ver, 8'h01, "smallest legal XI_VER admitted and applied");
    repeat (2) @(negedge clk);

    $display("tb_back_regs: GOLD_CODE restarts every carrier and builds the table");
    for (int c = 0; c < NUM_CARRIERS; c++) restart_pulses[c] = 0;
    build_pulses = 0;
    write_reg(REG_GOLD_CODE, 32'h0777);
    repeat (2) @(negedge clk);
    for (int c = 0; c < NUM_CARRIERS; c++) check_eq(restart_pulses[c], 1, "restart on GOLD_CODE");
    check_eq(build_pulses, 1, "build pulse on GOLD_CODE");
    check_eq(glb.gold_code, 13'h0777, "gateway code");

    $display("tb_back_regs: a commit ready in a restart cycle waits for the next");
    write_reg(carrier_addr(6, 6'h3c), 32'h0000_0002);
    commit(6, waits);
    expect_reg(carrier_addr(6, 6'h10), 32'h2);
    fork
      write_reg(REG_GOLD_CODE, 32'h0777);
      begin
        do @(negedge clk); while (!restart[6]);
        commit_ready[6] = 1'b1;
        @(negedge clk);
        check(u_dut.pending_r[6] && !restart[6], "no apply in the restart cycle");
        check_eq(cfg[6].xi_ver, 8'h01, "old XI_VER after the restart cycle");
        @(negedge clk);
        commit_ready[6] = 1'b0;
        check(!u_dut.pending_r[6] && restart[6], "apply in the cycle after the restart");
        check_eq(cfg[6].xi_ver, 8'h02, "new XI_VER after the apply");
      end
    join
    @(negedge clk);
    check(!restart[6], "restart after the apply is one cycle");

    $display("tb_back_regs: CTRL.ENABLE changes restart every carrier");
    for (int c = 0; c < NUM_CARRIERS; c++) restart_pulses[c] = 0;
    write_reg(REG_CTRL, 32'h3);
    repeat (2) @(negedge clk);
    for (int c = 0; c < NUM_CARRIERS; c++)
      check_eq(restart_pulses[c], 0, "no restart, same ENABLE");
    write_reg(REG_CTRL, 32'h0);
    repeat (2) @(negedge clk);
    for (int c = 0; c < NUM_CARRIERS; c++)
      check_eq(restart_pulses[c], 1, "restart on ENABLE clear");
    check(!cfg[2].enable, "carrier enables follow CTRL.ENABLE");
    expect_reg(carrier_addr(2, 6'h1c), new_cfg0);

    $display("tb_back_regs: a commit that disables a carrier is always admitted");
    write_reg(carrier_addr(2, 6'h00), make_cfg0(0, 2, 2, 0, 8, 1));
    commit(2, waits);
    expect_reg(carrier_addr(2, 6'h10), 32'h2);

    $display("tb_back_regs: reset in the middle of a commit check");
    write_reg(carrier_addr(8, 6'h00), make_cfg0(1, 1, 1, 1, 6, 1));
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = carrier_addr(8, REG_C_COMMIT);
    pwdata = 32'd1;
    pstrb = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    repeat (6) @(negedge clk);
    check(!pready, "commit check still running");
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(!pready && !u_dut.pending_r[8], "nothing completes in reset");
    end
    rst_n = 1'b1;
    repeat (40) @(negedge clk);
    check(!pready && !u_dut.pending_r[8], "the interrupted commit does not complete");
    expect_reg(carrier_addr(8, 6'h10), 32'h0);
    expect_reg(carrier_addr(8, 6'h00), make_cfg0(0, 0, 0, 0, 8, 1));
    expect_reg(REG_ERROR, 32'h0);
  endtask

  // NEARFAR word of CFG3, written from the register map: [27:16] NEARFAR and [7:0] XI_VER
  function automatic logic [31:0] make_cfg3(int nearfar, int xi_ver);
    return ((32'(nearfar) & 32'hfff) << 16) | (32'(xi_ver) & 32'hff);
  endfunction

  // Check the NEARFAR in force on every carrier
  function automatic void check_nearfar(int expected[NUM_CARRIERS], string what);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      check_eq(cfg[c].nearfar, expected[c], $sformatf("%s, carrier %0d", what, c));
    end
  endfunction

  // NEARFAR shadow, commit and read-back
  task automatic run_nearfar();
    int in_force[NUM_CARRIERS];
    int waits;
    int values[5] = '{0, 1, 12'h800, 12'hfff, 12'h5a3};

    $display("tb_back_regs: NEARFAR reads 0 and is 0 in force after reset");
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      in_force[c] = 0;
      expect_reg(carrier_addr(c, REG_C_CFG3), make_cfg3(0, 8'h30));
    end
    check_nearfar(in_force, "NEARFAR at reset");

    $display("tb_back_regs: a NEARFAR write stays in the shadow");
    write_reg(carrier_addr(5, REG_C_CFG3), make_cfg3(12'habc, 8'h30));
    expect_reg(carrier_addr(5, REG_C_CFG3), make_cfg3(12'habc, 8'h30));
    write_reg(carrier_addr(9, REG_C_CFG3), 32'hffff_ff44);
    expect_reg(carrier_addr(9, REG_C_CFG3), 32'h0fff_0044);
    repeat (4) @(negedge clk);
    check_nearfar(in_force, "NEARFAR before any commit");

    $display("tb_back_regs: NEARFAR stays out of force while the commit is pending");
    commit(5, waits);
    expect_reg(carrier_addr(5, REG_C_STATUS), 32'h2);
    write_reg(carrier_addr(5, REG_C_CFG3), make_cfg3(12'h123, 8'h30), 1'b1);
    expect_reg(carrier_addr(5, REG_C_CFG3), make_cfg3(12'habc, 8'h30));
    repeat (20) @(negedge clk);
    check_nearfar(in_force, "NEARFAR while the commit is pending");

    $display("tb_back_regs: NEARFAR takes effect with the commit's restart");
    @(negedge clk);
    commit_ready[5] = 1'b1;
    @(negedge clk);
    commit_ready[5] = 1'b0;
    check(restart[5], "restart of carrier 5 with its commit");
    in_force[5] = 12'habc;
    check_nearfar(in_force, "NEARFAR in the restart cycle");
    check_eq(cfg[5].xi_ver, 8'h30, "XI_VER beside NEARFAR");
    expect_reg(carrier_addr(5, REG_C_CFG3), make_cfg3(12'habc, 8'h30));
    expect_reg(carrier_addr(5, REG_C_STATUS), 32'h0);

    $display("tb_back_regs: every NEARFAR value is legal");
    foreach (values[i]) begin
      write_reg(carrier_addr(9, REG_C_CFG3), make_cfg3(values[i], 8'h21));
      commit(9, waits);
      expect_reg(REG_ERROR, 32'h0);
      expect_reg(carrier_addr(9, REG_C_STATUS), 32'h2);
      check_nearfar(in_force, $sformatf("NEARFAR 0x%03h pending", values[i]));
      @(negedge clk);
      commit_ready[9] = 1'b1;
      @(negedge clk);
      commit_ready[9] = 1'b0;
      in_force[9] = values[i];
      check_nearfar(in_force, $sformatf("NEARFAR 0x%03h applied", values[i]));
      expect_reg(carrier_addr(9, REG_C_CFG3), make_cfg3(values[i], 8'h21));
    end

    $display("tb_back_regs: a refused commit leaves NEARFAR in force");
    write_reg(carrier_addr(5, REG_C_CFG3), make_cfg3(12'h777, 8'h00));
    commit(5, waits);
    expect_reg(REG_ERROR, 32'h4);
    write_reg(REG_ERROR, 32'h4);
    repeat (4) @(negedge clk);
    check_nearfar(in_force, "NEARFAR after a refused commit");
    expect_reg(carrier_addr(5, REG_C_CFG3), make_cfg3(12'h777, 8'h00));

    $display("tb_back_regs: reset returns NEARFAR to 0 in the shadow and in force");
    reset_dut();
    for (int c = 0; c < NUM_CARRIERS; c++) in_force[c] = 0;
    check_nearfar(in_force, "NEARFAR after a reset");
    expect_reg(carrier_addr(5, REG_C_CFG3), make_cfg3(0, 8'h30));
    expect_reg(carrier_addr(9, REG_C_CFG3), make_cfg3(0, 8'h30));
  endtask

  // Design-review configurations and random ones against the formula
  task automatic run_admission(input bit limit_case);
    bit admitted;
    for (int c = 0; c < NUM_CARRIERS; c++) model_active[c] = '{0, 0, 0, 0, 0};
    if (!limit_case) begin
      $display(
          "tb_back_regs: 15 carriers 5.12 Mcps N_W 1024 M 256 and one 1.28 Mcps N_W 4096 M 128");
      for (int c = 0; c < 15; c++) begin
        configure(c, 1, 2, 0, 1, admitted);
        check(admitted, $sformatf("carrier %0d admitted", c));
      end
      configure(15, 1, 0, 2, 0, admitted);
      check(admitted, "slow carrier admitted");

      reset_dut();
      for (int c = 0; c < NUM_CARRIERS; c++) model_active[c] = '{0, 0, 0, 0, 0};
      $display("tb_back_regs: 11 at N_W 1024 M 128, one at N_W 4096 M 128, one 1.28 Mcps M 256");
      for (int c = 0; c < 11; c++) begin
        configure(c, 1, 2, 0, 0, admitted);
        check(admitted, $sformatf("carrier %0d admitted", c));
      end
      configure(11, 1, 2, 2, 0, admitted);
      check(admitted, "carrier 11 admitted");
      configure(12, 1, 0, 2, 1, admitted);
      check(!admitted, "carrier 12 refused");
      check(!cfg[12].enable, "refused carrier keeps its old configuration");

      reset_dut();
      for (int c = 0; c < NUM_CARRIERS; c++) model_active[c] = '{0, 0, 0, 0, 0};
      $display("tb_back_regs: 400 random commits against the formula");
      write_reg(REG_CTRL, 32'h1);
      for (int n = 0; n < 400; n++) begin
        configure($urandom_range(0, 15), $urandom_range(0, 3) != 0, $urandom_range(0, 2),
                  $urandom_range(0, 2), $urandom_range(0, 2), admitted);
      end

      $display("tb_back_regs: 200 random commits at random CAPACITY values");
      for (int n = 0; n < 200; n++) begin
        if (n % 20 == 0) begin
          model_capacity = (n % 100 == 0) ? $urandom_range(1, 65535) : $urandom_range(150, 800);
          write_reg(REG_CAPACITY, 32'(model_capacity));
        end
        configure($urandom_range(0, 15), $urandom_range(0, 3) != 0, $urandom_range(0, 2),
                  $urandom_range(0, 2), $urandom_range(0, 2), admitted);
      end
      model_capacity = 332;
      write_reg(REG_CAPACITY, 32'(model_capacity));
    end else begin
      $display("tb_back_regs: 13 carriers 5.12 Mcps N_W 4096 M 128 admitted, the 14th refused");
      for (int c = 0; c < 13; c++) begin
        configure(c, 1, 2, 2, 0, admitted);
        check(admitted, $sformatf("carrier %0d admitted", c));
      end
      $display(
          "tb_back_regs: the formula gives 13 x %0d << 6 = %0d and 14 x %0d << 6 = %0d against %0d",
          6 * (4096 + ADMIT_PASS_EXTRA), 13 * (6 * (4096 + ADMIT_PASS_EXTRA) << 6),
          6 * (4096 + ADMIT_PASS_EXTRA), 14 * (6 * (4096 + ADMIT_PASS_EXTRA) << 6), LIMIT);
      configure(13, 1, 2, 2, 0, admitted);
      check(!admitted, "the 14th carrier at 5.12 Mcps N_W 4096 M 128 refused");
      check(!cfg[13].enable, "refused carrier keeps its old configuration");
    end
  endtask

  // Ingress stand-in for the pair tests: a carrier runs from a restart that enables it, and a
  // commit may apply while it is stopped or at a beat flagged as its slot boundary
  bit pair_mode;
  bit boundary  [NUM_CARRIERS];

  always @(posedge clk) begin
    if (pair_mode) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (!rst_n) carrier_active[c] <= 1'b0;
        else if (restart[c]) carrier_active[c] <= cfg[c].enable;
      end
    end
  end

  always @(*) begin
    if (pair_mode) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        commit_ready[c] = !carrier_active[c] || (beat[c] && boundary[c]);
      end
    end
  end

  // One beat of a carrier in the ingress counting stage; returns whether the carrier restarts in
  // the next cycle
  task automatic beat_pulse(input int carrier, input bit at_boundary, output bit restarted);
    @(negedge clk);
    beat[carrier] = 1'b1;
    boundary[carrier] = at_boundary;
    @(negedge clk);
    beat[carrier] = 1'b0;
    boundary[carrier] = 1'b0;
    restarted = restart[carrier];
  endtask

  task automatic expect_beat_restart(input int carrier, input bit at_boundary, input bit expected,
                                     input string what);
    bit restarted;
    beat_pulse(carrier, at_boundary, restarted);
    check_eq(restarted, expected, $sformatf(
             "%s: restart of carrier %0d after its beat", what, carrier));
  endtask

  function automatic logic [31:0] pair_cfg0(bit enable, int r);
    return make_cfg0(enable, 2, 0, 1, r, 1) | (32'd1 << CFG0_PAIR);
  endfunction

  // Commit, expecting it admitted (STATUS.PENDING or applied) or refused as illegal
  task automatic commit_expect(input int carrier, input bit refused, input string what);
    int waits;
    logic [31:0] error;
    commit(carrier, waits);
    read_reg(REG_ERROR, error);
    check_eq(error & 32'h7, refused ? 32'h4 : 32'h0, $sformatf("%s: ERROR after the commit", what));
    if (error != 0) write_reg(REG_ERROR, error);
  endtask

  task automatic expect_pending(input int carrier, input bit expected, input string what);
    logic [31:0] status;
    read_reg(carrier_addr(carrier, REG_C_STATUS), status);
    check_eq(status[CSTATUS_PENDING], expected, $sformatf(
             "%s: STATUS.PENDING of carrier %0d", what, carrier));
  endtask

  // PAIR bit, refusals, restarts at the pair's beats, reads of a secondary and PAIR_ORDER
  task automatic run_pair();
    logic [31:0] data;
    logic [31:0] primary_cfg0;
    int pulses_before[NUM_CARRIERS];
    bit restarted;
    pair_mode = 1'b1;

    $display("tb_back_regs: PAIR_ORDER in the first cycle after a reset");
    pair_evt = '{valid: 1'b1, pair: 3'd3};
    @(negedge clk);
    pair_evt = '0;
    expect_reg(12'h06c, 32'd1);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h06c;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready && !pslverr, "PAIR_ORDER3 read after reset completes");
    check_eq(prdata, 32'h0, "PAIR_ORDER3 in the first access after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    for (int k = 0; k < NUM_PAIRS; k++) expect_reg(12'(12'h060 + 4 * k), 32'h0);
    expect_reg(REG_ERROR, 32'h0);
    expect_reg(REG_VERSION, 32'h0001_0100);

    $display("tb_back_regs: PAIR is shadowed and reads back");
    write_reg(carrier_addr(2, REG_C_CFG1), 32'h0150_3030);
    write_reg(carrier_addr(2, REG_C_CFG0), pair_cfg0(1, 8));
    expect_reg(carrier_addr(2, REG_C_CFG0), pair_cfg0(1, 8));
    expect_reg(carrier_addr(2, REG_C_ACTIVE_CFG0), 32'h0000_1400);
    check(!cfg[2].pair, "PAIR not in force before the commit");

    $display("tb_back_regs: PAIR on an odd carrier is refused");
    write_reg(carrier_addr(3, REG_C_CFG0), pair_cfg0(1, 6));
    expect_reg(carrier_addr(3, REG_C_CFG0), pair_cfg0(1, 6));
    commit_expect(3, 1'b1, "PAIR on carrier 3");
    expect_pending(3, 0, "PAIR on carrier 3");
    expect_reg(carrier_addr(3, REG_C_ACTIVE_CFG0), 32'h0000_1400);
    write_reg(carrier_addr(3, REG_C_CFG0), make_cfg0(1, 1, 1, 1, 6, 2));

    $display(
        "tb_back_regs: with CTRL.ENABLE clear a pairing commit restarts both carriers at once");
    for (int c = 0; c < NUM_CARRIERS; c++) pulses_before[c] = restart_pulses[c];
    commit_expect(2, 1'b0, "pairing commit with CTRL.ENABLE clear");
    check_eq(restart_pulses[2] - pulses_before[2], 1, "one restart of carrier 2");
    check_eq(restart_pulses[3] - pulses_before[3], 1, "one restart of carrier 3");
    primary_cfg0 = pair_cfg0(1, 8);
    expect_reg(carrier_addr(2, REG_C_ACTIVE_CFG0), primary_cfg0);
    expect_reg(carrier_addr(3, REG_C_ACTIVE_CFG0), primary_cfg0);
    expect_reg(carrier_addr(3, REG_C_CFG0), make_cfg0(1, 1, 1, 1, 6, 2));
    check(cfg[3] == cfg[2] && cfg[3].pair && is_secondary(4'd3, cfg[3]),
          "secondary configuration follows the primary");
    check(!cfg[2].enable && !cfg[3].enable, "pair not enabled with CTRL.ENABLE clear");

    $display("tb_back_regs: every commit of a paired secondary is refused");
    commit_expect(3, 1'b1, "commit of the secondary");
    write_reg(carrier_addr(3, REG_C_CFG0), make_cfg0(0, 0, 0, 0, 8, 1));
    commit_expect(3, 1'b1, "disabling commit of the secondary");
    expect_pending(3, 0, "secondary");
    expect_reg(carrier_addr(3, REG_C_ACTIVE_CFG0), primary_cfg0);

    $display("tb_back_regs: reads of a paired secondary");
    thr[3]  = '{valid: 1'b1, noise: 32'h0000_7777, cpre: 32'd0, cuw: 32'd0, ver: 32'd0};
    thr[2]  = '{valid: 1'b1, noise: 32'h0000_5555, cpre: 32'd0, cuw: 32'd0, ver: 32'd0};
    gain[3] = 16'h1234;
    expect_reg(carrier_addr(3, REG_C_NOISE), 32'h0);
    expect_reg(carrier_addr(3, REG_C_STATUS), 32'h0);
    expect_reg(carrier_addr(3, REG_C_GAIN), 32'h1234);
    expect_reg(carrier_addr(2, REG_C_NOISE), 32'h5555);

    $display("tb_back_regs: CTRL.ENABLE set restarts the pair at its beats");
    for (int c = 0; c < NUM_CARRIERS; c++) pulses_before[c] = restart_pulses[c];
    write_reg(REG_CTRL, 32'h1);
    repeat (3) @(negedge clk);
    check_eq(restart_pulses[2] - pulses_before[2], 0, "primary waits for its beat");
    check_eq(restart_pulses[3] - pulses_before[3], 0, "secondary waits for the primary");
    check_eq(restart_pulses[4] - pulses_before[4], 1, "a single carrier restarts at once");
    check(!cfg[2].enable && !cfg[3].enable, "pair not enabled before its restart");
    expect_beat_restart(3, 0, 0, "secondary beat before the primary's");
    beat_pulse(2, 0, restarted);
    check(restarted && cfg[2].enable && !cfg[3].enable, "primary restarts enabled after its beat");
    expect_reg(carrier_addr(3, REG_C_STATUS), 32'h0);
    expect_beat_restart(3, 0, 1, "secondary beat after the primary's");
    check(cfg[3].enable && cfg[3] == cfg[2], "secondary restarts enabled after its beat");
    expect_reg(carrier_addr(3, REG_C_STATUS), 32'h1);
    expect_beat_restart(3, 0, 0, "second secondary beat");

    $display("tb_back_regs: a pairing commit refused while the secondary's commit is pending");
    for (int round = 0; round < 4; round++) begin
      bit disabling;
      bit secondary_first;
      string what;
      disabling = round[0];
      secondary_first = round[1];
      what = $sformatf(
          "%s secondary commit, %s boundary first",
          disabling ? "disabling" : "changing",
          secondary_first ? "secondary" : "primary"
      );
      // Carriers 4 and 5 run alone
      write_reg(carrier_addr(4, REG_C_CFG0), make_cfg0(1, 2, 0, 1, 8, 1));
      write_reg(carrier_addr(5, REG_C_CFG0), make_cfg0(1, 2, 0, 1, 8, 1));
      commit_expect(4, 1'b0, what);
      commit_expect(5, 1'b0, what);
      if (u_dut.pending_r[4]) expect_beat_restart(4, 1, 1, what);
      if (u_dut.pending_r[5]) expect_beat_restart(5, 1, 1, what);
      check(carrier_active[4] && carrier_active[5], {what, ": carriers 4 and 5 run"});

      write_reg(carrier_addr(5, REG_C_CFG0), disabling ? make_cfg0(0, 2, 0, 1, 8, 1) : make_cfg0(
                1, 1, 1, 1, 9, 1));
      commit_expect(5, 1'b0, {what, ": secondary commit"});
      expect_pending(5, 1, what);
      write_reg(carrier_addr(4, REG_C_CFG0), pair_cfg0(1, 8));
      commit_expect(4, 1'b1, {what, ": pairing commit while the secondary's is pending"});
      expect_pending(4, 0, what);
      if (secondary_first) begin
        expect_beat_restart(5, 1, 1, {what, ": secondary boundary"});
        expect_beat_restart(4, 1, 0, {what, ": primary boundary with nothing pending"});
      end else begin
        expect_beat_restart(4, 1, 0, {what, ": primary boundary with nothing pending"});
        expect_beat_restart(5, 1, 1, {what, ": secondary boundary"});
      end
      check(!cfg[4].pair && !cfg[5].pair, {what, ": no pair formed"});
      expect_pending(5, 0, what);

      // Once the secondary's commit has taken effect the pairing commit is admitted
      commit_expect(4, 1'b0, {what, ": pairing commit after the secondary's boundary"});
      expect_pending(4, 1, what);
      write_reg(carrier_addr(5, REG_C_CFG0), make_cfg0(1, 2, 0, 1, 5, 1));
      commit_expect(5, 1'b1, {what, ": secondary commit while the pairing commit is pending"});
      expect_beat_restart(5, 1, 0, {what, ": secondary boundary with nothing pending"});
      expect_beat_restart(4, 0, 0, {what, ": primary beat off the boundary"});
      expect_beat_restart(4, 1, 1, {what, ": primary boundary"});
      check(cfg[4].pair && !cfg[5].pair, {what, ": secondary waits for its beat"});
      commit_expect(5, 1'b1, {what, ": secondary commit between the restarts"});
      expect_beat_restart(5, 0, 1, {what, ": secondary restart beat"});
      check(cfg[5] == cfg[4] && cfg[5].enable, {what, ": pair formed"});

      // Unpair, the secondary reading PAIR until its own restart
      write_reg(carrier_addr(4, REG_C_CFG0), make_cfg0(1, 2, 0, 1, 8, 1));
      commit_expect(4, 1'b0, {what, ": unpairing commit"});
      expect_beat_restart(4, 1, 1, {what, ": unpairing boundary"});
      check(!cfg[4].pair && cfg[5].pair, {what, ": secondary still paired"});
      expect_reg(carrier_addr(5, REG_C_ACTIVE_CFG0), pair_cfg0(1, 8));
      commit_expect(5, 1'b1, {what, ": secondary commit between the unpairing restarts"});
      expect_beat_restart(5, 0, 1, {what, ": secondary unpairing beat"});
      expect_reg(carrier_addr(5, REG_C_ACTIVE_CFG0), 32'h0000_1400);
      check(!cfg[5].enable && !cfg[5].pair, {what, ": secondary disabled after the pair"});
      expect_reg(carrier_addr(5, REG_C_CFG0), make_cfg0(1, 2, 0, 1, 5, 1));
    end

    $display("tb_back_regs: a code write keeps a pending commit of the pair pending");
    for (int round = 0; round < 2; round++) begin
      string what;
      what = round == 0 ? "code restart off the boundary" : "code restart at the boundary";
      write_reg(carrier_addr(2, REG_C_CFG0), pair_cfg0(1, 9 + round));
      commit_expect(2, 1'b0, what);
      write_reg(REG_GOLD_CODE, 32'h0055);
      expect_beat_restart(3, 0, 0, {what, ": secondary beat before the restart beat"});
      expect_beat_restart(2, round == 1, 1, what);
      expect_pending(2, 1, what);
      check_eq(cfg[2].r, 8 + round, {what, ": old configuration kept"});
      expect_beat_restart(3, 0, 1, {what, ": secondary"});
      expect_beat_restart(2, 1, 1, {what, ": commit at the next boundary"});
      check_eq(cfg[2].r, 9 + round, {what, ": new configuration"});
      expect_pending(2, 0, what);
      expect_beat_restart(3, 0, 1, {what, ": secondary after the commit"});
      check(cfg[3] == cfg[2], {what, ": secondary follows"});
    end

    $display("tb_back_regs: a cause while the secondary waits gives a second restart");
    for (int c = 0; c < NUM_CARRIERS; c++) pulses_before[c] = restart_pulses[c];
    write_reg(REG_GOLD_CODE, 32'h0056);
    expect_beat_restart(2, 0, 1, "first code restart");
    write_reg(REG_GOLD_CODE, 32'h0057);
    expect_beat_restart(2, 0, 1, "second code restart");
    expect_beat_restart(3, 0, 1, "secondary after both");
    check_eq(restart_pulses[3] - pulses_before[3], 1, "one restart of the secondary");

    $display("tb_back_regs: causes that wait together give one restart");
    write_reg(REG_CTRL, 32'h0);
    write_reg(carrier_addr(2, REG_C_CFG0), pair_cfg0(0, 8));
    commit_expect(2, 1'b0, "disable the pair");
    write_reg(REG_CTRL, 32'h1);
    write_reg(carrier_addr(2, REG_C_CFG0), pair_cfg0(1, 8));
    commit_expect(2, 1'b0, "enable the disabled pair");
    write_reg(REG_GOLD_CODE, 32'h0058);
    expect_pending(2, 1, "commit of a disabled pair waits for a beat");
    for (int c = 0; c < NUM_CARRIERS; c++) pulses_before[c] = restart_pulses[c];
    expect_beat_restart(2, 0, 1, "one restart for three causes");
    expect_beat_restart(2, 0, 0, "no second restart");
    check_eq(restart_pulses[2] - pulses_before[2], 1, "one restart of the primary");
    expect_pending(2, 0, "commit taken at the restart beat");
    check(cfg[2].enable, "pair enabled");

    $display("tb_back_regs: clearing CTRL.ENABLE stops both and releases the secondary");
    for (int c = 0; c < NUM_CARRIERS; c++) pulses_before[c] = restart_pulses[c];
    write_reg(REG_CTRL, 32'h0);
    repeat (2) @(negedge clk);
    check_eq(restart_pulses[2] - pulses_before[2], 1, "primary stops");
    check_eq(restart_pulses[3] - pulses_before[3], 1, "secondary released with the stop");
    check(cfg[3] == cfg[2] && !cfg[2].enable, "secondary takes the pair at the stop");
    expect_beat_restart(3, 0, 0, "no restart left waiting");

    $display("tb_back_regs: PAIR_ORDER counters and ERROR.PAIR_ORDER");
    for (int k = 0; k < NUM_PAIRS; k++) begin
      for (int n = 0; n <= k; n++) begin
        @(negedge clk);
        pair_evt = '{valid: 1'b1, pair: 3'(k)};
        @(negedge clk);
        pair_evt = '0;
      end
    end
    for (int k = 0; k < NUM_PAIRS; k++) expect_reg(12'(12'h060 + 4 * k), 32'(k + 1));
    expect_reg(REG_ERROR, 32'h8);
    expect_reg(REG_INT_STATUS, 32'h4);
    write_reg(12'h064, 32'h1234_5678);
    expect_reg(12'h064, 32'h0);
    fork
      write_reg(12'h068, 32'h0);
      begin
        wait (complete_hook);
        pair_evt = '{valid: 1'b1, pair: 3'd2};
        @(negedge clk);
        pair_evt = '0;
      end
    join
    expect_reg(12'h068, 32'd1);
    fork
      write_reg(REG_ERROR, 32'h8);
      begin
        wait (complete_hook);
        pair_evt = '{valid: 1'b1, pair: 3'd7};
        @(negedge clk);
        pair_evt = '0;
      end
    join
    expect_reg(REG_ERROR, 32'h8);
    write_reg(REG_ERROR, 32'h8);
    expect_reg(REG_ERROR, 32'h0);
    expect_reg(12'h07c, 32'd9);

    $display("tb_back_regs: PAIR_ORDER wraps");
    @(negedge clk);
    force u_dut.u_counters.pair_count_r[4] = 32'hffff_fffe;
    @(negedge clk);
    release u_dut.u_counters.pair_count_r[4];
    for (int n = 0; n < 3; n++) begin
      pair_evt = '{valid: 1'b1, pair: 3'd4};
      @(negedge clk);
      pair_evt = '0;
    end
    expect_reg(12'h070, 32'd1);
    pair_mode = 1'b0;
  endtask

  // Commit a single or pairing configuration with CTRL.ENABLE clear, so that it applies at once
  task automatic configure_pair(input int carrier, input bit enable, input bit pair, input int rate,
                                input int nw, input int m, output bit admitted);
    int waits;
    logic [31:0] error;
    logic [31:0] cfg0;
    admit_cfg_t next[NUM_CARRIERS];
    bit refused;
    bit expected;
    next = model_active;
    next[carrier] = '{enable, rate, nw, m, pair};
    refused = (carrier % 2 == 1) && model_active[carrier-1].pair;
    if (carrier % 2 == 0 && !pair && model_active[carrier].pair) next[carrier+1].enable = 1'b0;
    expected = !refused && (!enable || model_admits(next, model_capacity));
    cfg0 = make_cfg0(enable, rate, nw, m, 8, 1) | (32'(pair) << CFG0_PAIR);
    write_reg(carrier_addr(carrier, REG_C_CFG0), cfg0);
    commit(carrier, waits);
    read_reg(REG_ERROR, error);
    admitted = (error == 0);
    check_eq(error[ERROR_CONFIG], refused, $sformatf("ERROR.CONFIG of carrier %0d", carrier));
    check_eq(admitted, expected, $sformatf(
             "admission of carrier %0d (pair %0d) against the model", carrier, pair));
    if (error != 0) write_reg(REG_ERROR, error);
    if (admitted) begin
      model_active = next;
      if (carrier % 2 == 0 && (pair || model_active[carrier].pair)) begin
        model_active[carrier+1] = '{0, 0, 0, 0, 0};
      end
      expect_reg(carrier_addr(carrier, REG_C_ACTIVE_CFG0), cfg0);
    end
  endtask

  // Admission of pairs against the formula, pairs counted once with Q doubled
  task automatic run_pair_admission();
    bit admitted;
    int pairs_admitted = 0;
    int refusals = 0;
    pair_mode = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) model_active[c] = '{0, 0, 0, 0, 0};
    $display("tb_back_regs: eight pairs at 5.12 Mcps N_W 4096 M 256 R 8");
    for (int k = 0; k < NUM_PAIRS; k++) begin
      configure_pair(2 * k, 1, 1, 2, 2, 1, admitted);
      check(admitted, $sformatf("pair %0d admitted", k));
    end
    $display("tb_back_regs: 300 random commits with pairs against the formula");
    for (int n = 0; n < 300; n++) begin
      int c;
      bit pair;
      c = $urandom_range(0, 15);
      pair = (c % 2 == 0) && $urandom_range(0, 1);
      configure_pair(c, $urandom_range(0, 3) != 0, pair, $urandom_range(0, 2), $urandom_range(0, 2),
                     $urandom_range(0, 2), admitted);
      if (pair && admitted) pairs_admitted++;
      if (!admitted) refusals++;
    end
    $display("tb_back_regs: %0d pairing commits admitted, %0d commits refused", pairs_admitted,
             refusals);
    check(pairs_admitted > 20 && refusals > 20, "random commits admit pairs and refuse some");
    pair_mode = 1'b0;
  endtask

  // Ring registers as software last wrote them
  logic [31:0] ring_lo;
  logic [31:0] ring_hi;
  logic [31:0] ring_size;

  function automatic logic [39:0] ring_base_of(logic [31:0] lo, logic [31:0] hi);
    return {hi[7:0], lo[31:5], 5'd0};
  endfunction

  // Read the ring back and check the copy the DMA follows
  task automatic expect_ring(string what);
    logic [31:0] data;
    read_reg(REG_RING_BASE_LO, data);
    check_eq(data, {ring_lo[31:5], 5'd0}, {what, ": RING_BASE_LO"});
    read_reg(REG_RING_BASE_HI, data);
    check_eq(data, {24'd0, ring_hi[7:0]}, {what, ": RING_BASE_HI"});
    read_reg(REG_RING_SIZE, data);
    check_eq(data, {16'd0, ring_size[15:0]}, {what, ": RING_SIZE"});
    check_eq(glb.ring_base, ring_base_of(ring_lo, ring_hi), {what, ": ring base in force"});
    check_eq(glb.ring_size, ring_size[15:0], {what, ": ring size in force"});
  endtask

  // Write one ring register, with BUSY set to busy_access from the first access cycle, and check
  // that a refused write leaves the ring in force unchanged in every cycle
  task automatic ring_write(input logic [11:0] addr, input logic [31:0] data, input bit busy_access,
                            input bit refused, input string what);
    logic [31:0] rdata;
    logic [39:0] base_before;
    logic [15:0] size_before;
    bit err;
    bit watching;
    int waits;
    base_before = glb.ring_base;
    size_before = glb.ring_size;
    watching = 1'b1;
    fork
      begin
        apb(1'b1, addr, data, 4'hf, rdata, err, waits);
        watching = 1'b0;
      end
      begin
        wait (psel && penable);
        dma_status.busy = busy_access;
      end
      begin
        while (watching) begin
          @(negedge clk);
          if (refused) begin
            check(glb.ring_base == base_before && glb.ring_size == size_before, {
                  what, ": ring in force unchanged during the refused write"});
          end
        end
      end
    join
    check_eq(err, refused, {what, ": PSLVERR"});
    check_eq(waits, 1, {what, ": wait states"});
    if (!refused) begin
      if (addr == REG_RING_BASE_LO) ring_lo = data;
      if (addr == REG_RING_BASE_HI) ring_hi = data;
      if (addr == REG_RING_SIZE) ring_size = data;
    end
    expect_ring(what);
  endtask

  // Write all three ring registers with new values
  task automatic ring_writes(input int round, input bit busy_setup, input bit busy_access,
                             input bit refused, input string what);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] size;
    lo   = 32'h0004_0000 * (round + 1) + 32'h0000_1fe0 + 32'h1f;
    hi   = 32'h0000_0010 + 32'(round);
    size = 32'd24 + 32'(round);
    @(negedge clk);
    dma_status.busy = busy_setup;
    ring_write(REG_RING_BASE_LO, lo, busy_access, refused, {what, ", RING_BASE_LO"});
    dma_status.busy = busy_setup;
    ring_write(REG_RING_BASE_HI, hi, busy_access, refused, {what, ", RING_BASE_HI"});
    dma_status.busy = busy_setup;
    ring_write(REG_RING_SIZE, size, busy_access, refused, {what, ", RING_SIZE"});
  endtask

  // RING_BASE_LO, RING_BASE_HI and RING_SIZE refused while DMA_ENABLE or BUSY is set
  task automatic run_ring_lock();
    logic [31:0] data;
    ring_lo = 32'h0;
    ring_hi = 32'h0;
    ring_size = 32'd16;
    dma_status.wr_index = 16'd5;
    write_reg(REG_RING_RD, 32'd3);

    $display("tb_back_regs: ring writes accepted with DMA_ENABLE and BUSY clear");
    ring_writes(0, 1'b0, 1'b0, 1'b0, "idle");

    $display("tb_back_regs: ring writes refused while BUSY");
    ring_writes(1, 1'b1, 1'b1, 1'b1, "BUSY");

    $display("tb_back_regs: ring writes refused while DMA_ENABLE is set");
    write_reg(REG_CTRL, 32'h2);
    ring_writes(2, 1'b0, 1'b0, 1'b1, "DMA_ENABLE");

    $display("tb_back_regs: ring writes refused while DMA_ENABLE and BUSY are set");
    ring_writes(3, 1'b1, 1'b1, 1'b1, "DMA_ENABLE and BUSY");

    $display("tb_back_regs: RING_RD and COAL_COUNT stay writable while DMA_ENABLE and BUSY");
    dma_status.busy = 1'b1;
    write_reg(REG_RING_RD, 32'd7);
    expect_reg(REG_RING_RD, 32'd7);
    check_eq(glb.ring_rd, 16'd7, "RING_RD in force while the ring is held");
    write_reg(REG_COAL_COUNT, 32'd3);
    expect_reg(REG_COAL_COUNT, 32'd3);

    $display("tb_back_regs: DMA_ENABLE clear, BUSY held while the last responses return");
    write_reg(REG_CTRL, 32'h0);
    ring_writes(4, 1'b1, 1'b1, 1'b1, "BUSY after DMA_ENABLE clears");

    $display("tb_back_regs: a ring write in the first cycle that BUSY is low is accepted");
    ring_writes(5, 1'b1, 1'b0, 1'b0, "first cycle of BUSY low");

    $display("tb_back_regs: a ring write in the first cycle that BUSY is high is refused");
    ring_writes(6, 1'b0, 1'b1, 1'b1, "first cycle of BUSY high");

    $display("tb_back_regs: ring moved while halted with every response collected");
    dma_status.busy   = 1'b0;
    dma_status.halted = 1'b1;
    dma_status.error  = 1'b1;
    @(negedge clk);
    dma_status.error = 1'b0;
    read_reg(REG_STATUS, data);
    check_eq(data[STATUS_DMA_HALTED], 1, "DMA_HALTED");
    ring_writes(7, 1'b0, 1'b0, 1'b0, "halted");
    dma_status = '0;

    $display("tb_back_regs: the size rules still hold with the ring free");
    dma_status.wr_index = 16'd9;
    ring_write(REG_RING_SIZE, 32'd9, 1'b0, 1'b1, "RING_SIZE at RING_WR");
    ring_write(REG_RING_SIZE, 32'd7, 1'b0, 1'b1, "RING_SIZE at RING_RD");
    ring_write(REG_RING_SIZE, 32'd10, 1'b0, 1'b0, "RING_SIZE above RING_WR and RING_RD");
  endtask

  // Compare the C header with the package
  task automatic run_header();
    int compared;
    compared = 0;
    $display("tb_back_regs: comparing %0d header values with nd_regs_pkg", nd_header_count());
    `define HEADER_CHECK(NAME, VALUE) \
      begin \
        check_eq(nd_header_value(NAME), longint'(VALUE), {"header ", NAME}); \
        compared++; \
      end
    `HEADER_CHECK("REG_ID", REG_ID)
    `HEADER_CHECK("REG_VERSION", REG_VERSION)
    `HEADER_CHECK("REG_CTRL", REG_CTRL)
    `HEADER_CHECK("REG_GOLD_CODE", REG_GOLD_CODE)
    `HEADER_CHECK("REG_CAPACITY", REG_CAPACITY)
    `HEADER_CHECK("REG_SEARCH_CFG", REG_SEARCH_CFG)
    `HEADER_CHECK("REG_NOISE_FLOOR", REG_NOISE_FLOOR)
    `HEADER_CHECK("REG_STATUS", REG_STATUS)
    `HEADER_CHECK("REG_ERROR", REG_ERROR)
    `HEADER_CHECK("REG_INT_STATUS", REG_INT_STATUS)
    `HEADER_CHECK("REG_INT_ENABLE", REG_INT_ENABLE)
    `HEADER_CHECK("REG_RING_BASE_LO", REG_RING_BASE_LO)
    `HEADER_CHECK("REG_RING_BASE_HI", REG_RING_BASE_HI)
    `HEADER_CHECK("REG_RING_SIZE", REG_RING_SIZE)
    `HEADER_CHECK("REG_RING_WR", REG_RING_WR)
    `HEADER_CHECK("REG_RING_RD", REG_RING_RD)
    `HEADER_CHECK("REG_COAL_COUNT", REG_COAL_COUNT)
    `HEADER_CHECK("REG_COAL_TIMER", REG_COAL_TIMER)
    `HEADER_CHECK("REG_REPORTS", REG_REPORTS)
    `HEADER_CHECK("REG_REPORT_DROPS", REG_REPORT_DROPS)
    `HEADER_CHECK("REG_PAIR_ORDER_BASE", REG_PAIR_ORDER_BASE)
    `HEADER_CHECK("REG_PAIR_ORDER_LAST", REG_PAIR_ORDER_LAST)
    `HEADER_CHECK("NUM_PAIRS", NUM_PAIRS)
    `HEADER_CHECK("REG_CARRIER_BASE", REG_CARRIER_BASE)
    `HEADER_CHECK("REG_CARRIER_STRIDE", REG_CARRIER_STRIDE)
    `HEADER_CHECK("CARRIER_15", REG_CARRIER_BASE + 15 * REG_CARRIER_STRIDE)
    `HEADER_CHECK("NUM_CARRIERS", NUM_CARRIERS)
    `HEADER_CHECK("REG_C_CFG0", REG_C_CFG0)
    `HEADER_CHECK("REG_C_CFG1", REG_C_CFG1)
    `HEADER_CHECK("REG_C_CFG2", REG_C_CFG2)
    `HEADER_CHECK("REG_C_COMMIT", REG_C_COMMIT)
    `HEADER_CHECK("REG_C_STATUS", REG_C_STATUS)
    `HEADER_CHECK("REG_C_NOISE", REG_C_NOISE)
    `HEADER_CHECK("REG_C_GAIN", REG_C_GAIN)
    `HEADER_CHECK("REG_C_ACTIVE_CFG0", REG_C_ACTIVE_CFG0)
    `HEADER_CHECK("REG_C_DETECTS", REG_C_DETECTS)
    `HEADER_CHECK("REG_C_MDPS", REG_C_MDPS)
    `HEADER_CHECK("REG_C_REJECTS", REG_C_REJECTS)
    `HEADER_CHECK("REG_C_DROPPED_HYPS", REG_C_DROPPED_HYPS)
    `HEADER_CHECK("REG_C_DROPPED_CANDS", REG_C_DROPPED_CANDS)
    `HEADER_CHECK("REG_C_DISCARDS", REG_C_DISCARDS)
    `HEADER_CHECK("REG_C_OVERFLOWS", REG_C_OVERFLOWS)
    `HEADER_CHECK("REG_C_CFG3", REG_C_CFG3)
    `HEADER_CHECK("ID_VALUE", ID_VALUE)
    `HEADER_CHECK("VERSION_VALUE", VERSION_VALUE)
    `HEADER_CHECK("GOLD_CODE_RESET", GOLD_CODE_RESET)
    `HEADER_CHECK("CAPACITY_RESET", nd_regs_pkg::CAPACITY_RESET)
    `HEADER_CHECK("SEARCH_CFG_RESET", {NOISE_SHIFT_RESET, SIDELOBE_RESET, EXCLUSION_RESET})
    `HEADER_CHECK("NOISE_FLOOR_RESET", NOISE_FLOOR_RESET)
    `HEADER_CHECK("RING_SIZE_RESET", RING_SIZE_RESET)
    `HEADER_CHECK("COAL_COUNT_RESET", COAL_COUNT_RESET)
    `HEADER_CHECK("CFG0_RESET", (NMD_RESET << CFG0_NMD_LSB) | (R_RESET << CFG0_R_LSB))
    `HEADER_CHECK("CFG1_RESET", {AGC_TARGET_RESET, XI_CUW_RESET, XI_CPRE_RESET})
    `HEADER_CHECK("CFG2_RESET", GAIN_INIT_RESET)
    `HEADER_CHECK("CFG3_RESET",
                  (NEARFAR_RESET << CFG3_NEARFAR_LSB) | (XI_VER_RESET << CFG3_XI_VER_LSB))
    `HEADER_CHECK("EXCLUSION_MIN", EXCLUSION_MIN)
    `HEADER_CHECK("CTRL_ENABLE", 1 << CTRL_ENABLE)
    `HEADER_CHECK("CTRL_DMA_ENABLE", 1 << CTRL_DMA_ENABLE)
    `HEADER_CHECK("GOLD_CODE_MASK", (1 << LFSR_W) - 1)
    `HEADER_CHECK("SEARCH_EXCLUSION_LSB", SEARCH_EXCLUSION_LSB)
    `HEADER_CHECK("SEARCH_SIDELOBE_LSB", SEARCH_SIDELOBE_LSB)
    `HEADER_CHECK("SEARCH_NOISE_SHIFT_LSB", SEARCH_NOISE_SHIFT_LSB)
    `HEADER_CHECK("STATUS_TABLE_BUILDING", 1 << STATUS_TABLE_BUILDING)
    `HEADER_CHECK("STATUS_DMA_HALTED", 1 << STATUS_DMA_HALTED)
    `HEADER_CHECK("STATUS_ADMISSION_BUSY", 1 << STATUS_ADMISSION_BUSY)
    `HEADER_CHECK("ERROR_ADMISSION", 1 << ERROR_ADMISSION)
    `HEADER_CHECK("ERROR_AXI", 1 << ERROR_AXI)
    `HEADER_CHECK("ERROR_CONFIG", 1 << ERROR_CONFIG)
    `HEADER_CHECK("ERROR_PAIR_ORDER", 1 << ERROR_PAIR_ORDER)
    `HEADER_CHECK("INT_COUNT", 1 << INT_COUNT)
    `HEADER_CHECK("INT_TIMER", 1 << INT_TIMER)
    `HEADER_CHECK("INT_ERROR", 1 << INT_ERROR)
    `HEADER_CHECK("INT_DROP", 1 << INT_DROP)
    `HEADER_CHECK("CFG0_ENABLE", 1 << CFG0_ENABLE)
    `HEADER_CHECK("CFG0_RATE_LSB", CFG0_RATE_LSB)
    `HEADER_CHECK("CFG0_NW_LSB", CFG0_NW_LSB)
    `HEADER_CHECK("CFG0_M_LSB", CFG0_M_LSB)
    `HEADER_CHECK("CFG0_R_LSB", CFG0_R_LSB)
    `HEADER_CHECK("CFG0_NMD_LSB", CFG0_NMD_LSB)
    `HEADER_CHECK("CFG0_PAIR", 1 << CFG0_PAIR)
    `HEADER_CHECK("CFG1_XI_CPRE_LSB", CFG1_XI_CPRE_LSB)
    `HEADER_CHECK("CFG1_XI_CUW_LSB", CFG1_XI_CUW_LSB)
    `HEADER_CHECK("CFG1_AGC_TARGET_LSB", CFG1_AGC_TARGET_LSB)
    `HEADER_CHECK("CFG1_AGC_FREEZE", 1 << CFG1_AGC_FREEZE)
    `HEADER_CHECK("CFG2_GAIN_INIT_LSB", CFG2_GAIN_INIT_LSB)
    `HEADER_CHECK("CFG2_OFFSET_LSB", CFG2_OFFSET_LSB)
    `HEADER_CHECK("CFG3_XI_VER_LSB", CFG3_XI_VER_LSB)
    `HEADER_CHECK("CFG3_XI_VER_MASK", ((1 << XI_W) - 1) << CFG3_XI_VER_LSB)
    `HEADER_CHECK("CFG3_NEARFAR_LSB", CFG3_NEARFAR_LSB)
    `HEADER_CHECK("CFG3_NEARFAR_MASK", ((1 << NEARFAR_W) - 1) << CFG3_NEARFAR_LSB)
    `HEADER_CHECK("CSTATUS_ACTIVE", 1 << CSTATUS_ACTIVE)
    `HEADER_CHECK("CSTATUS_PENDING", 1 << CSTATUS_PENDING)
    `HEADER_CHECK("CSTATUS_NOISE_VALID", 1 << CSTATUS_NOISE_VALID)
    `HEADER_CHECK("RATE_5M12", RATE_5M12)
    `HEADER_CHECK("NW_4096", NW_4096)
    `HEADER_CHECK("M_512", SEG_512)
    `HEADER_CHECK("REPORT_BYTES", REPORT_BYTES)
    `undef HEADER_CHECK
    check_eq(compared, nd_header_count(), "every header value compared");
    $display("tb_back_regs: compared %0d values", compared);
  endtask

  initial begin
    errors = 0;
    cycles = 0;
    complete_hook = 1'b0;
    rst_n = 1'b0;
    idle_inputs();
    if (active) begin
      void'($urandom(7));
      if (test_apb) begin
        run_apb();
      end else begin
        reset_dut();
        if (test_events) run_events();
        if (test_commit) run_commit();
        if (test_admission) run_admission(1'b0);
        if (test_admission_limit) run_admission(1'b1);
        if (test_header) run_header();
        if (test_nearfar) run_nearfar();
        if (test_pair) run_pair();
        if (test_pair_admission) run_pair_admission();
        if (test_ring_lock) run_ring_lock();
      end
      repeat (4) @(negedge clk);
      if (errors != 0) begin
        $fatal(1, "tb_back_regs: %0d checks failed", errors);
      end
      $display("tb_back_regs: PASS after %0d cycles", cycles);
      $finish;
    end
  end

endmodule
