// Controller live weight proof harness

module fm_weight
  import nd_pkg::*;
  import nd_verify_pkg::*;
  import nd_controller_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic       [NUM_CARRIERS-1:0] i_restart_bits,
    input cand_t                         i_cand,
    input wr_pos_t                       i_wr_pos0,
    input logic       [      STAT_W-1:0] i_thr_cpre,
    input logic       [      STAT_W-1:0] i_thr_cuw,
    input logic       [      STAT_W-1:0] i_thr_ver,
    input own_hit_t                      i_own_hit,
    input word_stat_t                    i_word,
    input logic                          i_word_valid,
    input logic                          i_retired_valid,
    input logic       [       CTX_W-1:0] i_retired,
    input logic                          i_ending_ready
);

  localparam int unsigned CONTEXTS = 4;
  localparam int unsigned TOMBSTONES = 4;

  logic started_r = 1'b0;
  carrier_cfg_t cfg_even_r;
  carrier_cfg_t cfg_odd_r;
  global_cfg_t glb_r;
  carrier_cfg_t cfg[NUM_CARRIERS];
  logic restart[NUM_CARRIERS];
  thr_t thr[NUM_CARRIERS];
  wr_pos_t wr_pos[NUM_CARRIERS];
  own_t own[CONTEXTS+TOMBSTONES];
  ctx_init_t ctx_init;
  logic ctx_init_valid;
  logic kill_valid;
  logic [CTX_W-1:0] kill_ctx;
  logic word_ready;
  logic cand_ready;
  ending_t ending;
  logic ending_valid;
  evt_t evt_pti;
  evt_t evt_mdp;
  evt_t evt_reject;
  evt_t evt_drop_cand;

  // Hold one arbitrary configuration for the even carriers and one for the odd, so that
  // paired and single candidates meet
  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    cfg_even_r <= cfg_even_r;
    cfg_odd_r  <= cfg_odd_r;
    glb_r      <= glb_r;
  end

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      cfg[c]     = c[0] ? cfg_odd_r : cfg_even_r;
      restart[c] = i_restart_bits[c];
      thr[c]     = '{valid: 1'b1, noise: '0, cpre: i_thr_cpre, cuw: i_thr_cuw, ver: i_thr_ver};
      wr_pos[c]  = i_wr_pos0;
    end
  end

  nd_controller #(
      .CONTEXTS  (CONTEXTS),
      .TOMBSTONES(TOMBSTONES)
  ) u_controller (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_glb           (glb_r),
      .i_restart       (restart),
      .i_cand          (i_cand),
      .o_cand_ready    (cand_ready),
      .i_thr           (thr),
      .i_wr_pos        (wr_pos),
      .i_own_hit       (i_own_hit),
      .o_own           (own),
      .o_ctx_init      (ctx_init),
      .o_ctx_init_valid(ctx_init_valid),
      .o_ctx_kill_valid(kill_valid),
      .o_ctx_kill      (kill_ctx),
      .i_word          (i_word),
      .i_word_valid    (i_word_valid),
      .o_word_ready    (word_ready),
      .i_retired_valid (i_retired_valid),
      .i_retired       (i_retired),
      .o_ending        (ending),
      .o_ending_valid  (ending_valid),
      .i_ending_ready  (i_ending_ready),
      .o_evt_pti       (evt_pti),
      .o_evt_mdp       (evt_mdp),
      .o_evt_reject    (evt_reject),
      .o_evt_drop_cand (evt_drop_cand)
  );

  // Constrain to legal configurations and context numbers
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  assume property (@(posedge i_clk) cfg_even_r.nw != 2'd3 && cfg_even_r.m != 2'd3 &&
      cfg_even_r.rate != 2'd3);
  assume property (@(posedge i_clk) cfg_odd_r.nw != 2'd3 && cfg_odd_r.m != 2'd3 &&
      cfg_odd_r.rate != 2'd3);
  assume property (@(posedge i_clk) cfg_even_r.r >= 4 && cfg_even_r.r <= 16);
  assume property (@(posedge i_clk) cfg_odd_r.r >= 4 && cfg_odd_r.r <= 16);
  assume property (@(posedge i_clk) glb_r.capacity >= 4);
  assume property (@(posedge i_clk) 32'(i_word.ctx) < CONTEXTS);
  assume property (@(posedge i_clk) 32'(i_retired) < CONTEXTS);
  assume property (@(posedge i_clk) 32'(i_own_hit.idx) < CONTEXTS + TOMBSTONES);

endmodule
