// Verification ring pins

module nd_vpin
  import nd_pkg::*;
#(
    parameter  int unsigned CARRIERS     = NUM_CARRIERS,
    localparam int unsigned CARRIER_BITS = $clog2(CARRIERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Scanned contexts
    input logic                    i_scan_valid,
    input logic [CARRIER_BITS-1:0] i_scan_carrier,
    input logic [  CHIP_POS_W-1:0] i_scan_chip,
    input logic                    i_round_end,

    // New contexts
    input logic                    i_init_valid,
    input logic [CARRIER_BITS-1:0] i_init_carrier,
    input logic [  CHIP_POS_W-1:0] i_init_chip,

    output pin_t o_pin[NUM_CARRIERS]
);

  logic [CARRIERS-1:0] run_valid_r;
  logic [CHIP_POS_W-1:0] run_min_r[CARRIERS];
  logic [CARRIERS-1:0] run_valid_nxt;
  logic [CHIP_POS_W-1:0] run_min_nxt[CARRIERS];
  logic [CARRIERS-1:0] carry_valid_r;
  logic [CHIP_POS_W-1:0] carry_min_r[CARRIERS];
  logic [CARRIERS-1:0] carry_valid_nxt;
  logic [CHIP_POS_W-1:0] carry_min_nxt[CARRIERS];
  pin_t pin_r[CARRIERS];

  // Fold the scan into the running pin of each carrier
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      run_valid_nxt[c] = run_valid_r[c];
      run_min_nxt[c]   = run_min_r[c];
    end
    if (i_scan_valid
        && (!run_valid_nxt[i_scan_carrier] || i_scan_chip < run_min_nxt[i_scan_carrier])) begin
      run_valid_nxt[i_scan_carrier] = 1'b1;
      run_min_nxt[i_scan_carrier]   = i_scan_chip;
    end
    if (i_init_valid && (!run_valid_r[i_init_carrier]
        || i_init_chip < run_min_r[i_init_carrier])) begin
      run_valid_nxt[i_init_carrier] = 1'b1;
      run_min_nxt[i_init_carrier]   = i_init_chip;
    end
  end

  // Carry new contexts into the next round, which may have scanned them too early
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      carry_valid_nxt[c] = carry_valid_r[c];
      carry_min_nxt[c]   = carry_min_r[c];
    end
    if (i_init_valid && (!carry_valid_r[i_init_carrier]
        || i_init_chip < carry_min_r[i_init_carrier])) begin
      carry_valid_nxt[i_init_carrier] = 1'b1;
      carry_min_nxt[i_init_carrier]   = i_init_chip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r   <= '0;
      carry_valid_r <= '0;
      for (int c = 0; c < CARRIERS; c++) begin
        pin_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (i_round_end) begin
          run_valid_r[c] <= carry_valid_nxt[c];
          carry_valid_r[c] <= 1'b0;
          pin_r[c].valid <= run_valid_nxt[c];
          pin_r[c].chip <= run_min_nxt[c];
        end else begin
          run_valid_r[c]   <= run_valid_nxt[c];
          carry_valid_r[c] <= carry_valid_nxt[c];
        end
      end
      if (i_init_valid && (!pin_r[i_init_carrier].valid
          || i_init_chip < pin_r[i_init_carrier].chip)) begin
        pin_r[i_init_carrier].valid <= 1'b1;
        pin_r[i_init_carrier].chip  <= i_init_chip;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      run_min_r[c]   <= i_round_end ? carry_min_nxt[c] : run_min_nxt[c];
      carry_min_r[c] <= carry_min_nxt[c];
    end
  end

  // Pin no carrier past the count
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_pin
    if (c < CARRIERS) begin : g_kept
      assign o_pin[c] = pin_r[c];
    end else begin : g_none
      assign o_pin[c] = '0;
    end
  end

`ifndef SYNTHESIS
  // A new context never starts past its carrier's pin
  a_init_pinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_valid |=> o_pin[$past(
      i_init_carrier
  )].valid && o_pin[$past(
      i_init_carrier
  )].chip <= $past(
      i_init_chip
  ));
`endif

endmodule
