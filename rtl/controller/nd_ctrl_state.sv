// Context life cycle

module nd_ctrl_state
  import nd_pkg::*;
  import nd_controller_pkg::*;
#(
    parameter  int unsigned CONTEXTS = NUM_CTX,
    localparam int unsigned CTX_BITS = $clog2(CONTEXTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only the enable and N_W fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t i_cfg       [NUM_CARRIERS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_glb_enable,
    input logic         i_restart   [NUM_CARRIERS],

    input logic i_alloc_commit,
    input logic [CTX_BITS-1:0] i_alloc_ctx,
    input logic i_alloc_paired,
    // Only the ownership fields of the candidate are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cand_t i_alloc_cand,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic i_word_apply,
    input logic i_word_ending,
    input logic [CTX_BITS-1:0] i_word_ctx,
    input dwell_e i_word_dwell,
    input logic [PW_W-1:0] i_word_pw,

    input logic [CONTEXTS-1:0] i_rule_hit,
    input logic [CONTEXTS-1:0] i_dup_hit,
    input logic [CONTEXTS-1:0] i_nearfar_hit,
    input logic [CONTEXTS-1:0] i_displace_hit,
    input logic i_timeout_valid,
    input logic [CTX_BITS-1:0] i_timeout_ctx,

    input logic i_retired_valid,
    input logic [CTX_W-1:0] i_retired,
    input logic i_ending_valid,
    input logic i_ending_ready,
    input logic [CTX_W-1:0] i_ending_ctx,

    output logic [CONTEXTS-1:0] o_live,
    output logic [CONTEXTS-1:0] o_busy,
    output logic [CONTEXTS-1:0] o_gen,
    output logic [CONTEXTS-1:0] o_has_word,
    output logic [CONTEXTS-1:0] o_displaceable,
    output logic [CONTEXTS-1:0] o_paired,
    output logic [CONTEXTS-1:0] o_restart_hit,
    output logic [CARRIER_W-1:0] o_carrier[CONTEXTS],
    output logic [SIG_W-1:0] o_sig[CONTEXTS],
    output logic [HALF_POS_W-1:0] o_pos[CONTEXTS],
    output ending_e o_end_kind[CONTEXTS],

    output logic o_ctx_kill_valid,
    output logic [CTX_W-1:0] o_ctx_kill,
    output evt_t o_evt_pti,
    output evt_t o_evt_mdp,
    output evt_t o_evt_reject
);

  // Context state
  logic [CONTEXTS-1:0] live_r;
  logic [CONTEXTS-1:0] busy_r;
  logic [CONTEXTS-1:0] gen_r;
  logic [CONTEXTS-1:0] has_word_r;
  logic [CONTEXTS-1:0] displaceable_r;
  logic [CONTEXTS-1:0] kill_pending_r;
  logic [CONTEXTS-1:0] killed_r;
  logic [CONTEXTS-1:0] retired_r;
  logic [CONTEXTS-1:0] report_wait_r;
  logic [CONTEXTS-1:0] paired_r;
  ending_e end_kind_r[CONTEXTS];

  // The reject reason is kept for debug and the testbench, because no port carries it
  /* verilator lint_off UNUSEDSIGNAL */
  reason_e end_reason_r[CONTEXTS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CARRIER_W-1:0] carrier_r[CONTEXTS];
  logic [SIG_W-1:0] sig_r[CONTEXTS];
  logic [HALF_POS_W-1:0] pos_r[CONTEXTS];

  // Ending sources
  logic [CONTEXTS-1:0] restart_hit;
  logic [CONTEXTS-1:0] timeout_hit;
  logic [CONTEXTS-1:0] end_now;
  logic [CONTEXTS-1:0] free_now;

  // Kill issue
  logic kill_any;
  logic [CTX_BITS-1:0] kill_ctx;
  logic kill_valid_r;
  logic [CTX_BITS-1:0] kill_ctx_r;
  logic evt_pti_valid_r;
  logic evt_mdp_valid_r;
  logic evt_reject_valid_r;
  logic [CARRIER_W-1:0] evt_carrier_r;

  // Lowest set bit of a context vector
  function automatic logic [CTX_BITS-1:0] lowest(logic [CONTEXTS-1:0] v);
    logic [CTX_BITS-1:0] idx;
    idx = '0;
    for (int i = CONTEXTS - 1; i >= 0; i--) begin
      if (v[i]) begin
        idx = CTX_BITS'(i);
      end
    end
    return idx;
  endfunction

  // Collect endings of every source
  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      restart_hit[i] = live_r[i] && i_restart[carrier_r[i]];
    end
  end

  always_comb begin
    timeout_hit = '0;
    if (i_timeout_valid) begin
      timeout_hit[i_timeout_ctx] = 1'b1;
    end
  end

  always_comb begin
    end_now  = live_r & (restart_hit | i_rule_hit | i_dup_hit | i_nearfar_hit | i_displace_hit |
        timeout_hit);
    free_now = busy_r & ~live_r & killed_r & retired_r & ~report_wait_r;
  end

  // Record each ending. A restart wins over the rules, the rules over a duplicate, a duplicate
  // over a near-far reject, that over a displacement, and that over a timeout.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < CONTEXTS; i++) begin
      if (end_now[i]) begin
        if (restart_hit[i]) begin
          end_kind_r[i] <= END_REJECT;
          end_reason_r[i] <= (i_glb_enable && i_cfg[carrier_r[i]].enable) ?
              REASON_RECONFIGURED : REASON_DISABLED;
        end else if (i_rule_hit[i]) begin
          end_kind_r[i]   <= (i_word_dwell == DWELL_PTI) ? END_PTI :
              (i_word_dwell == DWELL_MDP) ? END_MDP : END_REJECT;
          end_reason_r[i] <= i_word_ending ? REASON_NONE :
              (i_word_dwell == DWELL_RUNNING) ? REASON_RUNNING : REASON_MISSED;
        end else if (i_dup_hit[i]) begin
          end_kind_r[i]   <= END_REJECT;
          end_reason_r[i] <= REASON_DUPLICATE;
        end else if (i_nearfar_hit[i]) begin
          end_kind_r[i]   <= END_REJECT;
          end_reason_r[i] <= REASON_NEARFAR;
        end else if (i_displace_hit[i]) begin
          end_kind_r[i]   <= END_REJECT;
          end_reason_r[i] <= REASON_DISPLACED;
        end else begin
          end_kind_r[i]   <= END_REJECT;
          end_reason_r[i] <= REASON_TIMEOUT;
        end
      end
    end
  end

  // Step the context life cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r         <= '0;
      busy_r         <= '0;
      gen_r          <= '0;
      has_word_r     <= '0;
      displaceable_r <= '0;
      kill_pending_r <= '0;
      killed_r       <= '0;
      retired_r      <= '0;
      report_wait_r  <= '0;
    end else begin
      for (int i = 0; i < CONTEXTS; i++) begin
        if (i_alloc_commit && i_alloc_ctx == CTX_BITS'(i)) begin
          live_r[i]         <= 1'b1;
          busy_r[i]         <= 1'b1;
          gen_r[i]          <= !gen_r[i];
          has_word_r[i]     <= 1'b0;
          displaceable_r[i] <= 1'b0;
          kill_pending_r[i] <= 1'b0;
          killed_r[i]       <= 1'b0;
          retired_r[i]      <= 1'b0;
          report_wait_r[i]  <= 1'b0;
        end else begin
          if (i_word_apply && i_word_ctx == CTX_BITS'(i)) begin
            has_word_r[i]     <= 1'b1;
            displaceable_r[i] <= i_word_dwell == DWELL_MISS && i_word_pw == PW_W'(1);
          end
          if (end_now[i]) begin
            live_r[i]         <= 1'b0;
            displaceable_r[i] <= 1'b0;
            kill_pending_r[i] <= 1'b1;
            report_wait_r[i]  <= i_word_ending && i_rule_hit[i] && !restart_hit[i];
          end
          if (kill_valid_r && kill_ctx_r == CTX_BITS'(i)) begin
            kill_pending_r[i] <= 1'b0;
            killed_r[i]       <= 1'b1;
          end
          if (i_retired_valid && CTX_BITS'(i_retired) == CTX_BITS'(i)) begin
            retired_r[i] <= 1'b1;
          end
          if (i_ending_valid && i_ending_ready && i_ending_ctx == CTX_W'(i)) begin
            report_wait_r[i] <= 1'b0;
          end
          if (free_now[i]) begin
            busy_r[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Record the weight. A paired context belongs to its primary, so only a restart of the
  // primary ends it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paired_r <= '0;
    end else if (i_alloc_commit) begin
      paired_r[i_alloc_ctx] <= i_alloc_paired;
    end
  end

  // Record ownership fields
  always_ff @(posedge i_clk) begin
    if (i_alloc_commit) begin
      carrier_r[i_alloc_ctx] <= i_alloc_cand.carrier;
      sig_r[i_alloc_ctx]     <= i_alloc_cand.sig;
      pos_r[i_alloc_ctx]     <= i_alloc_cand.pos;
    end
  end

  // Send one kill a cycle and count the ending
  assign kill_any = |(kill_pending_r & ~(kill_valid_r ? (CONTEXTS'(1) << kill_ctx_r) : '0));
  assign kill_ctx = lowest(kill_pending_r & ~(kill_valid_r ? (CONTEXTS'(1) << kill_ctx_r) : '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_valid_r       <= 1'b0;
      evt_pti_valid_r    <= 1'b0;
      evt_mdp_valid_r    <= 1'b0;
      evt_reject_valid_r <= 1'b0;
    end else begin
      kill_valid_r       <= kill_any;
      evt_pti_valid_r    <= kill_any && end_kind_r[kill_ctx] == END_PTI;
      evt_mdp_valid_r    <= kill_any && end_kind_r[kill_ctx] == END_MDP;
      evt_reject_valid_r <= kill_any && end_kind_r[kill_ctx] == END_REJECT;
    end
  end

  always_ff @(posedge i_clk) begin
    kill_ctx_r    <= kill_ctx;
    evt_carrier_r <= carrier_r[kill_ctx];
  end

  assign o_ctx_kill_valid = kill_valid_r;
  assign o_ctx_kill       = CTX_W'(kill_ctx_r);
  assign o_evt_pti        = '{valid: evt_pti_valid_r, carrier: evt_carrier_r, amount: 8'd1};
  assign o_evt_mdp        = '{valid: evt_mdp_valid_r, carrier: evt_carrier_r, amount: 8'd1};
  assign o_evt_reject     = '{valid: evt_reject_valid_r, carrier: evt_carrier_r, amount: 8'd1};

  // Publish the state
  assign o_live           = live_r;
  assign o_busy           = busy_r;
  assign o_gen            = gen_r;
  assign o_has_word       = has_word_r;
  assign o_displaceable   = displaceable_r;
  assign o_paired         = paired_r;
  assign o_restart_hit    = restart_hit;
  assign o_carrier        = carrier_r;
  assign o_sig            = sig_r;
  assign o_pos            = pos_r;
  assign o_end_kind       = end_kind_r;

`ifndef SYNTHESIS
  logic own_overlap;

  // Flag two live contexts owning one position
  always_comb begin
    own_overlap = 1'b0;
    for (int i = 0; i < CONTEXTS; i++) begin
      for (int j = i + 1; j < CONTEXTS; j++) begin
        if (live_r[i] && live_r[j] && carrier_r[i] == carrier_r[j] && sig_r[i] == sig_r[j] &&
            !i_restart[carrier_r[i]] &&
            pos_within(
                pos_r[i], pos_r[j], pos_mask(i_cfg[carrier_r[i]].nw), 2
            )) begin
          own_overlap = 1'b1;
        end
      end
    end
  end

  // Check ownership and the invariants that make it inductive, in the form the proof takes
  a_own_exclusive :
  assert property (@(posedge i_clk) !i_rst_n || !own_overlap);
  a_live_busy :
  assert property (@(posedge i_clk) !i_rst_n || (live_r & ~busy_r) == '0);

  // Check a displaced context was displaceable and had no word end in flight
  a_displaceable_live :
  assert property (@(posedge i_clk) !i_rst_n || (displaceable_r & ~live_r) == '0);
  a_displace_displaceable :
  assert property (@(posedge i_clk) !i_rst_n || (i_displace_hit & ~displaceable_r) == '0);

`ifndef FORMAL
  // Check each context ends once and is freed once
  for (genvar i = 0; i < CONTEXTS; i++) begin : g_ctx_checks
    a_end_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        end_now[i] |-> busy_r[i] && !kill_pending_r[i] && !killed_r[i]);
    a_free_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        free_now[i] |-> !kill_pending_r[i] && !live_r[i]);
  end

  // Check the kill, retire and estimator handshakes
  a_kill_ended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctx_kill_valid |-> busy_r[o_ctx_kill] && !live_r[o_ctx_kill] && !killed_r[o_ctx_kill]);
  a_retire_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retired_valid |-> !retired_r[i_retired] &&
      (killed_r[i_retired] || (o_ctx_kill_valid && o_ctx_kill == i_retired)));
  a_report_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ending_valid |-> report_wait_r[i_ending_ctx] && busy_r[i_ending_ctx]);
`endif
`endif

endmodule
