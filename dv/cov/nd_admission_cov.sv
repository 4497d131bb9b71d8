// Admission cover points

module nd_admission_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_admitted,
    input logic i_refused
);

  c_admit_accept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_admitted);
  c_admit_refuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused);

  nd_cov_dump u_dump ();

endmodule

bind nd_admission nd_admission_cov u_cov (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_admitted(o_done && o_admitted),
    .i_refused(o_done && !o_admitted)
);
