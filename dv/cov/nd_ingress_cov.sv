// Ingress cover points

module nd_ingress_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_overflow,
    input logic i_discard,
    input logic i_valid,
    input logic i_pair_order
);

  c_ingress_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overflow);
  c_ingress_discard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_discard);
  c_ingress_pair_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pair_order);
  c_ingress_beat_after_reset :
  cover property (@(posedge i_clk) i_rst_n && !$past(i_rst_n) && i_valid);

  nd_cov_dump u_dump ();

endmodule

bind nd_ingress nd_ingress_cov u_cov (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_overflow(o_evt_overflow.valid),
    .i_discard(o_evt_discard.valid),
    .i_valid(i_s_axis_tvalid),
    .i_pair_order(o_pair_evt.valid)
);
