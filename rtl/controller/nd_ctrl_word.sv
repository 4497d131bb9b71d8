// Word-end decision

module nd_ctrl_word
  import nd_pkg::*;
  import nd_verify_pkg::*;
  import nd_controller_pkg::*;
#(
    parameter  int unsigned CONTEXTS = NUM_CTX,
    localparam int unsigned CTX_BITS = $clog2(CONTEXTS)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_take,
    input  word_stat_t                    i_word,
    input  logic         [  CTX_BITS-1:0] i_ctx,
    output logic                          o_hazard,
    output logic                          o_busy,
    input  logic         [    FRAC_W-1:0] i_sidelobe,
    input  logic         [ NEARFAR_W-1:0] i_nearfar      [NUM_CARRIERS],
    input  thr_t                          i_thr          [NUM_CARRIERS],
    input  wr_pos_t                       i_wr_pos       [NUM_CARRIERS],
    input  ctx_static_t                   i_static_rdata,
    input  ctx_dynamic_t                  i_dynamic_rdata,
    input  logic         [  CONTEXTS-1:0] i_live,
    input  logic         [  CONTEXTS-1:0] i_has_word,
    input  logic         [  CONTEXTS-1:0] i_gen,
    input  logic         [ CARRIER_W-1:0] i_carrier      [    CONTEXTS],
    input  logic         [     SIG_W-1:0] i_sig          [    CONTEXTS],
    input  logic         [HALF_POS_W-1:0] i_pos          [    CONTEXTS],
    input  logic         [    STAT_W-1:0] i_cpre_last    [    CONTEXTS],
    input  logic         [    STAT_W-1:0] i_cpre_scaled  [    CONTEXTS],
    input  logic         [    STAT_W-1:0] i_level        [    CONTEXTS],
    input  logic         [    STAT_W-1:0] i_level_scaled [    CONTEXTS],
    output logic                          o_apply,
    output logic                          o_ending,
    output logic         [  CTX_BITS-1:0] o_ctx,
    output dwell_e                        o_dwell,
    output ctx_dynamic_t                  o_dynamic,
    output ctx_static_t                   o_static,
    output logic         [    STAT_W-1:0] o_cpre,
    output logic         [    STAT_W-1:0] o_scaled,
    output logic         [    STAT_W-1:0] o_level,
    output logic         [    STAT_W-1:0] o_level_scaled,
    output logic         [ CARRIER_W-1:0] o_carrier,
    output logic         [     SIG_W-1:0] o_sig,
    output logic         [HALF_POS_W-1:0] o_pos,
    output logic         [CHIP_POS_W-1:0] o_expiry,
    output logic         [  CONTEXTS-1:0] o_rule_hit,
    output logic         [  CONTEXTS-1:0] o_dup_hit,
    output logic         [  CONTEXTS-1:0] o_nearfar_hit
);

  localparam int unsigned WORD_STAGES = 5;

  // Word stages
  logic [WORD_STAGES-1:0] word_valid_r;
  word_stat_t word1_r;
  logic word1_gen_r;
  logic word1_first_r;
  logic [CARRIER_W-1:0] word1_carrier_r;
  word_stat_t word2_r;
  logic word2_gen_r;
  logic [CARRIER_W-1:0] word2_carrier_r;
  ctx_static_t word2_static_r;
  ctx_dynamic_t word2_dynamic_r;
  thr_t word2_thr_r;
  logic [STAT_W-1:0] word2_cpre_r;
  logic [STAT_W-1:0] word2_cuw_r;
  logic [NEARFAR_W-1:0] word2_nearfar_r;
  word_stat_t word3_r;
  logic word3_gen_r;
  logic [CARRIER_W-1:0] word3_carrier_r;
  ctx_static_t word3_static_r;
  ctx_dynamic_t word3_dynamic_r;
  /* verilator lint_off UNUSEDSIGNAL */
  thr_t word3_thr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAT_W-1:0] word3_cpre_r;
  logic [STAT_W-1:0] word3_cuw_r;
  logic [NEARFAR_W-1:0] word3_nearfar_r;
  /* verilator lint_off UNUSEDSIGNAL */
  word_stat_t word4_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic word4_gen_r;
  logic [CARRIER_W-1:0] word4_carrier_r;
  ctx_static_t word4_static_r;
  ctx_dynamic_t word4_dynamic_r;
  logic [STAT_W-1:0] word4_noise_r;
  logic [STAT_W-1:0] word4_cpre_r;
  logic [STAT_W-1:0] word4_cuw_r;
  logic [STAT_W-1:0] word4_scaled_r;
  logic word4_cuw_pass_r;
  logic word4_cpre_pass_r;
  logic word4_running_r;
  logic word4_last_r;
  logic word4_md_over_r;
  logic [SIG_W-1:0] word4_sig_r;
  logic [HALF_POS_W-1:0] word4_pos_r;
  logic [STAT_W-1:0] word4_far_scaled_r;
  logic [STAT_W-1:0] word4_level_r;
  logic [STAT_W-1:0] word4_level_scaled_r;
  logic [FRAC_W-1:0] sidelobe_r;
  logic [CTX_BITS-1:0] word5_ctx_r;
  logic word5_gen_r;
  logic [CARRIER_W-1:0] word5_carrier_r;
  dwell_e word5_dwell_r;
  ctx_static_t word5_static_r;
  ctx_dynamic_t word5_dynamic_r;
  logic [STAT_W-1:0] word5_cpre_r;
  logic [STAT_W-1:0] word5_scaled_r;
  logic [CHIP_POS_W-1:0] word5_expiry_r;
  logic [CONTEXTS-1:0] word5_near_r;
  logic [SIG_W-1:0] word5_sig_r;
  logic [HALF_POS_W-1:0] word5_pos_r;
  logic [CONTEXTS-1:0] word5_wide_r;
  logic [STAT_W-1:0] word5_level_r;
  logic [STAT_W-1:0] word5_level_scaled_r;
  logic [CONTEXTS-1:0] word5_far_below_r;
  logic [CTX_BITS-1:0] word6_ctx_r;
  logic [CONTEXTS-1:0] word6_self_weak_r;
  logic [CONTEXTS-1:0] word6_other_weak_r;
  logic [CONTEXTS-1:0] word6_far_self_weak_r;
  logic [CONTEXTS-1:0] word6_far_other_weak_r;
  ctx_dynamic_t word1_init;
  ctx_dynamic_t word4_dynamic;
  dwell_e word4_dwell;
  logic [CONTEXTS-1:0] word4_near;
  logic [CONTEXTS-1:0] word4_wide;
  logic [HALF_POS_W-1:0] word4_mask;
  logic [CTX_BITS-1:0] word4_ctx;
  logic word4_rule_end;
  logic [STAT_W-1:0] word4_far_level;
  logic [STAT_W-1:0] word4_other_scaled[CONTEXTS];
  logic word5_apply;
  logic word5_rule_end;
  logic word5_far_block;
  logic word5_ending;
  logic [CONTEXTS-1:0] word6_self_hit;
  logic word6_active_r;
  logic word6_dup_self;
  logic [CONTEXTS-1:0] word6_far_party;
  logic word6_far_self;
  logic [CONTEXTS-1:0] word6_dup_hit;
  logic [CONTEXTS-1:0] word6_nearfar_hit;

  // Step the stage valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= '0;
    end else begin
      word_valid_r <= {word_valid_r[WORD_STAGES-2:0], i_take};
    end
  end

  // Hold a word whose context is still in the pipeline
  always_comb begin
    o_hazard = 1'b0;
    if (word_valid_r[0] && CTX_BITS'(word1_r.ctx) == i_ctx) o_hazard = 1'b1;
    if (word_valid_r[1] && CTX_BITS'(word2_r.ctx) == i_ctx) o_hazard = 1'b1;
    if (word_valid_r[2] && CTX_BITS'(word3_r.ctx) == i_ctx) o_hazard = 1'b1;
    if (word_valid_r[3] && CTX_BITS'(word4_r.ctx) == i_ctx) o_hazard = 1'b1;
    if (word_valid_r[4] && word5_ctx_r == i_ctx) o_hazard = 1'b1;
  end

  // Report any word whose end is not yet decided
  assign o_busy = word_valid_r != '0 || word6_active_r;

  // Capture the record and context flags
  always_ff @(posedge i_clk) begin
    word1_r         <= i_word;
    word1_gen_r     <= i_gen[i_ctx];
    word1_first_r   <= !i_has_word[i_ctx];
    word1_carrier_r <= i_carrier[i_ctx];
  end

  // A first word starts from PW = 1 and empty accumulators
  always_comb begin
    word1_init    = '0;
    word1_init.pw = PW_W'(1);
  end

  // Take the first level of the maxima and the thresholds in force
  always_ff @(posedge i_clk) begin
    word2_r         <= word1_r;
    word2_gen_r     <= word1_gen_r;
    word2_carrier_r <= word1_carrier_r;
    word2_static_r  <= i_static_rdata;
    word2_dynamic_r <= word1_first_r ? word1_init : i_dynamic_rdata;
    word2_thr_r     <= i_thr[word1_carrier_r];
    word2_cpre_r    <= (word1_r.t_ontime > word1_r.t_early) ? word1_r.t_ontime : word1_r.t_early;
    word2_cuw_r     <= (word1_r.u_ontime > word1_r.u_early) ? word1_r.u_ontime : word1_r.u_early;
    word2_nearfar_r <= i_nearfar[word1_carrier_r];
  end

  // Form the Cpre and CUW statistics
  always_ff @(posedge i_clk) begin
    word3_r         <= word2_r;
    word3_gen_r     <= word2_gen_r;
    word3_carrier_r <= word2_carrier_r;
    word3_static_r  <= word2_static_r;
    word3_dynamic_r <= word2_dynamic_r;
    word3_thr_r     <= word2_thr_r;
    word3_cpre_r    <= (word2_r.t_late > word2_cpre_r) ? word2_r.t_late : word2_cpre_r;
    word3_cuw_r     <= (word2_r.u_late > word2_cuw_r) ? word2_r.u_late : word2_cuw_r;
    word3_nearfar_r <= word2_nearfar_r;
  end

  // Register the sidelobe factor, because its multiply fills the stage
  always_ff @(posedge i_clk) begin
    sidelobe_r <= i_sidelobe;
  end

  // Compare with the thresholds and scale for the sidelobe and near-far tests. A CUW word must
  // also beat its own Cpre statistic, because an ordinary word of a strong preamble can pass
  // Th_CUW on the CUW code.
  always_ff @(posedge i_clk) begin
    word4_r           <= word3_r;
    word4_gen_r       <= word3_gen_r;
    word4_carrier_r   <= word3_carrier_r;
    word4_static_r    <= word3_static_r;
    word4_dynamic_r   <= word3_dynamic_r;
    word4_noise_r     <= word3_thr_r.noise;
    word4_cpre_r      <= word3_cpre_r;
    word4_cuw_r       <= word3_cuw_r;
    word4_scaled_r    <= STAT_W'((40'(sidelobe_r) * 40'(word3_cpre_r)) >> 8);
    word4_cuw_pass_r  <= (word3_cuw_r > word3_thr_r.cuw) && (word3_cuw_r > word3_cpre_r);
    word4_cpre_pass_r <= word3_cpre_r > word3_thr_r.ver;
    word4_running_r   <= word3_cpre_r > word3_thr_r.cpre;
    word4_last_r      <= word3_r.word == word3_static_r.r;
    word4_md_over_r   <= (word3_dynamic_r.md + 1'b1) > PW_W'(word3_static_r.nmd);
    word4_sig_r       <= i_sig[CTX_BITS'(word3_r.ctx)];
    word4_pos_r       <= i_pos[CTX_BITS'(word3_r.ctx)];
  end

  // Read the Cpre level and scale the new one
  always_ff @(posedge i_clk) begin
    word4_far_scaled_r   <= nearfar_scale(word3_nearfar_r, word3_cpre_r);
    word4_level_r        <= i_level[CTX_BITS'(word3_r.ctx)];
    word4_level_scaled_r <= i_level_scaled[CTX_BITS'(word3_r.ctx)];
  end

  // Apply the dwell rules and accumulate. A last word above Th_Cpre that fails the CUW test ends
  // the context as a running reject, with no report or tombstone, so that the search can still
  // find the rest of the preamble. Th_ver would also end on the noise of a missed unique word.
  always_comb begin
    if (word4_cuw_pass_r) begin
      word4_dwell = DWELL_PTI;
    end else if (word4_last_r && word4_running_r) begin
      word4_dwell = DWELL_RUNNING;
    end else if (word4_last_r) begin
      word4_dwell = DWELL_MDP;
    end else if (word4_cpre_pass_r) begin
      word4_dwell = DWELL_PASS;
    end else if (word4_md_over_r) begin
      word4_dwell = DWELL_REJECT;
    end else begin
      word4_dwell = DWELL_MISS;
    end
  end

  always_comb begin
    word4_dynamic       = word4_dynamic_r;
    word4_dynamic.noise = word4_noise_r;
    word4_dynamic.cuw   = word4_cuw_r;
    if (word4_dwell == DWELL_PTI) begin
      word4_dynamic.acc_early  = add_sat_u(word4_dynamic_r.acc_early, word4_r.u_early);
      word4_dynamic.acc_ontime = add_sat_u(word4_dynamic_r.acc_ontime, word4_r.u_ontime);
      word4_dynamic.acc_late   = add_sat_u(word4_dynamic_r.acc_late, word4_r.u_late);
      word4_dynamic.acc_dp_re  = add_dp(word4_dynamic_r.acc_dp_re, word4_r.su_re);
      word4_dynamic.acc_dp_im  = add_dp(word4_dynamic_r.acc_dp_im, word4_r.su_im);
    end else if (word4_dwell == DWELL_PASS) begin
      word4_dynamic.pw         = word4_dynamic_r.pw + 1'b1;
      word4_dynamic.cpre       = word4_cpre_r;
      word4_dynamic.acc_early  = add_sat_u(word4_dynamic_r.acc_early, word4_r.t_early);
      word4_dynamic.acc_ontime = add_sat_u(word4_dynamic_r.acc_ontime, word4_r.t_ontime);
      word4_dynamic.acc_late   = add_sat_u(word4_dynamic_r.acc_late, word4_r.t_late);
      word4_dynamic.acc_dp_re  = add_dp(word4_dynamic_r.acc_dp_re, word4_r.s_re);
      word4_dynamic.acc_dp_im  = add_dp(word4_dynamic_r.acc_dp_im, word4_r.s_im);
    end else if (word4_dwell == DWELL_MISS || word4_dwell == DWELL_REJECT) begin
      word4_dynamic.md = word4_dynamic_r.md + 1'b1;
    end
  end

  // Find live neighbours of other signatures for convergence
  assign word4_ctx  = CTX_BITS'(word4_r.ctx);
  assign word4_mask = pos_mask(word4_static_r.nw);

  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      word4_near[i] = i_live[i] && i_has_word[i] && (CTX_BITS'(i) != word4_ctx) &&
          i_carrier[i] == word4_carrier_r && i_sig[i] != word4_sig_r &&
          pos_within(i_pos[i], word4_pos_r, word4_mask, 2);
    end
  end

  // Find live contexts of any signature within the near-far reach, first-word ones included
  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      word4_wide[i] = i_live[i] && (CTX_BITS'(i) != word4_ctx) &&
          i_carrier[i] == word4_carrier_r && pos_within(i_pos[i], word4_pos_r, word4_mask,
                                                        NEARFAR_SPAN);
    end
  end

  // Compare the level with the near-far value of every context, ahead of any ending. An ending
  // word leaves the level as it was. The value of the word one stage ahead is taken from that
  // word, because it is written in this cycle. A commit waits for the stages to empty, so it
  // writes no value meanwhile.
  assign word4_rule_end  = word4_cuw_pass_r || word4_last_r;
  assign word4_far_level = (word4_cpre_pass_r && !word4_rule_end) ? word4_cpre_r : word4_level_r;

  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      word4_other_scaled[i] = i_level_scaled[i];
      if (word_valid_r[4] && word5_ctx_r == CTX_BITS'(i) && i_gen[i] == word5_gen_r) begin
        word4_other_scaled[i] = word5_level_scaled_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < CONTEXTS; i++) begin
      word5_far_below_r[i] <= word4_far_level < word4_other_scaled[i];
    end
  end

  always_ff @(posedge i_clk) begin
    word5_ctx_r <= word4_ctx;
    word5_gen_r <= word4_gen_r;
    word5_carrier_r <= word4_carrier_r;
    word5_dwell_r <= word4_dwell;
    word5_static_r <= word4_static_r;
    word5_dynamic_r <= word4_dynamic;
    word5_cpre_r <= word4_cpre_r;
    word5_scaled_r <= word4_scaled_r;
    word5_expiry_r <= i_wr_pos[word4_carrier_r].chip + CHIP_POS_W'({nw_chips(
        word4_static_r.nw
    ), 1'b0});
    word5_near_r <= word4_near;
    word5_sig_r <= word4_sig_r;
    word5_pos_r <= word4_pos_r;
    word5_wide_r <= word4_wide;
    word5_level_r <= word4_cpre_pass_r ? word4_cpre_r : word4_level_r;
    word5_level_scaled_r <= word4_cpre_pass_r ? word4_far_scaled_r : word4_level_scaled_r;
  end

  // Write back, end by rule and compare with the neighbours

  // Drop a word whose context the word ahead of it ends in this cycle, because that word end
  // came first
  assign word5_apply = word_valid_r[4] && i_live[word5_ctx_r] &&
      (i_gen[word5_ctx_r] == word5_gen_r) && !word6_dup_hit[word5_ctx_r] &&
      !word6_nearfar_hit[word5_ctx_r];
  assign word5_rule_end = word5_apply && (word5_dwell_r == DWELL_PTI || word5_dwell_r == DWELL_MDP);
  assign o_dynamic = word5_dynamic_r;

  // Turn a PTI or MDP ending into a near-far reject when the level is below the near-far value
  // of a context in reach. A context the word ahead ends in this cycle no longer counts.
  assign word5_far_block = |(word5_wide_r & word5_far_below_r & i_live & ~word6_dup_hit &
                             ~word6_nearfar_hit);
  assign word5_ending = word5_rule_end && !word5_far_block;

  always_comb begin
    o_rule_hit = '0;
    if (word5_apply && (word5_ending || word5_dwell_r == DWELL_REJECT ||
                        word5_dwell_r == DWELL_RUNNING)) begin
      o_rule_hit[word5_ctx_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    word6_ctx_r <= word5_ctx_r;
    for (int i = 0; i < CONTEXTS; i++) begin
      word6_self_weak_r[i] <= word5_near_r[i] && (word5_cpre_r < i_cpre_scaled[i]);
      word6_other_weak_r[i] <= word5_near_r[i] && (i_cpre_last[i] < word5_scaled_r);
      word6_far_self_weak_r[i] <= word5_wide_r[i] && word5_far_below_r[i];
      word6_far_other_weak_r[i] <= word5_wide_r[i] && (i_level[i] < word5_level_scaled_r);
    end
  end

  // End the weaker of a converged pair as a duplicate. A context weaker than any neighbour
  // ends alone, otherwise every neighbour weaker than it ends.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word6_active_r <= 1'b0;
    end else begin
      word6_active_r <= word5_apply && (word5_dwell_r == DWELL_PASS || word5_dwell_r == DWELL_MISS);
    end
  end

  // Leave out neighbours that have ended since the neighbours were found
  always_comb begin
    word6_dup_self = |(word6_self_weak_r & i_live);
    word6_self_hit = '0;
    word6_self_hit[word6_ctx_r] = 1'b1;
    word6_dup_hit = '0;
    if (word6_active_r) begin
      word6_dup_hit = word6_dup_self ? word6_self_hit : word6_other_weak_r & i_live;
    end
  end

  // End each side of a near-far pair that is weaker than the other's scaled level, among the
  // contexts the duplicate check leaves live. A context it ends as a duplicate keeps that reason.
  always_comb begin
    word6_far_party = i_live & ~word6_other_weak_r;
    word6_far_self = |(word6_far_self_weak_r & word6_far_party);
    word6_nearfar_hit = '0;
    if (word6_active_r && !word6_dup_self) begin
      word6_nearfar_hit = word6_far_other_weak_r & word6_far_party;
      if (word6_far_self) word6_nearfar_hit[word6_ctx_r] = 1'b1;
    end
  end

  // Add the reject that replaces an ending
  always_comb begin
    o_dup_hit     = word6_dup_hit;
    o_nearfar_hit = word6_nearfar_hit;
    if (word5_rule_end && word5_far_block) o_nearfar_hit[word5_ctx_r] = 1'b1;
  end

  // Hand the decided word to the parent
  assign o_apply        = word5_apply;
  assign o_ending       = word5_ending;
  assign o_ctx          = word5_ctx_r;
  assign o_dwell        = word5_dwell_r;
  assign o_static       = word5_static_r;
  assign o_cpre         = word5_cpre_r;
  assign o_scaled       = word5_scaled_r;
  assign o_level        = word5_level_r;
  assign o_level_scaled = word5_level_scaled_r;
  assign o_carrier      = word5_carrier_r;
  assign o_sig          = word5_sig_r;
  assign o_pos          = word5_pos_r;
  assign o_expiry       = word5_expiry_r;

`ifndef SYNTHESIS
`ifndef FORMAL
  // Check that the on-time sum never wraps. The bound holds because the verification unit sends
  // each word of a context once, which the proof harness's free word input does not, so the
  // check stays out of the proof.
  logic signed [ACC_DP_W:0] word4_exact_re;
  logic signed [ACC_DP_W:0] word4_exact_im;
  always_comb begin
    word4_exact_re = (ACC_DP_W + 1)'(word4_dynamic_r.acc_dp_re) +
        (ACC_DP_W + 1)'(word4_dwell == DWELL_PTI ? word4_r.su_re : word4_r.s_re);
    word4_exact_im = (ACC_DP_W + 1)'(word4_dynamic_r.acc_dp_im) +
        (ACC_DP_W + 1)'(word4_dwell == DWELL_PTI ? word4_r.su_im : word4_r.s_im);
  end

  a_dp_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_valid_r[3] && (word4_dwell == DWELL_PTI || word4_dwell == DWELL_PASS) |->
      word4_exact_re == (ACC_DP_W + 1)'(word4_dynamic.acc_dp_re) &&
      word4_exact_im == (ACC_DP_W + 1)'(word4_dynamic.acc_dp_im));
`endif
`endif

endmodule
