// Gate-level reset test of nd_regs

`timescale 1ns / 10ps

module nd_regs_gate_tb;
  localparam real PERIOD = 10.0;
  localparam int RESET_CYCLES = 4;
  localparam int WAIT_LIMIT = 8;
  localparam logic [31:0] ID_VALUE = 32'h4E44_5241;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;

  logic          clk;
  logic          rst_n;
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [  11:0] paddr;
  logic [  31:0] pwdata;
  logic [   3:0] pstrb;
  logic [   2:0] pprot;
  logic          pready;
  logic [  31:0] prdata;
  logic          pslverr;
  logic [  15:0] commit_ready;
  logic          table_building;
  logic [  53:0] dma_status;
  logic [1551:0] thr;
  logic [ 255:0] gain;
  logic [  15:0] active;
  logic [  12:0] evt_pti;
  logic [  12:0] evt_mdp;
  logic [  12:0] evt_reject;
  logic [  12:0] evt_drop_hyp_s;
  logic [  12:0] evt_drop_hyp_v;
  logic [  12:0] evt_drop_cand_p;
  logic [  12:0] evt_drop_cand_c;
  logic [  12:0] evt_discard;
  logic [  12:0] evt_overflow;
  logic [1103:0] cfg;
  logic [ 201:0] glb;
  logic [  15:0] restart;
  logic          build;
  logic          axi_err_clear;
  logic          irq;
  int            errors;

  nd_regs_netlist dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_apb_psel       (psel),
      .i_apb_penable    (penable),
      .i_apb_pwrite     (pwrite),
      .i_apb_paddr      (paddr),
      .i_apb_pwdata     (pwdata),
      .i_apb_pstrb      (pstrb),
      .i_apb_pprot      (pprot),
      .o_apb_pready     (pready),
      .o_apb_prdata     (prdata),
      .o_apb_pslverr    (pslverr),
      .i_commit_ready   (commit_ready),
      .i_table_building (table_building),
      .i_dma_status     (dma_status),
      .i_thr            (thr),
      .i_gain           (gain),
      .i_active         (active),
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

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // Check one output for unknown bits
  task automatic check_known(input string name, input logic [1103:0] value, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        $display("gate: ERROR %s[%0d] is %b after reset", name, i, value[i]);
        errors++;
        return;
      end
    end
    $display("gate: %s known", name);
  endtask

  // Check every output
  task automatic check_outputs();
    check_known("o_apb_pready", 1104'(pready), 1);
    check_known("o_apb_pslverr", 1104'(pslverr), 1);
    check_known("o_apb_prdata", 1104'(prdata), 32);
    check_known("o_restart", 1104'(restart), 16);
    check_known("o_build", 1104'(build), 1);
    check_known("o_axi_err_clear", 1104'(axi_err_clear), 1);
    check_known("o_irq", 1104'(irq), 1);
    check_known("o_glb", 1104'(glb), 202);
    check_known("o_cfg", cfg, 1104);
  endtask

  // Read one register through APB
  task automatic apb_read(input logic [11:0] address, output logic [31:0] data, output logic error);
    int waits;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= address;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    @(posedge clk);
    while (pready !== 1'b1) begin
      if (pready !== 1'b0) begin
        $display("gate: ERROR PREADY is %b in the access phase", pready);
        errors++;
      end
      waits++;
      if (waits > WAIT_LIMIT) begin
        $display("gate: ERROR no PREADY after %0d cycles", WAIT_LIMIT);
        errors++;
        break;
      end
      @(posedge clk);
    end
    data  = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    $display("gate: read 0x%03h = 0x%08h after %0d wait states", address, data, waits);
  endtask

  initial begin
    logic [31:0] data;
    logic        error;
    errors = 0;

    // Hold reset with every input idle
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    commit_ready = '0;
    table_building = 1'b0;
    dma_status = '0;
    thr = '0;
    gain = '0;
    active = '0;
    evt_pti = '0;
    evt_mdp = '0;
    evt_reject = '0;
    evt_drop_hyp_s = '0;
    evt_drop_hyp_v = '0;
    evt_drop_cand_p = '0;
    evt_drop_cand_c = '0;
    evt_discard = '0;
    evt_overflow = '0;
    $display("gate: reset for %0d cycles from unknown state", RESET_CYCLES);

    // Confirm that the flops start unknown
    #1;
    if (!$isunknown({pready, irq, restart})) begin
      $display("gate: ERROR outputs known before the first clock edge");
      errors++;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    #1;

    // Check the outputs in reset
    check_outputs();
    if (pready !== 1'b0 || irq !== 1'b0) begin
      $display("gate: ERROR PREADY or IRQ high in reset");
      errors++;
    end

    // Read ID in the first cycle after reset
    rst_n <= 1'b0;
    @(negedge clk);
    rst_n <= 1'b1;
    apb_read(REG_ID, data, error);
    if (data !== ID_VALUE || error !== 1'b0) begin
      $display("gate: ERROR ID read 0x%08h slverr %b, expected 0x%08h slverr 0", data, error,
               ID_VALUE);
      errors++;
    end

    // Check the outputs again after the transfer
    @(posedge clk);
    #1;
    check_outputs();
    apb_read(REG_VERSION, data, error);
    if ($isunknown(data) || error !== 1'b0) begin
      $display("gate: ERROR VERSION read 0x%08h slverr %b", data, error);
      errors++;
    end

    if (errors == 0) begin
      $display("gate: PASS");
    end else begin
      $display("gate: FAIL with %0d errors", errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(PERIOD * 200);
    $display("gate: FAIL on the watchdog");
    $finish;
  end
endmodule
