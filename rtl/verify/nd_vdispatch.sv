// Verification block dispatch

module nd_vdispatch
  import nd_pkg::*;
  import nd_vlane_pkg::*;
  import nd_verify_pkg::*;
#(
    parameter  int unsigned LANES        = NUM_VLANES,
    parameter  int unsigned CONTEXTS     = NUM_CTX,
    parameter  int unsigned CARRIERS     = NUM_CARRIERS,
    localparam int unsigned LANE_BITS    = $clog2(LANES),
    localparam int unsigned CTX_BITS     = $clog2(CONTEXTS),
    localparam int unsigned CARRIER_BITS = $clog2(CARRIERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Carrier state
    input carrier_cfg_t i_cfg        [NUM_CARRIERS],
    input logic         i_restart    [NUM_CARRIERS],
    input wr_pos_t      i_wr_pos     [NUM_CARRIERS],
    input logic         i_table_ready,

    // Context start and end
    input  logic                     i_ctx_init_valid,
    // The signature and segment length go to the run RAM, not to dispatch
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_init_t                i_ctx_init,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_ctx_kill_valid,
    input  logic      [CTX_BITS-1:0] i_ctx_kill,
    output logic                     o_retired_valid,
    output logic      [CTX_BITS-1:0] o_retired,
    output logic      [CONTEXTS-1:0] o_killed,

    // Lanes
    output vcmd_t             o_cmd           [LANES],
    input  logic  [LANES-1:0] i_lane_done,
    input  logic  [LANES-1:0] i_lane_release,
    input  logic  [LANES-1:0] i_lane_late_drop,

    // Block completion after the lanes
    input logic                i_seg_done,
    input logic                i_seg_release,
    input logic [CTX_BITS-1:0] i_seg_ctx,
    input logic                i_word_release,
    input logic [CTX_BITS-1:0] i_word_ctx,

    // Ring pins and dropped blocks
    output pin_t o_verify_pin  [NUM_CARRIERS],
    output evt_t o_evt_drop_hyp
);

  localparam int unsigned SCAN_W = CTX_BITS;
  localparam int unsigned DIST_W = CHIP_POS_W;
  localparam int unsigned SCALED_W = DIST_W + 2;
  localparam int unsigned LEAD_W = 6;
  localparam int unsigned SIGNED_RING_W = RING_CHIP_W + 1;
  localparam logic [PEND_W-1:0] PEND_MAX = '1;
  localparam int unsigned AGE_STAGES = AGE_KEY_W / 2;

  // Per-context state. A paired context runs its blocks in the order of their periods, the
  // primary's block of a period before the secondary's, and branch_r names the next one. pend_r
  // counts the ready blocks of that branch and pend_other_r those of the other.
  logic [CONTEXTS-1:0] live_r;
  logic [CONTEXTS-1:0] killed_r;
  logic [CONTEXTS-1:0] busy;
  logic [CONTEXTS-1:0] restarted_r;
  logic [CONTEXTS-1:0] paired_r;
  logic [CONTEXTS-1:0] branch_r;
  logic [HOLD_W-1:0] hold_r[CONTEXTS];
  logic [CARRIER_BITS-1:0] carrier_r[CONTEXTS];
  logic [HYP_W-1:0] h_r[CONTEXTS];
  nw_e nw_r[CONTEXTS];
  logic [CHIP_POS_W-1:0] next_chip_r[CONTEXTS];
  logic [BLOCKS_LEFT_W-1:0] left_r[CONTEXTS];
  logic [PEND_W-1:0] pend_r[CONTEXTS];
  logic [PEND_W-1:0] pend_other_r[CONTEXTS];
  logic [AGE_KEY_W-1:0] key_r[CONTEXTS];

  // Per-lane state
  logic [LANES-1:0] lane_busy_r;
  logic [CTX_BITS-1:0] lane_ctx_r[LANES];
  logic [LANES-1:0] late_pend_r;
  logic [CARRIER_BITS-1:0] late_carrier_r[LANES];

  // Secondary blocks that follow a primary block on its lane
  logic [LANES-1:0] lane_chain_r;
  logic [LANES-1:0] chain_pend_r;
  logic [LANES-1:0] chain_ok_r;
  logic [LANES-1:0] chain_ok_nxt;
  logic [LANES-1:0] chain_drop;
  logic [LANES-1:0] sec_ready_r;
  logic [CHIP_POS_W-1:0] sec_need_r[LANES];
  logic [CARRIER_BITS-1:0] sec_carrier_r[LANES];
  logic [CONTEXTS-1:0] chain_held;
  logic [LANE_BITS-1:0] chain_lane;
  logic chain_fire;

  // Selection
  logic [CONTEXTS-1:0] eligible;
  logic [CONTEXTS-1:0] caught_up;
  logic [CONTEXTS-1:0] backlog;
  logic [CONTEXTS-1:0] oldest;
  logic [CONTEXTS-1:0] narrow_r[AGE_STAGES];
  logic [CONTEXTS-1:0] narrow_nxt[AGE_STAGES];
  logic [CONTEXTS-1:0] rr_mask;
  logic [CTX_BITS-1:0] rr_r;
  logic rr_advance;
  logic [1:0] kill_valid_r;
  logic [CTX_BITS-1:0] kill_ctx_r[2];
  logic [CTX_BITS-1:0] pick;
  logic pick_caught_up;
  logic pick_any;
  logic [CONTEXTS-1:0] in_flight;
  logic [CONTEXTS-1:0] caught_up_r;
  logic [CONTEXTS-1:0] backlog_r;

  // Pick register
  logic pick_valid_r;
  logic [CTX_BITS-1:0] pick_r;
  logic pick_caught_up_r;
  logic [LANE_BITS-1:0] pick_lane_r;
  logic [LANE_BITS-1:0] free_lane;
  logic free_any;
  logic fire;

  // Dispatch of a pick or of a chained secondary block
  logic launch;
  logic [CTX_BITS-1:0] launch_ctx;
  logic [LANE_BITS-1:0] launch_lane;
  logic launch_step;

  // Release of finished blocks
  logic [CONTEXTS-1:0] lane_release_mask;
  logic [CONTEXTS-1:0] seg_release_mask;
  logic [CONTEXTS-1:0] word_release_mask;
  logic [CTX_BITS-1:0] retire_pick;
  logic retire_any;

  // Scan pipeline
  logic [SCAN_W-1:0] scan_r;
  logic s0_valid;
  logic s0_pin_valid;
  logic [CARRIER_BITS-1:0] s0_next_carrier;
  logic [CARRIER_BITS-1:0] s0_other_carrier;
  logic s1_pin_valid_r;
  logic s2_pin_valid_r;
  logic signed [HYP_W:0] s0_early;
  logic [HYP_W-1:0] s0_late;
  logic s1_valid_r;
  logic [CTX_BITS-1:0] s1_ctx_r;
  logic [CARRIER_BITS-1:0] s1_carrier_r;
  logic [CHIP_POS_W-1:0] s1_first_r;
  logic [CHIP_POS_W-1:0] s1_reach_r;
  logic [CHIP_POS_W-1:0] s1_wr_r;
  logic [CHIP_POS_W-1:0] s1_wr_other_r;
  logic s1_paired_r;
  logic s1_branch_r;
  rate_e s1_rate_r;
  logic s2_valid_r;
  logic [CTX_BITS-1:0] s2_ctx_r;
  logic [CARRIER_BITS-1:0] s2_carrier_r;
  logic signed [DIST_W-1:0] s2_dist_r;
  logic signed [DIST_W-1:0] s2_dist_other_r;
  logic s2_paired_r;
  logic s2_branch_r;
  logic [CHIP_POS_W-1:0] s2_pin_r;
  rate_e s2_rate_r;
  logic [PEND_W-1:0] s2_pend;
  logic [PEND_W-1:0] s2_pend_other;
  logic [SCALED_W-1:0] s2_scaled;
  logic [AGE_KEY_W-1:0] s2_key;
  logic s2_write;
  logic round_end;

  // Pins
  logic [CTX_BITS-1:0] init_ctx;
  logic [CHIP_POS_W-1:0] init_pin;
  logic init_valid_r;
  logic init_paired_r;
  logic [CARRIER_BITS-1:0] init_carrier_r;
  logic [CHIP_POS_W-1:0] init_pin_r;

  // Command pipeline
  logic d1_valid_r;
  logic [LANE_BITS-1:0] d1_lane_r;
  logic [CTX_BITS-1:0] d1_ctx_r;
  logic [CARRIER_BITS-1:0] d1_carrier_r;
  logic d1_branch_r;
  logic d1_paired_r;
  logic [CHIP_POS_W-1:0] d1_chip_r;
  logic [HYP_W-1:0] d1_h_r;
  nw_e d1_nw_r;
  logic signed [HYP_W:0] d1_early;
  logic d2_valid_r;
  logic [LANE_BITS-1:0] d2_lane_r;
  logic [CTX_BITS-1:0] d2_ctx_r;
  logic [CARRIER_BITS-1:0] d2_carrier_r;
  logic d2_branch_r;
  logic d2_paired_r;
  logic [CHIP_POS_W-1:0] d2_need_r;
  logic d2_phase_r;
  nw_e d2_nw_r;
  logic [CHIP_POS_W-1:0] d2_first_r;
  logic [CHIP_POS_W-1:0] d2_wr_chip_r;
  logic [RING_CHIP_W-1:0] d2_wr_ring_r;
  logic d2_discard_r;
  logic d3_valid_r;
  logic [LANE_BITS-1:0] d3_lane_r;
  logic [CTX_BITS-1:0] d3_ctx_r;
  logic [CARRIER_BITS-1:0] d3_carrier_r;
  logic d3_branch_r;
  logic d3_paired_r;
  logic d3_phase_r;
  nw_e d3_nw_r;
  logic [RING_CHIP_W-1:0] d3_dist_r;
  logic [CHIP_POS_W-1:0] d3_word_dist_r;
  logic [CHIP_POS_W-1:0] d3_limit_r;
  logic [CHIP_POS_W-1:0] d3_drop_limit_r;
  logic [RING_CHIP_W-1:0] d3_wr_ring_r;
  logic d3_discard_r;
  logic d4_valid_r;
  logic [LANE_BITS-1:0] d4_lane_r;
  logic [CTX_BITS-1:0] d4_ctx_r;
  logic [CARRIER_BITS-1:0] d4_carrier_r;
  logic d4_branch_r;
  logic d4_paired_r;
  logic d4_phase_r;
  nw_e d4_nw_r;
  logic d4_drop_r;
  logic d4_discard_r;
  logic signed [SIGNED_RING_W-1:0] d4_ring_r;
  logic [CHIP_POS_W-1:0] d4_limit_r;
  logic [RING_CHIP_W-1:0] d4_ring;
  vcmd_t cmd_r;
  logic [LANE_BITS-1:0] cmd_lane_r;
  logic [LANE_BITS-1:0] late_pick;
  logic late_any;

  // First chip of a block relative to its start, floor((h - 1) / 2)
  function automatic logic signed [HYP_W:0] early_offset(logic [HYP_W-1:0] h);
    return $signed({2'b00, h[HYP_W-1:1]}) - $signed({{HYP_W{1'b0}}, !h[0]});
  endfunction

  // Blocks in R words
  function automatic logic [BLOCKS_LEFT_W-1:0] word_blocks(nw_e nw, logic [R_W-1:0] r);
    case (nw)
      NW_1024: return BLOCKS_LEFT_W'(r) << 6;
      NW_2048: return BLOCKS_LEFT_W'(r) << 7;
      default: return BLOCKS_LEFT_W'(r) << 8;
    endcase
  endfunction

  // Take the context number of a start
  assign init_ctx = CTX_BITS'(i_ctx_init.ctx);

  // Tell whether the pick in flight fires as a caught-up pick. Only a chained block or a kill in
  // the two cycles before it fires can stop a pick, so the recent kills stand in for a 64:1 mux
  // of live_r.
  assign rr_advance = pick_valid_r && pick_caught_up_r && !chain_fire
      && !(kill_valid_r[0] && kill_ctx_r[0] == pick_r)
      && !(kill_valid_r[1] && kill_ctx_r[1] == pick_r);

  // Leave out the context picked last cycle, and start the round after it when it fires
  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      in_flight[i] = pick_valid_r && pick_r == CTX_BITS'(i);
      caught_up[i] = caught_up_r[i] && !in_flight[i];
      backlog[i]   = backlog_r[i] && !in_flight[i];
      rr_mask[i]   = rr_advance ? CTX_BITS'(i) > pick_r : CTX_BITS'(i) >= rr_r;
    end
  end

  // Narrow the backlog contexts to the oldest pending block, two key bits a stage
  for (genvar stage = 0; stage < AGE_STAGES; stage++) begin : g_age
    localparam int unsigned HIGH_BIT = AGE_KEY_W - 1 - 2 * stage;

    logic [CONTEXTS-1:0] source;

    if (stage == 0) begin : g_first
      assign source = backlog;
    end else begin : g_next
      assign source = narrow_r[stage-1];
    end

    always_comb begin
      logic [CONTEXTS-1:0] high;
      logic [CONTEXTS-1:0] low;
      narrow_nxt[stage] = source;
      for (int i = 0; i < CONTEXTS; i++) begin
        high[i] = narrow_nxt[stage][i] && key_r[i][HIGH_BIT];
      end
      if (high != '0) begin
        narrow_nxt[stage] = high;
      end
      for (int i = 0; i < CONTEXTS; i++) begin
        low[i] = narrow_nxt[stage][i] && key_r[i][HIGH_BIT-1];
      end
      if (low != '0) begin
        narrow_nxt[stage] = low;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < AGE_STAGES; stage++) begin
        narrow_r[stage] <= '0;
      end
    end else begin
      for (int stage = 0; stage < AGE_STAGES; stage++) begin
        narrow_r[stage] <= narrow_nxt[stage];
      end
    end
  end

  // Take the survivors that are still eligible
  assign oldest = narrow_r[AGE_STAGES-1] & backlog;

  // Caught-up contexts first in round-robin order
  always_comb begin
    pick = '0;
    pick_caught_up = caught_up != '0;
    pick_any = (caught_up != '0) || (oldest != '0);
    if ((caught_up & rr_mask) != '0) begin
      for (int i = CONTEXTS - 1; i >= 0; i--) begin
        if (caught_up[i] && rr_mask[i]) begin
          pick = CTX_BITS'(i);
        end
      end
    end else if (caught_up != '0) begin
      for (int i = CONTEXTS - 1; i >= 0; i--) begin
        if (caught_up[i]) begin
          pick = CTX_BITS'(i);
        end
      end
    end else begin
      for (int i = CONTEXTS - 1; i >= 0; i--) begin
        if (oldest[i]) begin
          pick = CTX_BITS'(i);
        end
      end
    end
  end

  // A chained secondary block takes the command pipeline ahead of a pick, which is then tried
  // again
  always_comb begin
    chain_lane = '0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (chain_ok_r[k]) begin
        chain_lane = LANE_BITS'(k);
      end
    end
  end

  assign chain_fire = chain_ok_r != '0;
  assign fire = pick_valid_r && live_r[pick_r] && !killed_r[pick_r] && !chain_fire;
  assign launch = fire || chain_fire;
  assign launch_ctx = chain_fire ? lane_ctx_r[chain_lane] : pick_r;
  assign launch_lane = chain_fire ? chain_lane : pick_lane_r;

  // Step the period after a single block or a secondary block
  assign launch_step = !paired_r[launch_ctx] || branch_r[launch_ctx];

  // Collect finished blocks
  always_comb begin
    lane_release_mask = '0;
    seg_release_mask  = '0;
    word_release_mask = '0;
    for (int k = 0; k < LANES; k++) begin
      if (i_lane_done[k] && i_lane_release[k]) begin
        lane_release_mask[lane_ctx_r[k]] = 1'b1;
      end
    end
    if (i_seg_done && i_seg_release) begin
      seg_release_mask[i_seg_ctx] = 1'b1;
    end
    if (i_word_release) begin
      word_release_mask[i_word_ctx] = 1'b1;
    end
  end

  // Hold a context from each dispatch to the release of that block. A chained secondary block
  // can run while the primary's segment end is still held, so a context holds up to two.
  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      chain_held[i] = 1'b0;
      for (int k = 0; k < LANES; k++) begin
        if (chain_pend_r[k] && lane_ctx_r[k] == CTX_BITS'(i)) begin
          chain_held[i] = 1'b1;
        end
      end
      busy[i] = hold_r[i] != '0 || chain_held[i];
    end
  end

  // Update context control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      killed_r <= '0;
      paired_r <= '0;
      branch_r <= '0;
      rr_r <= '0;
      o_retired_valid <= 1'b0;
      o_retired <= '0;
      for (int i = 0; i < CONTEXTS; i++) begin
        hold_r[i] <= '0;
        pend_r[i] <= '0;
        pend_other_r[i] <= '0;
        left_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < CONTEXTS; i++) begin
        hold_r[i] <= hold_r[i] + HOLD_W'(launch && launch_ctx == CTX_BITS'(i))
            - HOLD_W'(lane_release_mask[i]) - HOLD_W'(seg_release_mask[i])
            - HOLD_W'(word_release_mask[i]);
      end

      // Scan result
      if (s2_write) begin
        pend_r[s2_ctx_r] <= s2_pend;
        pend_other_r[s2_ctx_r] <= s2_pend_other;
      end

      // Dispatch. A paired context then waits on the other branch, whose count becomes the next
      // one. A chained block may leave before the scan counted it, so the count stops at zero.
      if (launch) begin
        if (paired_r[launch_ctx]) begin
          pend_r[launch_ctx] <= pend_other_r[launch_ctx];
          pend_other_r[launch_ctx] <= pend_r[launch_ctx] - PEND_W'(pend_r[launch_ctx] != '0);
          branch_r[launch_ctx] <= !branch_r[launch_ctx];
        end else begin
          pend_r[launch_ctx] <= pend_r[launch_ctx] - PEND_W'(pend_r[launch_ctx] != '0);
        end
        if (launch_step) begin
          left_r[launch_ctx] <= left_r[launch_ctx] - 1'b1;
        end
      end
      if (fire && pick_caught_up_r) begin
        rr_r <= pick_r + 1'b1;
      end

      // Retire one killed context that no lane holds
      o_retired_valid <= retire_any;
      if (retire_any) begin
        o_retired <= retire_pick;
        live_r[retire_pick] <= 1'b0;
        killed_r[retire_pick] <= 1'b0;
      end

      // Kill
      if (i_ctx_kill_valid) begin
        killed_r[i_ctx_kill] <= 1'b1;
      end

      // Start. The period count of a paired context covers both of its branches.
      if (i_ctx_init_valid) begin
        live_r[init_ctx] <= 1'b1;
        killed_r[init_ctx] <= 1'b0;
        paired_r[init_ctx] <= i_ctx_init.paired;
        branch_r[init_ctx] <= 1'b0;
        hold_r[init_ctx] <= '0;
        pend_r[init_ctx] <= '0;
        pend_other_r[init_ctx] <= '0;
        left_r[init_ctx] <= word_blocks(i_ctx_init.nw, i_ctx_init.r);
      end
    end
  end

  // Mark the contexts of a restarted carrier, whose kills arrive one a cycle afterwards
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restarted_r <= '0;
    end else begin
      for (int i = 0; i < CONTEXTS; i++) begin
        if (i_restart[CARRIER_W'(carrier_r[i])]
            || (paired_r[i] && i_restart[CARRIER_W'(carrier_r[i] | CARRIER_BITS'(1))])) begin
          restarted_r[i] <= 1'b1;
        end
      end
      if (i_ctx_init_valid) begin
        restarted_r[init_ctx] <= i_restart[CARRIER_W'(i_ctx_init.carrier)]
            || (i_ctx_init.paired && i_restart[CARRIER_W'(i_ctx_init.carrier | CARRIER_W'(1))]);
      end
    end
  end

  // Lowest killed context free of lanes
  always_comb begin
    retire_pick = '0;
    retire_any  = 1'b0;
    for (int i = CONTEXTS - 1; i >= 0; i--) begin
      if (killed_r[i] && !busy[i]) begin
        retire_pick = CTX_BITS'(i);
        retire_any  = 1'b1;
      end
    end
  end

  // Update context positions
  always_ff @(posedge i_clk) begin
    if (s2_write) begin
      key_r[s2_ctx_r] <= s2_key;
    end
    if (launch && launch_step) begin
      next_chip_r[launch_ctx] <= next_chip_r[launch_ctx] + CHIP_POS_W'(BLOCK_CHIPS);
    end
    if (i_ctx_init_valid) begin
      carrier_r[init_ctx] <= CARRIER_BITS'(i_ctx_init.carrier);
      h_r[init_ctx] <= i_ctx_init.h;
      nw_r[init_ctx] <= i_ctx_init.nw;
      next_chip_r[init_ctx] <= i_ctx_init.base_chip;
    end
  end

  assign o_killed = killed_r;

  // Choose a free lane that no pick holds
  always_comb begin
    free_lane = '0;
    free_any  = 1'b0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (!lane_busy_r[k] && !(pick_valid_r && pick_lane_r == LANE_BITS'(k))) begin
        free_lane = LANE_BITS'(k);
        free_any  = 1'b1;
      end
    end
  end

  // Classify contexts with work, one cycle ahead of the pick
  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      eligible[i] = live_r[i] && !killed_r[i] && !busy[i] && pend_r[i] != '0
          && left_r[i] != '0 && i_table_ready && !in_flight[i];
    end
  end

  // A paired context is caught up with at most one ready block on each branch

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      caught_up_r <= '0;
      backlog_r   <= '0;
    end else begin
      for (int i = 0; i < CONTEXTS; i++) begin
        caught_up_r[i] <= eligible[i] && pend_r[i] == PEND_W'(1) && pend_other_r[i] <= PEND_W'(1);
        backlog_r[i]   <= eligible[i] && (pend_r[i] > PEND_W'(1) || pend_other_r[i] > PEND_W'(1));
      end
    end
  end

  // Hold the pick and its lane for a cycle. A pick whose context was killed or retired in the
  // meantime is not dispatched.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= pick_any && free_any;
    end
  end

  // Keep the last two kills
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_valid_r <= '0;
    end else begin
      kill_valid_r <= {kill_valid_r[0], i_ctx_kill_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    kill_ctx_r[0] <= i_ctx_kill;
    kill_ctx_r[1] <= kill_ctx_r[0];
  end

  always_ff @(posedge i_clk) begin
    pick_r <= pick;
    pick_caught_up_r <= pick_caught_up;
    pick_lane_r <= free_lane;
  end

  // Track lanes
  always_comb begin
    late_pick = '0;
    late_any  = 1'b0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (late_pend_r[k]) begin
        late_pick = LANE_BITS'(k);
        late_any  = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_busy_r <= '0;
      late_pend_r <= '0;
    end else begin
      lane_busy_r <= lane_busy_r & ~(i_lane_done & ~lane_chain_r) & ~chain_drop;
      if (launch) begin
        lane_busy_r[launch_lane] <= 1'b1;
      end
      if (!d4_valid_r || !d4_drop_r) begin
        if (late_any) begin
          late_pend_r[late_pick] <= 1'b0;
        end
      end
      for (int k = 0; k < LANES; k++) begin
        if (i_lane_late_drop[k]) begin
          late_pend_r[k] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      lane_ctx_r[launch_lane] <= launch_ctx;
    end
    for (int k = 0; k < LANES; k++) begin
      if (i_lane_late_drop[k]) begin
        late_carrier_r[k] <= carrier_r[lane_ctx_r[k]];
      end
    end
  end

  // Follow a paired primary block with the secondary block of its period on the same lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_chain_r <= '0;
      chain_pend_r <= '0;
      chain_ok_r   <= '0;
      sec_ready_r  <= '0;
    end else begin
      if (launch) begin
        lane_chain_r[launch_lane] <= paired_r[launch_ctx] && !branch_r[launch_ctx];
      end
      chain_pend_r <= (chain_pend_r & ~chain_drop) | (i_lane_done & lane_chain_r);
      if (chain_fire) begin
        chain_pend_r[chain_lane] <= 1'b0;
      end
      chain_ok_r <= chain_ok_nxt;
      for (int k = 0; k < LANES; k++) begin
        sec_ready_r[k] <= signed'(i_wr_pos[CARRIER_W'(sec_carrier_r[k])].chip - sec_need_r[k]) >= 0;
      end
    end
  end

  // Take the secondary block when it is ready and its context lives, otherwise free the lane
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      chain_ok_nxt[k] = chain_pend_r[k] && !(chain_fire && chain_lane == LANE_BITS'(k))
          && sec_ready_r[k] && live_r[lane_ctx_r[k]] && !killed_r[lane_ctx_r[k]]
          && !(i_ctx_kill_valid && i_ctx_kill == lane_ctx_r[k]);
      chain_drop[k] = chain_pend_r[k] && !(chain_fire && chain_lane == LANE_BITS'(k))
          && !chain_ok_nxt[k];
    end
  end

  // Note the chip that makes the secondary block ready, one past its last chip
  always_ff @(posedge i_clk) begin
    if (d2_valid_r && d2_paired_r && !d2_branch_r) begin
      sec_need_r[d2_lane_r] <= d2_need_r;
      sec_carrier_r[d2_lane_r] <= d2_carrier_r | CARRIER_BITS'(1);
    end
  end

  // Scan one context a cycle
  assign s0_valid = live_r[scan_r] && !killed_r[scan_r] && left_r[scan_r] != '0;
  assign s0_early = early_offset(h_r[scan_r]);
  assign s0_late = h_r[scan_r] >> 1;

  // Count the next block's branch and the other branch of a paired context
  assign s0_next_carrier = carrier_r[scan_r] | CARRIER_BITS'(paired_r[scan_r] && branch_r[scan_r]);
  assign s0_other_carrier = carrier_r[scan_r]
      | CARRIER_BITS'(paired_r[scan_r] && !branch_r[scan_r]);

  // A context dispatched during its scan still holds the pin it had
  assign s0_pin_valid = live_r[scan_r] && !killed_r[scan_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r <= '0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s1_pin_valid_r <= 1'b0;
      s2_pin_valid_r <= 1'b0;
    end else begin
      s1_pin_valid_r <= s0_pin_valid;
      s2_pin_valid_r <= s1_pin_valid_r;
      scan_r <= scan_r + 1'b1;
      s1_valid_r <= s0_valid && !(launch && launch_ctx == scan_r)
          && !(i_ctx_init_valid && init_ctx == scan_r);
      s2_valid_r <= s1_valid_r && !(launch && launch_ctx == s1_ctx_r)
          && !(i_ctx_init_valid && init_ctx == s1_ctx_r);
    end
  end

  // Readiness counts from the chip one block before the block's last chip, because the late pair
  // of an even hypothesis reads one chip past c0 + 16. The pin and the drop checks keep c0. The
  // chip count wraps, so the distance W - reach - 1 is kept modulo 2^32 and read as signed, and a
  // pin may wrap below zero.
  always_ff @(posedge i_clk) begin
    s1_ctx_r <= scan_r;
    s1_carrier_r <= carrier_r[scan_r];
    s1_first_r <= next_chip_r[scan_r] + CHIP_POS_W'(s0_early);
    s1_reach_r <= next_chip_r[scan_r] + CHIP_POS_W'(s0_late);
    s1_wr_r <= i_wr_pos[CARRIER_W'(s0_next_carrier)].chip;
    s1_wr_other_r <= i_wr_pos[CARRIER_W'(s0_other_carrier)].chip;
    s1_paired_r <= paired_r[scan_r];
    s1_branch_r <= branch_r[scan_r];
    s1_rate_r <= i_cfg[CARRIER_W'(carrier_r[scan_r])].rate;
    s2_ctx_r <= s1_ctx_r;
    s2_carrier_r <= s1_carrier_r;
    s2_paired_r <= s1_paired_r;
    s2_branch_r <= s1_branch_r;
    s2_rate_r <= s1_rate_r;
    s2_dist_r <= s1_wr_r + ~s1_reach_r;
    s2_dist_other_r <= s1_wr_other_r + ~s1_reach_r;
    s2_pin_r <= s1_first_r - CHIP_POS_W'(BLOCK_CHIPS);
  end

  // Count ready blocks and age the oldest one
  always_comb begin
    if (s2_dist_r < 0) begin
      s2_pend = '0;
    end else if (s2_dist_r[DIST_W-1:PEND_W+4] != '0) begin
      s2_pend = PEND_MAX;
    end else begin
      s2_pend = s2_dist_r[PEND_W+3:4];
    end
    case (s2_rate_r)
      RATE_1M28: s2_scaled = SCALED_W'(s2_dist_r[DIST_W-2:0]) << 2;
      RATE_2M56: s2_scaled = SCALED_W'(s2_dist_r[DIST_W-2:0]) << 1;
      default:   s2_scaled = SCALED_W'(s2_dist_r[DIST_W-2:0]);
    endcase
    // The other branch counts from the same period, or from the next one after a primary block
    if (!s2_paired_r || s2_dist_other_r < 0) begin
      s2_pend_other = '0;
    end else if (s2_dist_other_r[DIST_W-1:PEND_W+4] != '0) begin
      s2_pend_other = PEND_MAX;
    end else begin
      s2_pend_other = s2_dist_other_r[PEND_W+3:4];
    end
    if (s2_branch_r && s2_pend_other != '0) begin
      s2_pend_other = s2_pend_other - 1'b1;
    end
    s2_key = '0;
    for (int b = 2; b < SCALED_W; b++) begin
      if (s2_scaled[b]) begin
        s2_key = {LEAD_W'(b), s2_scaled[b-1-:2]};
      end
    end
  end

  assign s2_write = s2_valid_r && !(launch && launch_ctx == s2_ctx_r)
      && !(i_ctx_init_valid && init_ctx == s2_ctx_r);
  assign round_end = s2_ctx_r == CTX_BITS'(CONTEXTS - 1);

  // Publish the oldest chip each carrier still needs
  assign init_pin = i_ctx_init.base_chip - CHIP_POS_W'(BLOCK_CHIPS + 1);

  // Register the pin of a new context, so that the subtract and the pin compare fall in two stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_valid_r <= 1'b0;
    end else begin
      init_valid_r <= i_ctx_init_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    init_paired_r <= i_ctx_init.paired;
    init_carrier_r <= CARRIER_BITS'(i_ctx_init.carrier);
    init_pin_r <= init_pin;
  end

  nd_vpin #(
      .CARRIERS(CARRIERS)
  ) u_pin (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_scan_valid  (s2_pin_valid_r),
      .i_scan_carrier(s2_carrier_r),
      .i_scan_pair   (s2_paired_r),
      .i_scan_chip   (s2_pin_r),
      .i_round_end   (round_end),
      .i_init_valid  (init_valid_r),
      .i_init_carrier(init_carrier_r),
      .i_init_pair   (init_paired_r),
      .i_init_chip   (init_pin_r),
      .o_pin         (o_verify_pin)
  );

  // Build the lane command over four stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
      d3_valid_r <= 1'b0;
      d4_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= launch;
      d2_valid_r <= d1_valid_r;
      d3_valid_r <= d2_valid_r;
      d4_valid_r <= d3_valid_r;
    end
  end

  // Take the dispatched context, and the ring of the block's branch
  always_ff @(posedge i_clk) begin
    d1_lane_r <= launch_lane;
    d1_ctx_r <= launch_ctx;
    d1_carrier_r <= carrier_r[launch_ctx];
    d1_branch_r <= paired_r[launch_ctx] && branch_r[launch_ctx];
    d1_paired_r <= paired_r[launch_ctx];
    d1_chip_r <= next_chip_r[launch_ctx];
    d1_h_r <= h_r[launch_ctx];
    d1_nw_r <= nw_r[launch_ctx];
  end

  // Find the first chip and sample the write position. A block of a restarted carrier is
  // discarded, because the write position sampled with it has started again from zero.
  assign d1_early = early_offset(d1_h_r);

  always_ff @(posedge i_clk) begin
    d2_lane_r <= d1_lane_r;
    d2_ctx_r <= d1_ctx_r;
    d2_carrier_r <= d1_carrier_r;
    d2_branch_r <= d1_branch_r;
    d2_paired_r <= d1_paired_r;
    d2_need_r <= d1_chip_r + CHIP_POS_W'(d1_h_r >> 1) + CHIP_POS_W'(BLOCK_CHIPS + 1);
    d2_phase_r <= !d1_h_r[0];
    d2_nw_r <= d1_nw_r;
    d2_first_r <= d1_chip_r + CHIP_POS_W'(d1_early);
    d2_wr_chip_r <= i_wr_pos[CARRIER_W'(d1_carrier_r|CARRIER_BITS'(d1_branch_r))].chip;
    d2_wr_ring_r <= i_wr_pos[CARRIER_W'(d1_carrier_r|CARRIER_BITS'(d1_branch_r))].ring;
    d2_discard_r <= restarted_r[d1_ctx_r];
  end

  // Measure the distance behind the write position
  always_ff @(posedge i_clk) begin
    d3_lane_r <= d2_lane_r;
    d3_ctx_r <= d2_ctx_r;
    d3_carrier_r <= d2_carrier_r;
    d3_branch_r <= d2_branch_r;
    d3_paired_r <= d2_paired_r;
    d3_phase_r <= d2_phase_r;
    d3_nw_r <= d2_nw_r;
    d3_dist_r <= RING_CHIP_W'(d2_wr_chip_r - d2_first_r);
    d3_word_dist_r <= d2_wr_chip_r - {d2_first_r[CHIP_POS_W-1:4], 4'b0000};
    d3_limit_r <= {d2_first_r[CHIP_POS_W-1:4], 4'b0000} + CHIP_POS_W'(ring_chips(d2_nw_r));
    d3_wr_ring_r <= d2_wr_ring_r;
    d3_drop_limit_r <= CHIP_POS_W'(ring_chips(d2_nw_r) - RING_CHIP_W'(DROP_MARGIN));
    d3_discard_r <= d2_discard_r;
  end

  // Place the first chip in the ring, or drop an overwritten block
  always_ff @(posedge i_clk) begin
    d4_lane_r <= d3_lane_r;
    d4_ctx_r <= d3_ctx_r;
    d4_carrier_r <= d3_carrier_r;
    d4_branch_r <= d3_branch_r;
    d4_paired_r <= d3_paired_r;
    d4_phase_r <= d3_phase_r;
    d4_nw_r <= d3_nw_r;
    d4_limit_r <= d3_limit_r;
    d4_drop_r <= d3_word_dist_r > d3_drop_limit_r && !d3_discard_r;
    d4_discard_r <= d3_discard_r;
    d4_ring_r <= $signed({1'b0, d3_wr_ring_r}) - $signed({1'b0, d3_dist_r});
  end

  assign d4_ring = (d4_ring_r < 0) ? RING_CHIP_W'(d4_ring_r + $signed(
      {1'b0, ring_chips(d4_nw_r)}
  )) : RING_CHIP_W'(d4_ring_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r.valid <= 1'b0;
    end else begin
      cmd_r.valid <= d4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cmd_lane_r <= d4_lane_r;
    cmd_r.ctx <= CTX_W'(d4_ctx_r);
    cmd_r.carrier <= CARRIER_W'(d4_carrier_r | CARRIER_BITS'(d4_branch_r));
    cmd_r.branch <= d4_branch_r;
    cmd_r.paired <= d4_paired_r;
    cmd_r.drop <= d4_drop_r || d4_discard_r;
    cmd_r.phase <= d4_phase_r;
    cmd_r.nw <= d4_nw_r;
    cmd_r.ring <= d4_ring;
    cmd_r.limit <= d4_limit_r;
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      o_cmd[k] = cmd_r;
      o_cmd[k].valid = cmd_r.valid && cmd_lane_r == LANE_BITS'(k);
    end
  end

  // Count dropped blocks, one hypothesis each
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt_drop_hyp <= '0;
    end else begin
      o_evt_drop_hyp.valid <= (d4_valid_r && d4_drop_r) || late_any;
      o_evt_drop_hyp.carrier <= CARRIER_W'((d4_valid_r && d4_drop_r) ? d4_carrier_r
          : late_carrier_r[late_pick]);
      o_evt_drop_hyp.amount <= 8'd1;
    end
  end

`ifndef SYNTHESIS
  // Never one context on two lanes
  for (genvar a = 0; a < LANES; a++) begin : g_own_a
    for (genvar b = a + 1; b < LANES; b++) begin : g_own_b
      a_one_lane :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(lane_busy_r[a] && lane_busy_r[b] && lane_ctx_r[a] == lane_ctx_r[b]));
    end
  end

  // Dispatch only idle contexts to free lanes
  a_fire_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire |-> !busy[pick_r] && !lane_busy_r[pick_lane_r] && live_r[pick_r] && !killed_r[pick_r]);

  // Chain a secondary block only onto the lane that ran the primary block of its period
  a_chain_own_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_fire |-> lane_busy_r[chain_lane] && chain_pend_r[chain_lane] && paired_r[launch_ctx]
      && branch_r[launch_ctx] && hold_r[launch_ctx] < HOLD_W'(2));

  // A paired context holds at most two blocks, one on a lane and one at its segment end
  for (genvar i = 0; i < CONTEXTS; i++) begin : g_hold
    a_hold_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_r[i] <= HOLD_W'(paired_r[i] ? 2 : 1));
  end

  // Check every block that is not discarded against a write position at or past its first word
  a_block_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d3_valid_r && !d3_discard_r |-> !d3_word_dist_r[CHIP_POS_W-1]);

  // Start only free context numbers
  a_init_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_init_valid |-> !live_r[init_ctx]);

  // Kill only live contexts, once
  a_kill_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctx_kill_valid |-> live_r[i_ctx_kill] && !killed_r[i_ctx_kill]);

  // Retire only killed contexts that no lane holds
  a_retire_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retired_valid |-> !live_r[o_retired] && !busy[o_retired]);

  // A late drop is reported before the lane drops again
  a_late_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_lane_late_drop & late_pend_r) == '0);

  // A released context holds a block for each release
  for (genvar i = 0; i < CONTEXTS; i++) begin : g_release
    a_release_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(lane_release_mask[i]) + 32'(seg_release_mask[i]) + 32'(word_release_mask[i])
        <= 32'(hold_r[i]));
  end

  // Proof form of lane ownership
  a_one_lane_flat :
  assert property (@(posedge i_clk) !i_rst_n || !(launch && busy[launch_ctx] && !chain_fire));

  // The round starts after a pick in flight exactly when that pick fires
  a_rr_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rr_advance == (fire && pick_caught_up_r));

  // Serve no caught-up context that waited nearer the pointer in round-robin order
  logic [CONTEXTS-1:0] waited_r;
  logic [CONTEXTS-1:0] rr_between;

  always_ff @(posedge i_clk) begin
    waited_r <= caught_up;
  end

  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      if (pick_r >= rr_r) begin
        rr_between[i] = CTX_BITS'(i) >= rr_r && CTX_BITS'(i) < pick_r;
      end else begin
        rr_between[i] = CTX_BITS'(i) >= rr_r || CTX_BITS'(i) < pick_r;
      end
    end
  end

  a_rr_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && pick_caught_up_r |-> (waited_r & rr_between) == '0);
`endif

endmodule
