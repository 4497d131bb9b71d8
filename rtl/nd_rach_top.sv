// Noddy-RACH top level

module nd_rach_top
  import nd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sample stream
    input  logic                   i_s_axis_tvalid,
    output logic                   o_s_axis_tready,
    input  logic [AXIS_DATA_W-1:0] i_s_axis_tdata,
    input  logic [  CARRIER_W-1:0] i_s_axis_tuser,
    input  logic                   i_frame_tick,

    // Report write master
    output logic                    o_m_axi_awvalid,
    input  logic                    i_m_axi_awready,
    output logic [    AXI_ID_W-1:0] o_m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [             7:0] o_m_axi_awlen,
    output logic [             2:0] o_m_axi_awsize,
    output logic [             1:0] o_m_axi_awburst,
    output logic [             3:0] o_m_axi_awcache,
    output logic [             2:0] o_m_axi_awprot,
    output logic                    o_m_axi_awlock,
    output logic                    o_m_axi_wvalid,
    input  logic                    i_m_axi_wready,
    output logic [  AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_m_axi_wstrb,
    output logic                    o_m_axi_wlast,
    input  logic                    i_m_axi_bvalid,
    output logic                    o_m_axi_bready,
    input  logic [    AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [             1:0] i_m_axi_bresp,

    // Register port
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  // Configuration
  carrier_cfg_t                             cfg             [       NUM_CARRIERS];
  global_cfg_t                              glb;
  logic                                     restart         [       NUM_CARRIERS];
  logic                                     commit_ready    [       NUM_CARRIERS];
  logic                                     beat            [       NUM_CARRIERS];
  pair_evt_t                                pair_evt;
  logic                                     build;
  logic                                     axi_err_clear;
  dma_status_t                              dma_status;

  // Sample path
  smem_wr_t                                 smem_wr;
  smem_req_t                                vreq;
  smem_req_t                                sreq;
  logic                                     vgnt;
  logic                                     sgnt;
  smem_rd_t                                 smem_rd;
  wr_pos_t                                  wr_pos          [       NUM_CARRIERS];
  logic                                     active          [       NUM_CARRIERS];
  slot_evt_t                                slot_evt;
  logic                                     realign         [       NUM_CARRIERS];
  logic                                     realign_drop    [       NUM_CARRIERS];
  logic                      [  GAIN_W-1:0] gain            [       NUM_CARRIERS];
  pin_t                                     search_pin      [       NUM_CARRIERS];
  pin_t                                     verify_pin      [       NUM_CARRIERS];

  // Codes
  logic                                     table_ready;
  code_state_t                              seg_table       [    SEG_TABLE_DEPTH];

  // Search path
  nd_search_pkg::pass_cmd_t                 pass_cmd;
  logic                                     pass_ready;
  nd_search_pkg::pass_done_t                pass_done;
  nd_search_pkg::pass_desc_t                pass_start;
  nd_search_pkg::fht_offer_t                fht_offer;
  job_evt_t                                 job_evt;
  // Keep only valid and slot, because the end and abort marks carry no job fields
  /* verilator lint_off UNUSEDSIGNAL */
  job_evt_t                                 job_end;
  job_evt_t                                 job_abort;
  /* verilator lint_on UNUSEDSIGNAL */
  nd_peak_pkg::job_mark_t                   job_end_mark;
  nd_peak_pkg::job_mark_t                   job_abort_mark;
  nd_peak_pkg::job_mark_t                   job_quiet;
  stat_t                                    stat;
  thr_t                                     thr             [       NUM_CARRIERS];
  logic                      [  STAT_W-1:0] live_cpre       [       NUM_CARRIERS];
  cand_t                                    cand;
  logic                                     cand_ready;
  own_hit_t                                 own_hit;
  own_t                                     own             [NUM_CTX + NUM_TOMBS];
  logic                                     tomb_placed     [          NUM_TOMBS];

  // Verification path
  nd_verify_pkg::ctx_init_t                 ctx_init;
  logic                                     ctx_init_valid;
  logic                                     ctx_kill_valid;
  logic                      [   CTX_W-1:0] ctx_kill;
  nd_verify_pkg::word_stat_t                word;
  logic                                     word_valid;
  logic                                     word_ready;
  logic                                     retired_valid;
  logic                      [   CTX_W-1:0] retired;
  ending_t                                  ending;
  logic                                     ending_valid;
  logic                                     ending_ready;
  logic                      [REPORT_W-1:0] report;
  logic                                     report_valid;
  logic                                     report_ready;

  // Counter events
  evt_t                                     evt_pti;
  evt_t                                     evt_mdp;
  evt_t                                     evt_reject;
  evt_t                                     evt_drop_hyp_s;
  evt_t                                     evt_drop_hyp_v;
  evt_t                                     evt_drop_cand_p;
  evt_t                                     evt_drop_cand_c;
  evt_t                                     evt_discard;
  evt_t                                     evt_overflow;

  // Registers
  nd_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .i_apb_pprot      (i_apb_pprot),
      .o_apb_pready     (o_apb_pready),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pslverr    (o_apb_pslverr),
      .i_commit_ready   (commit_ready),
      .i_beat           (beat),
      .i_pair_evt       (pair_evt),
      .i_table_building (!table_ready),
      .i_dma_status     (dma_status),
      .i_thr            (thr),
      .i_gain           (gain),
      .i_active         (active),
      .i_evt_pti        (evt_pti),
      .i_evt_mdp        (evt_mdp),
      .i_evt_reject     (evt_reject),
      .i_evt_drop_hyp_s (evt_drop_hyp_s),
      .i_evt_drop_hyp_v (evt_drop_hyp_v),
      .i_evt_drop_cand_p(evt_drop_cand_p),
      .i_evt_drop_cand_c(evt_drop_cand_c),
      .i_evt_discard    (evt_discard),
      .i_evt_overflow   (evt_overflow),
      .o_cfg            (cfg),
      .o_glb            (glb),
      .o_restart        (restart),
      .o_build          (build),
      .o_axi_err_clear  (axi_err_clear),
      .o_irq            (o_irq)
  );

  // Sample input
  nd_ingress u_ingress (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s_axis_tvalid(i_s_axis_tvalid),
      .o_s_axis_tready(o_s_axis_tready),
      .i_s_axis_tdata (i_s_axis_tdata),
      .i_s_axis_tuser (i_s_axis_tuser),
      .i_frame_tick   (i_frame_tick),
      .i_cfg          (cfg),
      .i_glb          (glb),
      .i_restart      (restart),
      .i_search_pin   (search_pin),
      .i_verify_pin   (verify_pin),
      .o_commit_ready (commit_ready),
      .o_beat         (beat),
      .o_pair_evt     (pair_evt),
      .o_smem_wr      (smem_wr),
      .o_wr_pos       (wr_pos),
      .o_slot_evt     (slot_evt),
      .o_realign      (realign),
      .o_realign_drop (realign_drop),
      .o_gain         (gain),
      .o_evt_discard  (evt_discard),
      .o_evt_overflow (evt_overflow)
  );

  // Derive carrier activity
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      active[c] = wr_pos[c].active;
    end
  end

  // Sample memory arbiter
  nd_smem_arb u_smem_arb (
      .i_wr_valid  (smem_wr.valid),
      .i_vreq_valid(vreq.valid),
      .i_sreq_valid(sreq.valid),
      .o_vgnt      (vgnt),
      .o_sgnt      (sgnt)
  );

  // Sample memory
  nd_sample_mem u_sample_mem (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wr   (smem_wr),
      .i_vreq (vreq),
      .i_sreq (sreq),
      .i_vgnt (vgnt),
      .i_sgnt (sgnt),
      .o_rd   (smem_rd)
  );

  // Code generator
  nd_codegen u_codegen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_gold_code  (glb.gold_code),
      .i_build      (build),
      .o_table_ready(table_ready),
      .o_table      (seg_table)
  );

  // Search scheduling
  nd_scheduler u_scheduler (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_glb         (glb),
      .i_restart     (restart),
      .i_table_ready (table_ready),
      .i_wr_pos      (wr_pos),
      .i_slot_evt    (slot_evt),
      .i_realign     (realign),
      .i_realign_drop(realign_drop),
      .o_pass        (pass_cmd),
      .i_pass_ready  (pass_ready),
      .i_pass_done   (pass_done),
      .o_search_pin  (search_pin),
      .o_evt_drop_hyp(evt_drop_hyp_s),
      .o_job_evt     (job_evt),
      .o_job_end     (job_end),
      .o_job_abort   (job_abort)
  );

  // Search correlator
  nd_search u_search (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pass      (pass_cmd),
      .o_pass_ready(pass_ready),
      .i_table     (seg_table),
      .o_sreq      (sreq),
      .i_sgnt      (sgnt),
      .i_rd        (smem_rd),
      .o_offer     (fht_offer),
      .o_pass_start(pass_start)
  );

  // FHT and DPDI
  nd_fht_dpdi u_fht_dpdi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_offer     (fht_offer),
      .i_pass_start(pass_start),
      .o_stat      (stat),
      .o_pass_done (pass_done)
  );

  // Map job marks
  assign job_end_mark.valid   = job_end.valid;
  assign job_end_mark.slot    = job_end.slot;
  assign job_abort_mark.valid = job_abort.valid;
  assign job_abort_mark.slot  = job_abort.slot;

  // Noise estimator
  nd_noise u_noise (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg),
      .i_glb      (glb),
      .i_restart  (restart),
      .i_job_evt  (job_evt),
      .i_stat     (stat),
      .i_job_end  (job_end_mark),
      .i_job_abort(job_abort_mark),
      .o_thr      (thr),
      .o_job_quiet(job_quiet)
  );

  // Peak manager
  nd_peak u_peak (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_glb          (glb),
      .i_restart      (restart),
      .i_job_evt      (job_evt),
      .i_stat         (stat),
      .i_job_end      (job_end_mark),
      .i_job_abort    (job_abort_mark),
      .i_job_quiet    (job_quiet),
      .i_thr          (thr),
      .i_live_cpre    (live_cpre),
      .i_own          (own),
      .i_tomb_placed  (tomb_placed),
      .o_cand         (cand),
      .i_cand_ready   (cand_ready),
      .o_own_hit      (own_hit),
      .o_evt_drop_cand(evt_drop_cand_p)
  );

  // Multi-dwell controller
  nd_controller u_controller (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_glb           (glb),
      .i_restart       (restart),
      .i_cand          (cand),
      .o_cand_ready    (cand_ready),
      .i_thr           (thr),
      .i_wr_pos        (wr_pos),
      .i_own_hit       (own_hit),
      .o_live_cpre     (live_cpre),
      .o_own           (own),
      .o_tomb_placed   (tomb_placed),
      .o_ctx_init      (ctx_init),
      .o_ctx_init_valid(ctx_init_valid),
      .o_ctx_kill_valid(ctx_kill_valid),
      .o_ctx_kill      (ctx_kill),
      .i_word          (word),
      .i_word_valid    (word_valid),
      .o_word_ready    (word_ready),
      .i_retired_valid (retired_valid),
      .i_retired       (retired),
      .o_ending        (ending),
      .o_ending_valid  (ending_valid),
      .i_ending_ready  (ending_ready),
      .o_evt_pti       (evt_pti),
      .o_evt_mdp       (evt_mdp),
      .o_evt_reject    (evt_reject),
      .o_evt_drop_cand (evt_drop_cand_c)
  );

  // Verification engine
  nd_verify u_verify (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_glb           (glb),
      .i_restart       (restart),
      .i_wr_pos        (wr_pos),
      .i_table         (seg_table),
      .i_table_ready   (table_ready),
      .i_ctx_init_valid(ctx_init_valid),
      .i_ctx_init      (ctx_init),
      .i_ctx_kill_valid(ctx_kill_valid),
      .i_ctx_kill      (ctx_kill),
      .o_word          (word),
      .o_word_valid    (word_valid),
      .i_word_ready    (word_ready),
      .o_retired_valid (retired_valid),
      .o_retired       (retired),
      .o_vreq          (vreq),
      .i_vgnt          (vgnt),
      .i_rd            (smem_rd),
      .o_verify_pin    (verify_pin),
      .o_evt_drop_hyp  (evt_drop_hyp_v)
  );

  // Estimator
  nd_estimator u_estimator (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ending      (ending),
      .i_ending_valid(ending_valid),
      .o_ending_ready(ending_ready),
      .o_report      (report),
      .o_report_valid(report_valid),
      .i_report_ready(report_ready)
  );

  // Report DMA
  nd_report_dma u_report_dma (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_report       (report),
      .i_report_valid (report_valid),
      .o_report_ready (report_ready),
      .o_m_axi_awvalid(o_m_axi_awvalid),
      .i_m_axi_awready(i_m_axi_awready),
      .o_m_axi_awid   (o_m_axi_awid),
      .o_m_axi_awaddr (o_m_axi_awaddr),
      .o_m_axi_awlen  (o_m_axi_awlen),
      .o_m_axi_awsize (o_m_axi_awsize),
      .o_m_axi_awburst(o_m_axi_awburst),
      .o_m_axi_awcache(o_m_axi_awcache),
      .o_m_axi_awprot (o_m_axi_awprot),
      .o_m_axi_awlock (o_m_axi_awlock),
      .o_m_axi_wvalid (o_m_axi_wvalid),
      .i_m_axi_wready (i_m_axi_wready),
      .o_m_axi_wdata  (o_m_axi_wdata),
      .o_m_axi_wstrb  (o_m_axi_wstrb),
      .o_m_axi_wlast  (o_m_axi_wlast),
      .i_m_axi_bvalid (i_m_axi_bvalid),
      .o_m_axi_bready (o_m_axi_bready),
      .i_m_axi_bid    (i_m_axi_bid),
      .i_m_axi_bresp  (i_m_axi_bresp),
      .i_glb          (glb),
      .i_axi_err_clear(axi_err_clear),
      .o_status       (dma_status)
  );

endmodule
