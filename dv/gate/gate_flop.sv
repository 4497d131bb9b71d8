// Netlist flop for Icarus

module gate_flop (
    input  logic i_clk,
    input  logic i_d,
    output logic o_q
);
  always @(posedge i_clk) o_q <= i_d;
endmodule
