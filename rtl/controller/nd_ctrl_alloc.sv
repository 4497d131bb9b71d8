// Context allocation

module nd_ctrl_alloc
  import nd_pkg::*;
  import nd_verify_pkg::*;
  import nd_controller_pkg::*;
#(
    parameter  int unsigned CONTEXTS     = NUM_CTX,
    parameter  int unsigned TOMBSTONES   = NUM_TOMBS,
    parameter  int unsigned NW_SHIFT_MIN = 10,
    parameter  int unsigned WEIGHT_LIMIT = MAX_WEIGHT * CONTEXTS / NUM_CTX,
    localparam int unsigned CTX_BITS     = $clog2(CONTEXTS),
    localparam int unsigned SUM_W        = $clog2(2 * CONTEXTS + 3)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_run,
    input  carrier_cfg_t                  i_cfg           [       NUM_CARRIERS],
    input  logic                          i_restart       [       NUM_CARRIERS],
    input  wr_pos_t                       i_wr_pos        [       NUM_CARRIERS],
    input  cand_t                         i_cand,
    output logic                          o_cand_ready,
    input  own_t                          i_own           [CONTEXTS+TOMBSTONES],
    input  logic         [  CONTEXTS-1:0] i_busy,
    input  logic         [  CONTEXTS-1:0] i_live,
    input  logic         [  CONTEXTS-1:0] i_paired,
    input  logic         [  CONTEXTS-1:0] i_displaceable,
    input  logic                          i_word_busy,
    output logic                          o_commit,
    output logic         [  CTX_BITS-1:0] o_ctx,
    output logic                          o_paired,
    output cand_t                         o_cand,
    output carrier_cfg_t                  o_cfg,
    output logic         [CHIP_POS_W-1:0] o_span,
    output logic         [    STAT_W-1:0] o_scaled,
    output ctx_static_t                   o_static,
    output logic         [  CONTEXTS-1:0] o_displace,
    output ctx_init_t                     o_ctx_init,
    output logic                          o_ctx_init_valid,
    output evt_t                          o_evt_drop_cand
);

  // Allocation state
  alloc_state_e                  state_r;
  logic                          restart_r;
  logic                          accept_commit_r;
  logic                          accept_drop_r;

  // Candidates and configurations are staged whole, and not every field is used after stage A
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t                         a_r;
  cand_t                         b_r;
  carrier_cfg_t                  b_cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          b_owned_r;
  logic                          b_free_r;
  logic                          b_paired_r;
  logic         [  CTX_BITS-1:0] b_ctx_r;
  logic         [CHIP_POS_W-1:0] b_base_r;
  logic         [CHIP_POS_W-1:0] b_created_r;
  logic         [CHIP_POS_W-1:0] b_span_r;
  logic         [    STAT_W-1:0] c_scaled_r;
  carrier_cfg_t                  a_cfg;
  logic         [HALF_POS_W-1:0] a_mask;
  logic                          a_owned;
  logic                          a_free;
  logic                          a_paired;
  logic         [  CTX_BITS-1:0] a_ctx;
  logic                          commit;
  logic                          restart;
  logic                          drop_restart;

  // Live weight
  logic         [  CONTEXTS-1:0] live_seen_r;
  logic         [     SUM_W-1:0] weight_r;
  logic         [     SUM_W-1:0] need;
  logic                          weight_exact;
  logic                          fits;
  logic                          lacks_two;

  // Displacement
  logic         [  CONTEXTS-1:0] sampled;
  logic         [  CONTEXTS-1:0] first;
  logic         [  CONTEXTS-1:0] second;
  logic         [  CONTEXTS-1:0] wait_row_r;
  logic                          first_paired;
  logic                          take_second;
  logic                          can_fit;
  logic                          settled;
  logic                          displace_valid;

  // Start and verification outputs
  logic                          ctx_init_valid_r;
  ctx_init_t                     ctx_init_r;
  logic                          evt_drop_valid_r;
  logic         [ CARRIER_W-1:0] evt_drop_carrier_r;

  // Decide on a candidate before it is accepted, so that it can wait for a context to be
  // freed or displaced. One candidate is in flight, so each one sees the last in the table.
  assign o_cand_ready = state_r == ALLOC_ACCEPT;
  assign restart      = restart_r || i_restart[a_r.carrier];
  assign drop_restart = state_r == ALLOC_ACCEPT && accept_commit_r && restart;

  // Check ownership and find the lowest free context
  assign a_cfg        = i_cfg[a_r.carrier];
  assign a_mask       = pos_mask(a_cfg.nw);

  always_comb begin
    a_owned = 1'b0;
    for (int i = 0; i < CONTEXTS + TOMBSTONES; i++) begin
      if (i_own[i].valid && i_own[i].carrier == a_r.carrier && i_own[i].sig == a_r.sig && pos_within(
              i_own[i].pos, a_r.pos, a_mask, 2
          )) begin
        a_owned = 1'b1;
      end
    end
  end

  always_comb begin
    a_ctx = '0;
    for (int i = CONTEXTS - 1; i >= 0; i--) begin
      if (!i_busy[i]) a_ctx = CTX_BITS'(i);
    end
  end

  assign a_free   = i_busy != '1;

  // Mark a candidate of a paired primary, which weighs two
  assign a_paired = a_cfg.pair && !is_secondary(a_r.carrier, a_cfg);

  // Sum the weights of the live contexts in a tree
  function automatic logic [SUM_W-1:0] weight_sum(logic [CONTEXTS-1:0] live,
                                                  logic [CONTEXTS-1:0] paired);
    logic [SUM_W-1:0] part[CONTEXTS];
    for (int i = 0; i < CONTEXTS; i++) begin
      part[i] = live[i] ? (paired[i] ? SUM_W'(2) : SUM_W'(1)) : '0;
    end
    for (int step = 1; step < CONTEXTS; step = step * 2) begin
      for (int i = 0; i + step < CONTEXTS; i = i + 2 * step) begin
        part[i] = part[i] + part[i+step];
      end
    end
    return part[0];
  endfunction

  // Register the live weight with the live flags it was formed from. A weight is exact while
  // the flags still equal that copy, and otherwise too high, since only this unit adds a
  // context and the flags lag its commit by one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_seen_r <= '0;
      weight_r    <= '0;
    end else begin
      live_seen_r <= i_live;
      weight_r    <= weight_sum(i_live, i_paired);
    end
  end

  assign weight_exact = i_live == live_seen_r;
  assign need = b_paired_r ? SUM_W'(2) : SUM_W'(1);
  assign fits = weight_r + need <= SUM_W'(WEIGHT_LIMIT);
  assign lacks_two = weight_r + need > SUM_W'(WEIGHT_LIMIT + 1);

  // Step the allocation. A candidate that does not fit in the live weight looks for contexts to
  // displace, and one that fits but finds every context busy waits for one that has ended. A
  // candidate whose carrier restarts from the cycle it is presented is dropped and counted. A
  // free context is committed only with no word end in flight, so that a word end meets
  // exactly the contexts created before its statistics reached the controller.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ALLOC_IDLE;
      restart_r       <= 1'b0;
      accept_commit_r <= 1'b0;
      accept_drop_r   <= 1'b0;
    end else begin
      if (state_r == ALLOC_IDLE) begin
        restart_r <= i_run && i_cand.valid && i_restart[i_cand.carrier];
      end else begin
        restart_r <= restart;
      end
      case (state_r)
        ALLOC_IDLE: begin
          if (i_run && i_cand.valid) state_r <= ALLOC_CHECK;
        end
        ALLOC_CHECK: begin
          state_r <= ALLOC_DECIDE;
        end
        ALLOC_DECIDE: begin
          accept_commit_r <= 1'b0;
          accept_drop_r   <= 1'b0;
          if (restart) begin
            accept_drop_r <= 1'b1;
            state_r       <= ALLOC_ACCEPT;
          end else if (b_owned_r) begin
            state_r <= ALLOC_ACCEPT;
          end else if (!fits) begin
            state_r <= ALLOC_DISPLACE;
          end else if (b_free_r) begin
            if (!i_word_busy) begin
              accept_commit_r <= 1'b1;
              state_r         <= ALLOC_ACCEPT;
            end
          end else begin
            state_r <= ALLOC_WAIT;
          end
        end
        ALLOC_ACCEPT: begin
          accept_commit_r <= 1'b0;
          accept_drop_r   <= 1'b0;
          state_r         <= ALLOC_IDLE;
        end
        ALLOC_WAIT: begin
          if (restart || (i_busy != '1 && (i_busy & wait_row_r) == '0)) state_r <= ALLOC_CHECK;
        end
        ALLOC_DISPLACE: begin
          if (restart || (weight_exact && fits)) begin
            state_r <= ALLOC_WAIT;
          end else if (weight_exact && settled) begin
            if (can_fit) begin
              state_r <= ALLOC_WAIT;
            end else begin
              accept_commit_r <= 1'b0;
              accept_drop_r   <= 1'b1;
              state_r         <= ALLOC_ACCEPT;
            end
          end
        end
        default: state_r <= ALLOC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ALLOC_IDLE) begin
      a_r <= i_cand;
    end
    b_r         <= a_r;
    b_owned_r   <= a_owned;
    b_free_r    <= a_free;
    b_paired_r  <= a_paired;
    b_ctx_r     <= a_ctx;
    b_cfg_r     <= a_cfg;
    b_base_r    <= a_r.start_chip + CHIP_POS_W'(nw_chips(a_cfg.nw));
    b_created_r <= i_wr_pos[a_r.carrier].chip;
    b_span_r    <= CHIP_POS_W'(a_cfg.r + 1'b1) << (NW_SHIFT_MIN + 32'(a_cfg.nw));
  end

  // Scale the search statistic for the near-far check. The candidate is held from stage B
  // on, so the product is ready when the context is committed.
  always_ff @(posedge i_clk) begin
    c_scaled_r <= nearfar_scale(b_cfg_r.nearfar, b_r.t);
  end

  // Commit the context unless owned or restarted meanwhile
  assign commit = state_r == ALLOC_ACCEPT && accept_commit_r && !b_owned_r && !restart;

  // Find the two lowest displaceable contexts
  nd_ctrl_displace #(
      .CONTEXTS(CONTEXTS)
  ) u_displace (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_displaceable(i_displaceable),
      .o_sampled     (sampled),
      .o_first       (first),
      .o_second      (second)
  );

  // Displace or drop only with no word end in flight and the flags unchanged since sampled,
  // so that every word end already taken is decided before a context is selected. A candidate
  // that lacks one weight displaces the lowest context, and one that lacks two displaces the
  // next as well unless the lowest is paired. Nothing is displaced when that cannot make room.
  assign settled = !i_word_busy && sampled == i_displaceable;
  assign first_paired = (first & i_paired) != '0;
  assign take_second = lacks_two && !first_paired;
  assign can_fit = first != '0 && (!take_second || second != '0);
  assign displace_valid = state_r == ALLOC_DISPLACE && !restart && weight_exact && !fits &&
      settled && can_fit;
  assign o_displace = displace_valid ? (first | (take_second ? second : '0)) : '0;

  // Keep the lowest displaced context, which the candidate waits for so that it takes the
  // lowest context that the displacement frees
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ALLOC_IDLE) begin
      wait_row_r <= '0;
    end else if (displace_valid) begin
      wait_row_r <= first;
    end
  end

  // Hand the new context to the parent
  assign o_commit = commit;
  assign o_ctx = b_ctx_r;
  assign o_paired = b_paired_r;
  assign o_cand = b_r;
  assign o_cfg = b_cfg_r;
  assign o_span = b_span_r;
  assign o_scaled = c_scaled_r;

  always_comb begin
    o_static.m        = b_cfg_r.m;
    o_static.nw       = b_cfg_r.nw;
    o_static.r        = b_cfg_r.r;
    o_static.nmd      = b_cfg_r.nmd;
    o_static.slot_num = b_r.slot_num;
    o_static.h        = b_r.h;
    o_static.cap      = b_created_r + b_span_r;
  end

  // Start verification of the new context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_init_valid_r <= 1'b0;
      evt_drop_valid_r <= 1'b0;
    end else begin
      ctx_init_valid_r <= commit;
      evt_drop_valid_r <= (state_r == ALLOC_ACCEPT && accept_drop_r) || drop_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_init_r.ctx       <= CTX_W'(b_ctx_r);
    ctx_init_r.carrier   <= b_r.carrier;
    ctx_init_r.sig       <= b_r.sig;
    ctx_init_r.h         <= b_r.h;
    ctx_init_r.base_chip <= b_base_r;
    ctx_init_r.nw        <= b_cfg_r.nw;
    ctx_init_r.m         <= b_cfg_r.m;
    ctx_init_r.r         <= b_cfg_r.r;
    ctx_init_r.paired    <= b_paired_r;
    evt_drop_carrier_r   <= a_r.carrier;
  end

  assign o_ctx_init       = ctx_init_r;
  assign o_ctx_init_valid = ctx_init_valid_r;
  assign o_evt_drop_cand  = '{valid: evt_drop_valid_r, carrier: evt_drop_carrier_r, amount: 8'd1};

`ifndef SYNTHESIS
  // Check the state and the outcome flags, in the form the proof takes
  a_alloc_state :
  assert property (@(posedge i_clk) !i_rst_n || state_r <= ALLOC_DISPLACE);
  a_alloc_outcome :
  assert property (@(posedge i_clk) !i_rst_n ||
      ((state_r == ALLOC_ACCEPT || !accept_commit_r) && !(accept_commit_r && accept_drop_r)));

  // Check the registered weight follows its copy of the live flags, that no context goes live
  // except in the cycle after a commit, and that a commit has room for its weight
  a_weight_seen :
  assert property (@(posedge i_clk) !i_rst_n || weight_r == weight_sum(live_seen_r, i_paired));
  a_weight_new_live :
  assert property (@(posedge i_clk) !i_rst_n || state_r == ALLOC_IDLE ||
      (i_live & ~live_seen_r) == '0);
  a_weight_room :
  assert property (@(posedge i_clk) !i_rst_n || !accept_commit_r ||
      32'(weight_r) + 32'(need) <= WEIGHT_LIMIT);

`ifndef FORMAL
  // Check a commit takes a free context and a displacement a live one
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> !i_busy[b_ctx_r]);
  a_displace_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_displace & ~i_live) == '0);

  // Check the committed candidate was already in stage B a cycle before, as its scaled
  // statistic assumes
  a_scaled_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> $past(
      b_r
  ) == b_r && $past(
      b_cfg_r
  ) == b_cfg_r);

  // Check the candidate holds while it is decided
  a_cand_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ALLOC_IDLE |-> i_cand.valid && i_cand == a_r);
`endif
`endif

endmodule
