// Multi-dwell controller cover points

module nd_controller_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pti,
    input logic i_mdp,
    input logic i_reject,
    input logic i_running,
    input logic i_drop_cand,
    input logic i_kill,
    input logic i_ending_stall,
    input logic i_paired_commit,
    input logic i_displace_paired,
    input logic i_displace_two,
    input logic i_weight_full
);

  c_ctrl_pti :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pti);
  c_ctrl_mdp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_mdp);
  c_ctrl_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_reject);
  c_ctrl_running :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_running);
  c_ctrl_all_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_cand);
  c_ctrl_kill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_kill);
  c_ctrl_ending_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ending_stall);
  c_ctrl_paired_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_paired_commit);
  c_ctrl_displace_paired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_displace_paired);
  c_ctrl_displace_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_displace_two);
  c_ctrl_weight_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_weight_full);

  nd_cov_dump u_dump ();

endmodule

bind nd_controller nd_controller_cov u_cov (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_pti(o_evt_pti.valid),
    .i_mdp(o_evt_mdp.valid),
    .i_reject(o_evt_reject.valid),
    .i_running(word_apply && word_dwell == DWELL_RUNNING),
    .i_drop_cand(o_evt_drop_cand.valid),
    .i_kill(o_ctx_kill_valid),
    .i_ending_stall(o_ending_valid && !i_ending_ready),
    .i_paired_commit(alloc_commit && alloc_paired),
    .i_displace_paired((displace_hit & paired) != '0),
    .i_displace_two((displace_hit & (displace_hit - 1'b1)) != '0),
    .i_weight_full(live_weight == WEIGHT_LIMIT)
);
