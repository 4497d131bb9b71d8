// Lowest displaceable contexts

module nd_ctrl_displace
  import nd_pkg::*;
#(
    parameter int unsigned CONTEXTS = NUM_CTX
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [CONTEXTS-1:0] i_displaceable,
    output logic [CONTEXTS-1:0] o_sampled,
    output logic [CONTEXTS-1:0] o_first,
    output logic [CONTEXTS-1:0] o_second
);

  logic [CONTEXTS-1:0] first;
  logic [CONTEXTS-1:0] rest;
  logic [CONTEXTS-1:0] second;

  // Lowest set bit, from a prefix OR in log steps
  function automatic logic [CONTEXTS-1:0] lowest_bit(logic [CONTEXTS-1:0] flags);
    logic [CONTEXTS-1:0] prefix;
    prefix = flags;
    for (int unsigned shift = 1; shift < CONTEXTS; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return flags & ~(prefix << 1);
  endfunction

  // Take the lowest and the next lowest, since a candidate can lack two weights
  assign first  = lowest_bit(i_displaceable);
  assign rest   = i_displaceable & ~first;
  assign second = lowest_bit(rest);

  // Register the flags with the selection. The caller acts only while the flags still equal
  // the sampled copy, so the stale cycle never selects a context.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sampled <= '0;
      o_first   <= '0;
      o_second  <= '0;
    end else begin
      o_sampled <= i_displaceable;
      o_first   <= first;
      o_second  <= second;
    end
  end

`ifndef SYNTHESIS
  // Check the selection is at most two sampled contexts in order, in the form the proof takes
  a_first_sampled :
  assert property (@(posedge i_clk) !i_rst_n || ((o_first & ~o_sampled) == '0 &&
      (o_first & (o_first - 1'b1)) == '0 && (o_first == '0) == (o_sampled == '0)));
  a_second_sampled :
  assert property (@(posedge i_clk) !i_rst_n || ((o_second & ~o_sampled) == '0 &&
      (o_second & (o_second - 1'b1)) == '0 && (o_second == '0 || o_second > o_first) &&
      ((o_second == '0) == ((o_sampled & ~o_first) == '0))));
`endif

endmodule
