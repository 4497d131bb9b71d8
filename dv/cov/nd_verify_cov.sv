// Verification engine cover points

module nd_verify_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_word,
    input logic i_retired,
    input logic i_drop_hyp
);

  c_verify_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_word);
  c_verify_retired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_retired);
  c_verify_drop_hyp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_hyp);

  nd_cov_dump u_dump ();

endmodule

bind nd_verify nd_verify_cov u_cov (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_word(o_word_valid),
    .i_retired(o_retired_valid),
    .i_drop_hyp(o_evt_drop_hyp.valid)
);
