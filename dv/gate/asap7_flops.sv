// ASAP7 flop models for Verilator

// The platform model of this flop is a UDP table, which Verilator does not take
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule
