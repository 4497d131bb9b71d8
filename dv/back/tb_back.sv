// Back-end unit testbenches

module tb_back;

  tb_back_regs u_regs ();
  tb_back_dma u_dma ();
  tb_back_est u_est ();

endmodule
