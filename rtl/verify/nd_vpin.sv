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
    input logic                    i_scan_pair,
    input logic [  CHIP_POS_W-1:0] i_scan_chip,
    input logic                    i_round_end,

    // New contexts
    input logic                    i_init_valid,
    input logic [CARRIER_BITS-1:0] i_init_carrier,
    input logic                    i_init_pair,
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
  logic [CARRIERS-1:0] scan_hit;
  logic [CARRIERS-1:0] init_hit;

  // Order two chips by their signed difference, because the chip count wraps
  function automatic logic chip_before(logic [CHIP_POS_W-1:0] chip, logic [CHIP_POS_W-1:0] other);
    logic [CHIP_POS_W-1:0] difference;
    difference = chip - other;
    return difference[CHIP_POS_W-1];
  endfunction

  // Pin both rings of a paired context, the primary's and the secondary's after it
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      scan_hit[c] = i_scan_valid && (CARRIER_BITS'(c) == i_scan_carrier
          || (i_scan_pair && CARRIER_BITS'(c) == (i_scan_carrier | CARRIER_BITS'(1))));
      init_hit[c] = i_init_valid && (CARRIER_BITS'(c) == i_init_carrier
          || (i_init_pair && CARRIER_BITS'(c) == (i_init_carrier | CARRIER_BITS'(1))));
    end
  end

  // Fold the scan into the running pin of each carrier
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      run_valid_nxt[c] = run_valid_r[c];
      run_min_nxt[c]   = run_min_r[c];
      if (scan_hit[c] && (!run_valid_nxt[c] || chip_before(i_scan_chip, run_min_nxt[c]))) begin
        run_valid_nxt[c] = 1'b1;
        run_min_nxt[c]   = i_scan_chip;
      end
      if (init_hit[c] && (!run_valid_r[c] || chip_before(i_init_chip, run_min_r[c]))) begin
        run_valid_nxt[c] = 1'b1;
        run_min_nxt[c]   = i_init_chip;
      end
    end
  end

  // Carry new contexts into the next round, which may have scanned them too early
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      carry_valid_nxt[c] = carry_valid_r[c];
      carry_min_nxt[c]   = carry_min_r[c];
      if (init_hit[c] && (!carry_valid_r[c] || chip_before(i_init_chip, carry_min_r[c]))) begin
        carry_valid_nxt[c] = 1'b1;
        carry_min_nxt[c]   = i_init_chip;
      end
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
      for (int c = 0; c < CARRIERS; c++) begin
        if (init_hit[c] && (!pin_r[c].valid || chip_before(i_init_chip, pin_r[c].chip))) begin
          pin_r[c].valid <= 1'b1;
          pin_r[c].chip  <= i_init_chip;
        end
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
  for (genvar c = 0; c < CARRIERS; c++) begin : g_init_pinned
    a_init_pinned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        init_hit[c] |=> o_pin[c].valid && !chip_before(
        $past(i_init_chip), o_pin[c].chip
    ));
  end
`endif

endmodule
