// Lowest displaceable context

module nd_ctrl_displace
  import nd_pkg::*;
#(
    parameter int unsigned CONTEXTS = NUM_CTX
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [CONTEXTS-1:0] i_displaceable,
    output logic [CONTEXTS-1:0] o_sampled,
    output logic [CONTEXTS-1:0] o_first
);

  logic [CONTEXTS-1:0] prefix;
  logic [CONTEXTS-1:0] first;

  // Mark each context at or above a displaceable one, in log steps
  always_comb begin
    prefix = i_displaceable;
    for (int unsigned shift = 1; shift < CONTEXTS; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
  end

  assign first = i_displaceable & ~(prefix << 1);

  // Register the flags with their lowest set bit. The caller acts only while the flags still
  // equal the sampled copy, so the stale cycle never selects a context.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sampled <= '0;
      o_first   <= '0;
    end else begin
      o_sampled <= i_displaceable;
      o_first   <= first;
    end
  end

`ifndef SYNTHESIS
  // Check the selection is one sampled context, in the form the proof takes
  a_first_sampled :
  assert property (@(posedge i_clk) !i_rst_n || ((o_first & ~o_sampled) == '0 &&
      (o_first & (o_first - 1'b1)) == '0 && (o_first == '0) == (o_sampled == '0)));
`endif

endmodule
