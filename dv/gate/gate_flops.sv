// Netlist flop bank for Icarus

module gate_flops #(
    parameter int WIDTH = 1
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);
  always @(posedge i_clk) o_q <= i_d;
endmodule
