// Search scheduler cover points

module nd_scheduler_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_drop_hyp,
    input logic i_job_abort,
    input logic i_job_end,
    input logic i_pair_pass
);

  c_search_drop_hyp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_hyp);
  c_search_job_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_job_abort);
  c_search_job_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_job_end);
  c_search_pair_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pair_pass);

  nd_cov_dump u_dump ();

endmodule

bind nd_scheduler nd_scheduler_cov u_cov (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_drop_hyp(o_evt_drop_hyp.valid),
    .i_job_abort(o_job_abort.valid),
    .i_job_end(o_job_end.valid),
    .i_pair_pass(o_pass.valid && i_pass_ready && (o_pass.branch == nd_search_pkg::BRANCH_SECONDARY))
);
