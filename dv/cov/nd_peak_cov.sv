// Peak manager cover points

module nd_peak_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cand,
    input logic i_own_hit,
    input logic i_drop_cand,
    input logic i_cand_cancelled,
    input logic i_drop_cancelled
);

  c_peak_candidate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cand);
  c_peak_owned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_own_hit);
  c_peak_drop_cand :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_cand);
  c_peak_cand_cancelled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_cancelled);
  c_peak_drop_cancelled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_cancelled);

  nd_cov_dump u_dump ();

endmodule

bind nd_peak nd_peak_cov u_cov (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cand(o_cand.valid),
    .i_own_hit(o_own_hit.valid),
    .i_drop_cand(o_evt_drop_cand.valid),
    .i_cand_cancelled(u_rank.cand_cancelled),
    .i_drop_cancelled(u_rank.drop_cancelled)
);
