// Report DMA cover points

module nd_report_dma_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_full,
    input logic i_error,
    input logic i_resume,
    input logic i_aw_stall,
    input logic i_w_stall
);

  c_dma_outstanding_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_full);
  c_dma_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error);
  c_dma_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_resume);
  c_dma_aw_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_stall);
  c_dma_w_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_w_stall);

  nd_cov_dump u_dump ();

endmodule

bind nd_report_dma nd_report_dma_cov u_cov (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_full(outstanding_r == MAX_OUT),
    .i_error(b_fire && (i_m_axi_bresp != RESP_OKAY)),
    .i_resume(resume),
    .i_aw_stall(o_m_axi_awvalid && !i_m_axi_awready),
    .i_w_stall(o_m_axi_wvalid && !i_m_axi_wready)
);
