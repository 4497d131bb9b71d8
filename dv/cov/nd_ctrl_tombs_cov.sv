// Tombstone cover points

module nd_ctrl_tombs_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_renew
);

  c_tomb_renew :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_renew);

  nd_cov_dump u_dump ();

endmodule

bind nd_ctrl_tombs nd_ctrl_tombs_cov u_cov (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_renew(i_renew_valid)
);
