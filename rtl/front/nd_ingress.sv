// Sample ingress

module nd_ingress
  import nd_pkg::*;
#(
    parameter  int unsigned CARRIERS     = NUM_CARRIERS,
    localparam int unsigned CARRIER_BITS = $clog2(CARRIERS),
    localparam int unsigned PAIRS        = (CARRIERS + 1) / 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_s_axis_tvalid,
    output logic                           o_s_axis_tready,
    // TDATA bits outside I and Q are ignored by the interface
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [AXIS_DATA_W-1:0] i_s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  CARRIER_W-1:0] i_s_axis_tuser,
    input  logic                           i_frame_tick,
    input  carrier_cfg_t                   i_cfg          [NUM_CARRIERS],
    // Only the global enable matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t                    i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_restart      [NUM_CARRIERS],
    input  pin_t                           i_search_pin   [NUM_CARRIERS],
    input  pin_t                           i_verify_pin   [NUM_CARRIERS],
    output logic                           o_commit_ready [NUM_CARRIERS],
    output logic                           o_beat         [NUM_CARRIERS],
    output pair_evt_t                      o_pair_evt,
    output smem_wr_t                       o_smem_wr,
    output wr_pos_t                        o_wr_pos       [NUM_CARRIERS],
    output slot_evt_t                      o_slot_evt,
    output logic                           o_realign      [NUM_CARRIERS],
    output logic                           o_realign_drop [NUM_CARRIERS],
    output logic         [     GAIN_W-1:0] o_gain         [NUM_CARRIERS],
    output evt_t                           o_evt_discard,
    output evt_t                           o_evt_overflow
);

  localparam int unsigned SLOT_LEFT_W = 13;
  localparam int unsigned PROD_BITS = IN_SAMPLE_W + GAIN_W + 1;
  localparam int unsigned ACC_W = 13;
  localparam int unsigned THRESH_W = 14;
  localparam int unsigned BLOCK_COUNT_W = $clog2(AGC_BLOCK);
  localparam int unsigned REQUANT_SHIFT = 13;
  localparam int unsigned CHIP_IN_WORD_W = $clog2(CHIPS_PER_WORD);
  localparam int unsigned SAMPLE_BITS = 2 * LEVEL_W;
  localparam int unsigned Q_LSB = 16;

  typedef enum logic [1:0] {
    ADJ_KEEP = 2'd0,
    ADJ_DOWN = 2'd1,
    ADJ_UP   = 2'd2
  } adjust_e;

  // Position of one sample in its carrier's stream
  typedef struct packed {
    logic                   odd;
    logic [CHIP_POS_W-1:0]  chip;
    logic [CHIP_POS_W-1:0]  chip_next;
    logic [RING_CHIP_W-1:0] ring;
    logic [RING_CHIP_W-1:0] ring_next;
    logic                   slot_start;
    logic [SLOT_NUM_W-1:0]  slot_num;
  } position_t;

  // Beat taken at the port
  typedef struct packed {
    logic                          valid;
    logic                          tick;
    logic [CARRIER_W-1:0]          carrier;
    logic signed [IN_SAMPLE_W-1:0] x_i;
    logic signed [IN_SAMPLE_W-1:0] x_q;
  } port_stage_t;

  // Sample with its gains, before the multiply
  typedef struct packed {
    logic                          valid;
    logic [CARRIER_W-1:0]          carrier;
    logic signed [IN_SAMPLE_W-1:0] x_i;
    logic signed [IN_SAMPLE_W-1:0] x_q;
    logic [GAIN_W-1:0]             gain;
    logic [GAIN_W-1:0]             gain_down;
    logic [GAIN_W-1:0]             gain_up;
    adjust_e                       adjust;
    position_t                     position;
  } gain_stage_t;

  // Products for the gain in force and both AGC steps
  typedef struct packed {
    logic                        valid;
    logic [CARRIER_W-1:0]        carrier;
    logic signed [PROD_BITS-1:0] prod_i_keep;
    logic signed [PROD_BITS-1:0] prod_q_keep;
    logic signed [PROD_BITS-1:0] prod_i_down;
    logic signed [PROD_BITS-1:0] prod_q_down;
    logic signed [PROD_BITS-1:0] prod_i_up;
    logic signed [PROD_BITS-1:0] prod_q_up;
    adjust_e                     adjust;
    logic [CHIP_POS_W-1:0]       overwrite_chip;
    position_t                   position;
  } product_stage_t;

  // Requantized levels
  typedef struct packed {
    logic                 valid;
    logic [CARRIER_W-1:0] carrier;
    logic [LEVEL_W-1:0]   u_i;
    logic [LEVEL_W-1:0]   u_q;
    logic                 overflow;
    position_t            position;
  } level_stage_t;

  // Chip ready for its ring write
  typedef struct packed {
    logic                 valid;
    logic [CARRIER_W-1:0] carrier;
    logic                 overflow;
    position_t            position;
  } write_stage_t;

  // Control state at the port side
  port_stage_t                        port_r;
  logic                               running_r        [CARRIERS];
  logic                               phase_r          [CARRIERS];
  logic           [   CHIP_POS_W-1:0] chip_r           [CARRIERS];
  logic           [  RING_CHIP_W-1:0] ring_r           [CARRIERS];
  logic           [  SLOT_LEFT_W-1:0] slot_left_r      [CARRIERS];
  logic           [   SLOT_NUM_W-1:0] slot_num_r       [CARRIERS];
  logic                               slot_started_r   [CARRIERS];
  logic           [       GAIN_W-1:0] gain_r           [CARRIERS];

  // State with restart and frame tick applied
  logic                               eff_running      [CARRIERS];
  logic                               eff_phase        [CARRIERS];
  logic           [   CHIP_POS_W-1:0] eff_chip         [CARRIERS];
  logic           [  RING_CHIP_W-1:0] eff_ring         [CARRIERS];
  logic           [  SLOT_LEFT_W-1:0] eff_left         [CARRIERS];
  logic           [   SLOT_NUM_W-1:0] eff_num          [CARRIERS];
  logic                               eff_started      [CARRIERS];
  logic           [       GAIN_W-1:0] eff_gain         [CARRIERS];
  logic           [     CARRIERS-1:0] tick_hit;
  logic           [     CARRIERS-1:0] tick_moved;
  logic           [     CARRIERS-1:0] tick_drop;
  logic           [     CARRIERS-1:0] secondary;

  // Beat in the counting stage
  logic           [    CARRIER_W-1:0] sel;
  logic           [ CARRIER_BITS-1:0] sel_index;
  logic                               beat_live;
  logic                               beat_discard;
  logic                               completes;
  logic           [  SLOT_LEFT_W-1:0] left_next;
  logic           [   SLOT_NUM_W-1:0] num_next;
  logic           [   CHIP_POS_W-1:0] chip_next;
  logic           [  RING_CHIP_W-1:0] ring_next;
  logic           [  RING_CHIP_W-1:0] ring_last;
  logic           [       GAIN_W-1:0] gain_now;
  gain_stage_t                        gain_nxt;
  evt_t                               discard_r;

  // Later stages
  gain_stage_t                        gain_stage_r;
  product_stage_t                     product_stage_r;
  level_stage_t                       level_stage_r;
  level_stage_t                       chip_stage_r;
  write_stage_t                       write_stage_r;
  logic           [     CARRIERS-1:0] realign_pipe_r   [       5];
  logic           [     CARRIERS-1:0] drop_pipe_r      [       5];

  // AGC decision from the accumulate stage
  logic                               decision_valid;
  logic           [    CARRIER_W-1:0] decision_carrier;
  adjust_e                            decision_dir;
  logic           [       GAIN_W-1:0] decision_gain;
  logic           [        ACC_W-1:0] agc_acc_r        [CARRIERS];
  logic           [BLOCK_COUNT_W-1:0] agc_count_r      [CARRIERS];
  logic           [        ACC_W-1:0] agc_acc_nxt;
  logic                               agc_live;

  // Open ring words
  logic           [  RING_WORD_W-1:0] open_word_r      [CARRIERS];
  logic           [  SAMPLE_BITS-1:0] even_r           [CARRIERS];
  smem_wr_t                           smem_wr_r;

  // Write positions and events
  logic                               wr_active_r      [CARRIERS];
  logic           [   CHIP_POS_W-1:0] wr_chip_r        [CARRIERS];
  logic           [  RING_CHIP_W-1:0] wr_ring_r        [CARRIERS];
  slot_evt_t                          slot_evt_r;
  evt_t                               overflow_r;
  logic           [     CARRIERS-1:0] realign_r;
  logic           [     CARRIERS-1:0] realign_drop_r;

  // Requantize one product to a 4-bit level
  function automatic logic [LEVEL_W-1:0] requant(logic signed [PROD_BITS-REQUANT_SHIFT-1:0] scaled);
    if (scaled > 7) begin
      return 4'sd7;
    end else if (scaled < -8) begin
      return 4'b1000;
    end
    return scaled[LEVEL_W-1:0];
  endfunction

  // Magnitude code of a level, |v| = 2m + 1
  function automatic logic [LEVEL_W-2:0] level_magnitude(logic [LEVEL_W-1:0] level);
    return level[LEVEL_W-1] ? ~level[LEVEL_W-2:0] : level[LEVEL_W-2:0];
  endfunction

  // Gain after one AGC step down
  function automatic logic [GAIN_W-1:0] gain_step_down(logic [GAIN_W-1:0] gain);
    return gain - (gain >> 4);
  endfunction

  // Gain after one AGC step up, saturated
  function automatic logic [GAIN_W-1:0] gain_step_up(logic [GAIN_W-1:0] gain);
    logic [GAIN_W:0] sum;
    sum = {1'b0, gain} + {5'b0, gain[GAIN_W-1:4]};
    return sum[GAIN_W] ? {GAIN_W{1'b1}} : sum[GAIN_W-1:0];
  endfunction

  // Take every beat outside reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_r.valid <= 1'b0;
      port_r.tick  <= 1'b0;
    end else begin
      port_r.valid <= i_s_axis_tvalid && o_s_axis_tready;
      port_r.tick  <= i_frame_tick;
    end
  end

  always_ff @(posedge i_clk) begin
    port_r.carrier <= i_s_axis_tuser;
    port_r.x_i <= i_s_axis_tdata[IN_SAMPLE_W-1:0];
    port_r.x_q <= i_s_axis_tdata[Q_LSB+:IN_SAMPLE_W];
  end

  // Drop TREADY in the cycle reset is asserted, so that no beat is taken at a reset edge
  assign o_s_axis_tready = i_rst_n;

  // Apply restart and frame tick. A tick takes effect ahead of the beat of its own cycle. A
  // tick whose slot 0 does not start where the next slot would have started drops the slot in
  // progress, and no slot is in progress again until that slot 0 starts. A secondary in its
  // pair has the primary's slots and none of its own.
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      secondary[c] = is_secondary(CARRIER_W'(c), i_cfg[c]);
      tick_hit[c] = port_r.tick && running_r[c] && !i_restart[c];
      tick_moved[c] = tick_hit[c] && (SLOT_LEFT_W'(i_cfg[c].window_offset) != slot_left_r[c]);
      tick_drop[c] = tick_moved[c] && slot_started_r[c];
      eff_running[c] = i_restart[c] ? (i_cfg[c].enable && i_glb.enable) : running_r[c];
      eff_phase[c] = i_restart[c] ? 1'b0 : phase_r[c];
      eff_chip[c] = i_restart[c] ? '0 : chip_r[c];
      eff_ring[c] = i_restart[c] ? '0 : ring_r[c];
      eff_left[c] = (i_restart[c] || tick_hit[c]) ? SLOT_LEFT_W'(i_cfg[c].window_offset) :
          slot_left_r[c];
      eff_num[c] = (i_restart[c] || tick_hit[c]) ? '0 : slot_num_r[c];
      eff_started[c] = !i_restart[c] && !tick_moved[c] && slot_started_r[c];
      eff_gain[c] = i_restart[c] ? i_cfg[c].agc_gain_init : gain_r[c];
    end
  end

  // Count samples, chips and slots of the beat's carrier
  always_comb begin
    sel_index = CARRIER_BITS'(fold_carrier(int'(port_r.carrier), CARRIERS));
    sel = CARRIER_W'(sel_index);
    beat_live = port_r.valid && eff_running[sel_index];
    beat_discard = port_r.valid && !eff_running[sel_index];
    completes = eff_phase[sel_index];
    ring_last = ring_chips(i_cfg[sel].nw) - 1'b1;
    chip_next = completes ? eff_chip[sel_index] + 1'b1 : eff_chip[sel_index];
    ring_next = eff_ring[sel_index];
    if (completes) begin
      ring_next = (eff_ring[sel_index] == ring_last) ? '0 : eff_ring[sel_index] + 1'b1;
    end
    left_next = eff_left[sel_index];
    num_next  = eff_num[sel_index];
    if (completes) begin
      if (eff_left[sel_index] == '0) begin
        left_next = SLOT_LEFT_W'(nw_chips(i_cfg[sel].nw) - 1'b1);
        num_next  = eff_num[sel_index] + 1'b1;
      end else begin
        left_next = eff_left[sel_index] - 1'b1;
      end
    end

    // Forward an AGC decision made this cycle
    gain_now = eff_gain[sel_index];
    gain_nxt.valid = beat_live;
    gain_nxt.carrier = sel;
    gain_nxt.x_i = port_r.x_i;
    gain_nxt.x_q = port_r.x_q;
    gain_nxt.gain = gain_now;
    gain_nxt.gain_down = gain_step_down(gain_now);
    gain_nxt.gain_up = gain_step_up(gain_now);
    gain_nxt.adjust = (decision_valid && decision_carrier == sel && !i_restart[sel]) ?
        decision_dir : ADJ_KEEP;
    gain_nxt.position.odd = completes;
    gain_nxt.position.chip = eff_chip[sel_index];
    gain_nxt.position.chip_next = chip_next;
    gain_nxt.position.ring = eff_ring[sel_index];
    gain_nxt.position.ring_next = ring_next;
    gain_nxt.position.slot_start = completes && (eff_left[sel_index] == '0) &&
        !secondary[sel_index];
    gain_nxt.position.slot_num = eff_num[sel_index];
  end

  // Flag where a commit may apply. The register block masks it with its own pending commit and
  // restart, so that no input of this unit reaches the output in the same cycle.
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) o_commit_ready[c] = 1'b0;
    for (int c = 0; c < CARRIERS; c++) begin
      o_commit_ready[c] = !running_r[c] || (port_r.valid && sel == CARRIER_W'(c) && phase_r[c] &&
          slot_left_r[c] == SLOT_LEFT_W'(1));
    end
  end

  // Update the counting state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        running_r[c] <= 1'b0;
        phase_r[c] <= 1'b0;
        chip_r[c] <= '0;
        ring_r[c] <= '0;
        slot_left_r[c] <= '0;
        slot_num_r[c] <= '0;
        slot_started_r[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        running_r[c] <= eff_running[c];
        if (beat_live && sel == CARRIER_W'(c)) begin
          phase_r[c] <= !eff_phase[c];
          chip_r[c] <= chip_next;
          ring_r[c] <= ring_next;
          slot_left_r[c] <= left_next;
          slot_num_r[c] <= num_next;
          slot_started_r[c] <= eff_started[c] || gain_nxt.position.slot_start;
        end else begin
          phase_r[c] <= eff_phase[c];
          chip_r[c] <= eff_chip[c];
          ring_r[c] <= eff_ring[c];
          slot_left_r[c] <= eff_left[c];
          slot_num_r[c] <= eff_num[c];
          slot_started_r[c] <= eff_started[c];
        end
      end
    end
  end

  // Load the gain at restart and step it at a block end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        gain_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (i_restart[c]) begin
          gain_r[c] <= i_cfg[c].agc_gain_init;
        end else if (decision_valid && decision_carrier == CARRIER_W'(c)) begin
          gain_r[c] <= decision_gain;
        end
      end
    end
  end

  // Check the order of each pair's beats
  localparam int unsigned ORDER_COUNT_W = 32;

  logic                          checking_r    [PAIRS];
  logic                          last_second_r [PAIRS];
  logic                          second_waits_r[PAIRS];
  logic      [ORDER_COUNT_W-1:0] lead_r        [PAIRS];
  logic                          eff_checking  [PAIRS];
  logic                          eff_waits     [PAIRS];
  logic      [ORDER_COUNT_W-1:0] eff_lead      [PAIRS];
  logic      [       PAIR_W-1:0] beat_pair;
  logic                          beat_second;
  logic                          order_fail;
  pair_evt_t                     pair_evt_r;

  // Restart the checks at the primary's restart and stop them with CTRL.ENABLE. The lead is
  // n_p - n_s, or n_p while the secondary waits for its restart.
  always_comb begin
    for (int k = 0; k < PAIRS; k++) begin
      eff_checking[k] = checking_r[k];
      eff_waits[k] = second_waits_r[k];
      eff_lead[k] = lead_r[k];
      if (i_restart[2*k]) begin
        eff_checking[k] = i_cfg[2*k].pair && i_cfg[2*k].enable;
        eff_waits[k] = 1'b1;
        eff_lead[k] = '0;
      end
      if (!i_glb.enable) begin
        eff_checking[k] = 1'b0;
        eff_waits[k] = 1'b0;
      end
    end
  end

  // Test the beat in the counting stage, alternation first and then the equal count
  always_comb begin
    beat_pair   = PAIR_W'(sel_index >> 1);
    beat_second = sel_index[0];
    order_fail  = 1'b0;
    if (port_r.valid && eff_checking[beat_pair]) begin
      order_fail = (beat_second == last_second_r[beat_pair]);
      if (beat_second) begin
        order_fail = order_fail ||
            (eff_lead[beat_pair] != (eff_waits[beat_pair] ? ORDER_COUNT_W'(0) : ORDER_COUNT_W'(1)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < PAIRS; k++) begin
        checking_r[k] <= 1'b0;
        last_second_r[k] <= 1'b0;
        second_waits_r[k] <= 1'b0;
        lead_r[k] <= '0;
      end
      pair_evt_r <= '0;
    end else begin
      for (int k = 0; k < PAIRS; k++) begin
        checking_r[k] <= eff_checking[k];
        second_waits_r[k] <= eff_waits[k];
        lead_r[k] <= eff_lead[k];
        if (port_r.valid && beat_pair == PAIR_W'(k)) begin
          last_second_r[k] <= beat_second;
          if (!beat_second) begin
            lead_r[k] <= eff_lead[k] + 1'b1;
          end else if (eff_waits[k]) begin
            second_waits_r[k] <= 1'b0;
          end else begin
            lead_r[k] <= eff_lead[k] - 1'b1;
          end
        end
      end
      pair_evt_r.valid <= order_fail;
      pair_evt_r.pair  <= beat_pair;
    end
  end

  // Register the discard count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
    end else begin
      discard_r.valid   <= beat_discard;
      discard_r.carrier <= sel;
      discard_r.amount  <= 8'd1;
    end
  end

  // Pipe the realign pulses beside the samples
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < 5; stage++) begin
        realign_pipe_r[stage] <= '0;
        drop_pipe_r[stage] <= '0;
      end
    end else begin
      realign_pipe_r[0] <= tick_hit & ~secondary;
      drop_pipe_r[0] <= tick_drop & ~secondary;
      for (int stage = 1; stage < 5; stage++) begin
        for (int c = 0; c < CARRIERS; c++) begin
          realign_pipe_r[stage][c] <= realign_pipe_r[stage-1][c] && !i_restart[c];
          drop_pipe_r[stage][c] <= drop_pipe_r[stage-1][c] && !i_restart[c];
        end
      end
    end
  end

  // Register the gain stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_stage_r.valid <= 1'b0;
    end else begin
      gain_stage_r.valid <= gain_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    gain_stage_r.carrier <= gain_nxt.carrier;
    gain_stage_r.x_i <= gain_nxt.x_i;
    gain_stage_r.x_q <= gain_nxt.x_q;
    gain_stage_r.gain <= gain_nxt.gain;
    gain_stage_r.gain_down <= gain_nxt.gain_down;
    gain_stage_r.gain_up <= gain_nxt.gain_up;
    gain_stage_r.adjust <= gain_nxt.adjust;
    gain_stage_r.position <= gain_nxt.position;
  end

  // Multiply by the gain and by both AGC steps of it. A block-end gain decision can come after
  // the next samples of the carrier are multiplied, and those samples then take a stepped product.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_stage_r.valid <= 1'b0;
    end else begin
      product_stage_r.valid <= gain_stage_r.valid && !i_restart[gain_stage_r.carrier];
    end
  end

  always_ff @(posedge i_clk) begin
    product_stage_r.carrier <= gain_stage_r.carrier;
    product_stage_r.prod_i_keep <= gain_stage_r.x_i * $signed({1'b0, gain_stage_r.gain});
    product_stage_r.prod_q_keep <= gain_stage_r.x_q * $signed({1'b0, gain_stage_r.gain});
    product_stage_r.prod_i_down <= gain_stage_r.x_i * $signed({1'b0, gain_stage_r.gain_down});
    product_stage_r.prod_q_down <= gain_stage_r.x_q * $signed({1'b0, gain_stage_r.gain_down});
    product_stage_r.prod_i_up <= gain_stage_r.x_i * $signed({1'b0, gain_stage_r.gain_up});
    product_stage_r.prod_q_up <= gain_stage_r.x_q * $signed({1'b0, gain_stage_r.gain_up});
    if (decision_valid && decision_carrier == gain_stage_r.carrier) begin
      product_stage_r.adjust <= decision_dir;
    end else begin
      product_stage_r.adjust <= gain_stage_r.adjust;
    end
    product_stage_r.overwrite_chip <= {gain_stage_r.position.chip[CHIP_POS_W-1:CHIP_IN_WORD_W],
                                       {CHIP_IN_WORD_W{1'b1}}} -
        CHIP_POS_W'(ring_chips(
        i_cfg[gain_stage_r.carrier].nw
    ));
    product_stage_r.position <= gain_stage_r.position;
  end

  // Select the product of the gain in force and requantize
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_stage_r.valid <= 1'b0;
    end else begin
      level_stage_r.valid <= product_stage_r.valid && !i_restart[product_stage_r.carrier];
    end
  end

  always_ff @(posedge i_clk) begin
    adjust_e                  adjust;
    logic    [CHIP_POS_W-1:0] search_distance;
    logic    [CHIP_POS_W-1:0] verify_distance;
    pin_t                     search_pin;
    pin_t                     verify_pin;
    adjust = product_stage_r.adjust;
    if (decision_valid && decision_carrier == product_stage_r.carrier) begin
      adjust = decision_dir;
    end
    level_stage_r.carrier <= product_stage_r.carrier;
    case (adjust)
      ADJ_DOWN: begin
        level_stage_r.u_i <= requant(product_stage_r.prod_i_down[PROD_BITS-1:REQUANT_SHIFT]);
        level_stage_r.u_q <= requant(product_stage_r.prod_q_down[PROD_BITS-1:REQUANT_SHIFT]);
      end
      ADJ_UP: begin
        level_stage_r.u_i <= requant(product_stage_r.prod_i_up[PROD_BITS-1:REQUANT_SHIFT]);
        level_stage_r.u_q <= requant(product_stage_r.prod_q_up[PROD_BITS-1:REQUANT_SHIFT]);
      end
      default: begin
        level_stage_r.u_i <= requant(product_stage_r.prod_i_keep[PROD_BITS-1:REQUANT_SHIFT]);
        level_stage_r.u_q <= requant(product_stage_r.prod_q_keep[PROD_BITS-1:REQUANT_SHIFT]);
      end
    endcase

    // Compare the newest chip of the replaced word with both pins. The first write of a word
    // replaces all 16 chips of the previous lap, not only the chip being written.
    search_pin = i_search_pin[product_stage_r.carrier];
    verify_pin = i_verify_pin[product_stage_r.carrier];
    search_distance = product_stage_r.overwrite_chip - search_pin.chip;
    verify_distance = product_stage_r.overwrite_chip - verify_pin.chip;
    level_stage_r.overflow <= product_stage_r.position.odd &&
        ((search_pin.valid && !search_distance[CHIP_POS_W-1]) ||
         (verify_pin.valid && !verify_distance[CHIP_POS_W-1]));
    level_stage_r.position <= product_stage_r.position;
  end

  // Accumulate the AGC block and decide the gain step
  logic [CARRIER_BITS-1:0] level_index;
  assign level_index = CARRIER_BITS'(fold_carrier(int'(level_stage_r.carrier), CARRIERS));

  always_comb begin
    logic [   ACC_W-1:0] acc_new;
    logic [   ACC_W-1:0] target;
    logic [THRESH_W-1:0] upper;
    logic [THRESH_W-1:0] lower;
    logic                live;
    live = level_stage_r.valid && !i_restart[level_stage_r.carrier];
    acc_new = agc_acc_r[level_index] + ((ACC_W'(level_magnitude(level_stage_r.u_i)) +
                                         ACC_W'(level_magnitude(level_stage_r.u_q)) + 1'b1) << 1);
    target = {i_cfg[level_stage_r.carrier].agc_target, 5'b0};
    upper = THRESH_W'(target) + THRESH_W'(target >> 3);
    lower = THRESH_W'(target) - THRESH_W'(target >> 3);
    decision_carrier = level_stage_r.carrier;
    decision_dir = ADJ_KEEP;
    if (THRESH_W'(acc_new) > upper) begin
      decision_dir = ADJ_DOWN;
    end else if (THRESH_W'(acc_new) < lower) begin
      decision_dir = ADJ_UP;
    end
    decision_valid = live && !i_cfg[level_stage_r.carrier].agc_freeze &&
        (agc_count_r[level_index] == {BLOCK_COUNT_W{1'b1}}) &&
        decision_dir != ADJ_KEEP;
    decision_gain = (decision_dir == ADJ_DOWN) ? gain_step_down(gain_r[level_index]) :
        gain_step_up(gain_r[level_index]);
    agc_acc_nxt = acc_new;
    agc_live = live;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        agc_acc_r[c]   <= '0;
        agc_count_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (i_restart[c]) begin
          agc_acc_r[c]   <= '0;
          agc_count_r[c] <= '0;
        end else if (agc_live && level_stage_r.carrier == CARRIER_W'(c)) begin
          agc_count_r[c] <= agc_count_r[c] + 1'b1;
          agc_acc_r[c]   <= (agc_count_r[c] == {BLOCK_COUNT_W{1'b1}}) ? '0 : agc_acc_nxt;
        end
      end
    end
  end

  // Register the chip stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chip_stage_r.valid <= 1'b0;
    end else begin
      chip_stage_r.valid <= agc_live;
    end
  end

  always_ff @(posedge i_clk) begin
    chip_stage_r.carrier <= level_stage_r.carrier;
    chip_stage_r.u_i <= level_stage_r.u_i;
    chip_stage_r.u_q <= level_stage_r.u_q;
    chip_stage_r.overflow <= level_stage_r.overflow;
    chip_stage_r.position <= level_stage_r.position;
  end

  // Place the chip in its open word and write the whole word
  logic [  CARRIER_BITS-1:0] chip_index;
  logic                      chip_live;
  logic [     CHIP_BITS-1:0] chip_value;
  logic [CHIP_IN_WORD_W-1:0] chip_slot;
  logic [   RING_WORD_W-1:0] word_value;

  assign chip_index = CARRIER_BITS'(fold_carrier(int'(chip_stage_r.carrier), CARRIERS));

  always_comb begin
    chip_live = chip_stage_r.valid && !i_restart[chip_stage_r.carrier];
    chip_value = {chip_stage_r.u_q, chip_stage_r.u_i, even_r[chip_index]};
    chip_slot = chip_stage_r.position.ring[CHIP_IN_WORD_W-1:0];
    word_value = (chip_slot == '0) ? '0 : open_word_r[chip_index];
    word_value[chip_slot*CHIP_BITS+:CHIP_BITS] = chip_value;
  end

  always_ff @(posedge i_clk) begin
    if (chip_live) begin
      if (chip_stage_r.position.odd) begin
        open_word_r[chip_index] <= word_value;
      end else begin
        even_r[chip_index] <= {chip_stage_r.u_q, chip_stage_r.u_i};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      smem_wr_r.valid <= 1'b0;
      write_stage_r.valid <= 1'b0;
    end else begin
      smem_wr_r.valid <= chip_live && chip_stage_r.position.odd;
      write_stage_r.valid <= chip_live && chip_stage_r.position.odd;
    end
  end

  always_ff @(posedge i_clk) begin
    smem_wr_r.carrier <= chip_stage_r.carrier;
    smem_wr_r.word <= REGION_W'(chip_stage_r.position.ring >> CHIP_IN_WORD_W);
    smem_wr_r.data <= word_value;
    write_stage_r.carrier <= chip_stage_r.carrier;
    write_stage_r.overflow <= chip_stage_r.overflow;
    write_stage_r.position <= chip_stage_r.position;
  end

  assign o_smem_wr = smem_wr_r;

  // Advance the write position after the write
  logic write_live;
  assign write_live = write_stage_r.valid && !i_restart[write_stage_r.carrier];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        wr_active_r[c] <= 1'b0;
        wr_chip_r[c]   <= '0;
        wr_ring_r[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (i_restart[c]) begin
          wr_active_r[c] <= i_cfg[c].enable && i_glb.enable;
          wr_chip_r[c]   <= '0;
          wr_ring_r[c]   <= '0;
        end else if (write_live && write_stage_r.carrier == CARRIER_W'(c)) begin
          wr_chip_r[c] <= write_stage_r.position.chip_next;
          wr_ring_r[c] <= write_stage_r.position.ring_next;
        end
      end
    end
  end

  // Report slot starts, overflows and realignments with the position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_evt_r <= '0;
      overflow_r <= '0;
      realign_r <= '0;
      realign_drop_r <= '0;
    end else begin
      slot_evt_r.valid <= write_live && write_stage_r.position.slot_start;
      slot_evt_r.carrier <= write_stage_r.carrier;
      slot_evt_r.slot_num <= write_stage_r.position.slot_num;
      slot_evt_r.start_chip <= write_stage_r.position.chip;
      overflow_r.valid <= write_live && write_stage_r.overflow;
      overflow_r.carrier <= write_stage_r.carrier;
      overflow_r.amount <= 8'd1;
      for (int c = 0; c < CARRIERS; c++) begin
        realign_r[c] <= realign_pipe_r[4][c] && !i_restart[c];
        realign_drop_r[c] <= drop_pipe_r[4][c] && !i_restart[c];
      end
    end
  end

  // Drive the outputs
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      o_wr_pos[c]       = '0;
      o_realign[c]      = 1'b0;
      o_realign_drop[c] = 1'b0;
      o_gain[c]         = '0;
    end
    for (int c = 0; c < CARRIERS; c++) begin
      o_wr_pos[c].active = wr_active_r[c];
      o_wr_pos[c].chip = wr_chip_r[c];
      o_wr_pos[c].ring = wr_ring_r[c];
      o_realign[c] = realign_r[c];
      o_realign_drop[c] = realign_drop_r[c];
      o_gain[c] = gain_r[c];
    end
  end

  assign o_slot_evt = slot_evt_r;
  assign o_evt_discard = discard_r;
  assign o_evt_overflow = overflow_r;
  assign o_pair_evt = pair_evt_r;

  // Show the beat in the counting stage to the register block, which restarts a pair after it
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) o_beat[c] = 1'b0;
    for (int c = 0; c < CARRIERS; c++) begin
      o_beat[c] = port_r.valid && sel_index == CARRIER_BITS'(c);
    end
  end

  // Reject a size outside the carrier numbers
  if (CARRIERS < 2 || CARRIERS > NUM_CARRIERS) begin : g_carriers_check
    $error("nd_ingress: CARRIERS must be from 2 to %0d", NUM_CARRIERS);
  end

`ifndef SYNTHESIS
  // Check a chip only follows a live level stage
  a_chip_follows_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chip_stage_r.valid |-> $past(agc_live));

  // Check the port handshake
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_axis_tready);
  a_tready_high :
  assert property (@(posedge i_clk) i_rst_n |-> o_s_axis_tready);

  // Check the ring write stays inside the carrier's ring
  a_write_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_smem_wr.valid && !i_restart[o_smem_wr.carrier] |->
      o_smem_wr.word < ring_words(
      i_cfg[o_smem_wr.carrier].nw
  ));

  // Check ring and slot ranges
  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier_checks
    a_ring_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_pos[c].active && !i_restart[c] |-> o_wr_pos[c].ring < ring_chips(
        i_cfg[c].nw
    ));
    a_slot_left_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        running_r[c] && !i_restart[c] |-> slot_left_r[c] < SLOT_LEFT_W'(nw_chips(
        i_cfg[c].nw
    )));
  end

  // Check one slot event per written chip
  a_slot_evt_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_evt.valid |-> o_wr_pos[o_slot_evt.carrier].chip == o_slot_evt.start_chip + 1);
`endif

endmodule
