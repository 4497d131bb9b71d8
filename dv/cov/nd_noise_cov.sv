// Noise estimator cover points

module nd_noise_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,
    input logic i_seen,
    input logic i_restart
);

  c_noise_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_live && i_seen && !i_restart);
  c_noise_restart_excluded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_live && i_seen && i_restart);

  nd_cov_dump u_dump ();

endmodule

bind nd_noise nd_noise_cov u_cov (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_live(mark_live),
    .i_seen(mark.seen),
    .i_restart(mark.valid && mark_restart)
);
