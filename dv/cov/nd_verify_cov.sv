// Verification engine cover points

module nd_verify_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_word,
    input logic i_retired,
    input logic i_drop_hyp,
    input logic i_chain,
    input logic i_chain_drop,
    input logic i_pair_backlog,
    input logic i_pair_caught_up,
    input logic i_secondary_first,
    input logic i_pair_word
);

  c_verify_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_word);
  c_verify_retired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_retired);
  c_verify_drop_hyp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_hyp);

  // Paired contexts
  c_verify_chain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_chain);
  c_verify_chain_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_chain_drop);
  c_verify_pair_backlog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pair_backlog);
  c_verify_pair_caught_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pair_caught_up);
  c_verify_secondary_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_secondary_first);
  c_verify_pair_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pair_word);

  nd_cov_dump u_dump ();

endmodule

bind nd_verify nd_verify_cov u_cov (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_word(o_word_valid),
    .i_retired(o_retired_valid),
    .i_drop_hyp(o_evt_drop_hyp.valid),
    .i_chain(u_dispatch.chain_fire),
    .i_chain_drop(u_dispatch.chain_drop != '0),
    .i_pair_backlog(u_dispatch.fire && u_dispatch.paired_r[u_dispatch.pick_r]
        && !u_dispatch.pick_caught_up_r),
    .i_pair_caught_up(u_dispatch.fire && u_dispatch.paired_r[u_dispatch.pick_r]
        && u_dispatch.pick_caught_up_r),
    .i_secondary_first(u_segend.diff_valid_r && u_segend.seg_r.first && u_segend.seg_r.branch),
    .i_pair_word(u_segend.o_push && u_segend.seg_r.branch)
);
