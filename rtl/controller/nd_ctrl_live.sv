// Largest live Cpre level of each carrier

module nd_ctrl_live
  import nd_pkg::*;
#(
    parameter  int unsigned CONTEXTS = NUM_CTX,
    localparam int unsigned CTX_BITS = $clog2(CONTEXTS)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [ CONTEXTS-1:0] i_live,
    input  logic [CARRIER_W-1:0] i_carrier  [    CONTEXTS],
    input  logic [   STAT_W-1:0] i_level    [    CONTEXTS],
    output logic [   STAT_W-1:0] o_live_cpre[NUM_CARRIERS]
);

  // Scan state
  logic [CTX_BITS-1:0] scan_idx_r;
  logic scan_valid_r;
  logic scan_last_r;
  logic [CARRIER_W-1:0] scan_carrier_r;
  logic [STAT_W-1:0] scan_level_r;
  logic [STAT_W-1:0] max_r[NUM_CARRIERS];
  logic [STAT_W-1:0] max_nxt[NUM_CARRIERS];
  logic [STAT_W-1:0] live_cpre_r[NUM_CARRIERS];
  logic scan_greater;

  // Read one context a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_idx_r   <= '0;
      scan_valid_r <= 1'b0;
      scan_last_r  <= 1'b0;
    end else begin
      scan_idx_r   <= (scan_idx_r == CTX_BITS'(CONTEXTS - 1)) ? '0 : scan_idx_r + 1'b1;
      scan_valid_r <= i_live[scan_idx_r];
      scan_last_r  <= scan_idx_r == CTX_BITS'(CONTEXTS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    scan_carrier_r <= i_carrier[scan_idx_r];
    scan_level_r   <= i_level[scan_idx_r];
  end

  // Raise the running maximum of the context's carrier
  assign scan_greater = scan_valid_r && scan_level_r > max_r[scan_carrier_r];

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      max_nxt[c] = (scan_greater && scan_carrier_r == CARRIER_W'(c)) ? scan_level_r : max_r[c];
    end
  end

  // Publish the maxima at the end of each sweep and start again from zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        max_r[c]       <= '0;
        live_cpre_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        max_r[c] <= scan_last_r ? '0 : max_nxt[c];
        if (scan_last_r) live_cpre_r[c] <= max_nxt[c];
      end
    end
  end

  assign o_live_cpre = live_cpre_r;

`ifndef SYNTHESIS
  // Check a sweep ends every CONTEXTS cycles, which bounds the time from a change of a level
  // or a live flag to the output at two sweeps and two cycles
  logic [CTX_BITS:0] since_publish_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || scan_last_r) begin
      since_publish_r <= '0;
    end else begin
      since_publish_r <= since_publish_r + 1'b1;
    end
  end

  a_sweep_period :
  assert property (@(posedge i_clk) !i_rst_n || 32'(since_publish_r) < CONTEXTS + 1);
`endif

endmodule
