// Verification segment-end DPDI unit

module nd_vsegend
  import nd_pkg::*;
  import nd_vlane_pkg::*;
  import nd_verify_pkg::*;
#(
    parameter  int unsigned LANES      = NUM_VLANES,
    parameter  int unsigned STATE_ROWS = NUM_CTX,
    localparam int unsigned LANE_BITS  = $clog2(LANES),
    localparam int unsigned ROW_BITS   = $clog2(STATE_ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Segment ends from the lanes
    input  logic              i_seg_valid[LANES],
    input  vseg_t             i_seg      [LANES],
    output logic  [LANES-1:0] o_seg_ready,

    // Word statistics
    input  logic       i_out_space,
    output logic       o_push,
    output word_stat_t o_stat,

    // Block completion
    output logic             o_done,
    output logic             o_done_release,
    output logic [CTX_W-1:0] o_done_ctx
);

  localparam int unsigned MAX_EXP = 6;
  localparam int unsigned SUM_W = DPDI_W + 1;
  localparam int unsigned PRODUCT_W = 2 * MANT_W;
  localparam int unsigned DIFF_W = PRODUCT_W + 1;
  localparam int unsigned SHIFT_W = EXP_W + 1;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned LAST_STEP = 14;
  localparam int unsigned WRITE_STEP = 10;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_ITEMS
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // Accepted segment end
  vseg_t seg_r;
  logic [LANE_BITS-1:0] rr_r;
  logic [LANE_BITS-1:0] pick;
  logic pick_valid;
  logic accept;
  logic queue_push;
  logic queue_full;
  logic queue_empty;
  // Room is taken from o_full alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  vseg_t queue_head;
  logic [STEP_W-1:0] step_r;

  // DPDI RAM, with the segment's branch held apart from the other branch
  logic ram_en;
  logic ram_we;
  ctx_dpdi_t ram_rdata;
  ctx_dpdi_t ram_wdata;
  mant_t [NUM_CORR-1:0] prev_r;
  mant_t [NUM_CORR-1:0] other_r;
  dpdi_t [NUM_CORR-1:0] running_r;

  // Exponent stage
  logic exp_valid_r;
  logic [CORR_W-1:0] exp_item_r;
  segsum_t exp_z_r;
  logic [EXP_W-1:0] exp_r;
  segsum_t issue_z;
  logic [EXP_W-1:0] issue_exp;

  // Mantissa stage
  logic mant_valid_r;
  logic [CORR_W-1:0] mant_item_r;
  mant_t mant_r;

  // Product stage
  logic prod_valid_r;
  logic [CORR_W-1:0] prod_item_r;
  mant_t prod_mant_r;
  logic [SHIFT_W-1:0] prod_shift_r;
  logic signed [PRODUCT_W-1:0] prod_ac_r;
  logic signed [PRODUCT_W-1:0] prod_bd_r;
  logic signed [PRODUCT_W-1:0] prod_bc_r;
  logic signed [PRODUCT_W-1:0] prod_ad_r;

  // Aligned difference stage
  logic diff_valid_r;
  logic [CORR_W-1:0] diff_item_r;
  mant_t diff_mant_r;
  logic signed [SUM_W-1:0] diff_re_r;
  logic signed [SUM_W-1:0] diff_im_r;
  logic signed [DIFF_W-1:0] diff_re;
  logic signed [DIFF_W-1:0] diff_im;

  // Accumulate stage
  logic acc_valid_r;
  logic [CORR_W-1:0] acc_item_r;
  logic signed [SUM_W-1:0] acc_re;
  logic signed [SUM_W-1:0] acc_im;

  // Magnitude stages
  logic abs_valid_r;
  logic [CORR_W-1:0] abs_item_r;
  logic [DPDI_W-1:0] abs_re_r;
  logic [DPDI_W-1:0] abs_im_r;
  logic order_valid_r;
  logic [CORR_W-1:0] order_item_r;
  logic [DPDI_W-1:0] hi_r;
  logic [DPDI_W-1:0] lo_r;
  logic part_valid_r;
  logic [CORR_W-1:0] part_item_r;
  logic [DPDI_W-1:0] part_hi_r;
  logic [DPDI_W-1:0] part_lo_r;
  logic [STAT_W:0] mag_sum;
  logic [NUM_CORR-1:0][STAT_W-1:0] mag_r;

  // Saturate a 33-bit sum to 32 bits
  function automatic logic signed [DPDI_W-1:0] sat32(logic signed [SUM_W-1:0] value);
    if (value[SUM_W-1] != value[SUM_W-2]) begin
      return value[SUM_W-1] ? {1'b1, {(DPDI_W - 1) {1'b0}}} : {1'b0, {(DPDI_W - 1) {1'b1}}};
    end
    return value[DPDI_W-1:0];
  endfunction

  // Smallest exponent that fits one part
  function automatic logic [EXP_W-1:0] part_exp(logic signed [SEGSUM_W-1:0] value);
    logic [EXP_W-1:0] result;
    result = EXP_W'(MAX_EXP);
    for (int e = MAX_EXP; e >= 0; e--) begin
      if (32'(signed'(value)) >= -(32'sd128 <<< e) && 32'(signed'(value)) <= (32'sd127 <<< e)) begin
        result = EXP_W'(e);
      end
    end
    return result;
  endfunction

  // Round one part to its mantissa
  function automatic logic signed [MANT_W-1:0] part_mant(logic signed [SEGSUM_W-1:0] value,
                                                         logic [EXP_W-1:0] e);
    logic signed [SEGSUM_W:0] rounded;
    rounded = (SEGSUM_W + 1)'(value);
    if (e != '0) begin
      rounded = rounded + ((SEGSUM_W + 1)'(1) << (e - 1'b1));
    end
    return MANT_W'(rounded >>> e);
  endfunction

  // Pick a lane round robin
  always_comb begin
    pick = rr_r;
    pick_valid = 1'b0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (i_seg_valid[(32'(rr_r)+k)%LANES]) begin
        pick = LANE_BITS'((32'(rr_r) + k) % LANES);
        pick_valid = 1'b1;
      end
    end
  end

  assign queue_push = pick_valid && !queue_full;

  always_comb begin
    o_seg_ready = '0;
    if (queue_push) begin
      o_seg_ready[pick] = 1'b1;
    end
  end

  // Queue segment ends so that lanes move on
  nd_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(vseg_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (i_seg[pick]),
      .o_full (queue_full),
      .i_pop  (accept),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign accept = state_r == ST_IDLE && !queue_empty && i_out_space;

  // Sequence one segment end
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (accept) begin
          state_nxt = ST_READ;
        end
      end
      ST_READ: state_nxt = ST_ITEMS;
      ST_ITEMS: begin
        if (step_r == STEP_W'(LAST_STEP)) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      rr_r <= '0;
      step_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (queue_push) begin
        rr_r <= pick + 1'b1;
      end
      step_r <= (state_r == ST_ITEMS) ? step_r + 1'b1 : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      seg_r <= queue_head;
    end
  end

  // Read the context row, write it back after the last item. The next segment end of any
  // branch is accepted only after the write, so back-to-back segment ends of one context need
  // no forwarding.
  assign ram_en = accept || (state_r == ST_ITEMS && step_r == STEP_W'(WRITE_STEP));
  assign ram_we = state_r == ST_ITEMS;

  // Clear the row first, because elaboration reads back a row that is only written by index
  always_comb begin
    ram_wdata = '0;
    ram_wdata.running = running_r;
    ram_wdata.prev[seg_r.branch] = prev_r;
    ram_wdata.prev[!seg_r.branch] = other_r;
  end

  nd_ram_sp #(
      .DEPTH(STATE_ROWS),
      .WIDTH($bits(ctx_dpdi_t))
  ) u_dpdi_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ROW_BITS'(accept ? queue_head.ctx : seg_r.ctx)),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Issue the six items
  always_comb begin
    issue_z   = seg_r.z[step_r[CORR_W-1:0]];
    issue_exp = part_exp(issue_z.re);
    if (part_exp(issue_z.im) > issue_exp) begin
      issue_exp = part_exp(issue_z.im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_valid_r   <= 1'b0;
      mant_valid_r  <= 1'b0;
      prod_valid_r  <= 1'b0;
      diff_valid_r  <= 1'b0;
      acc_valid_r   <= 1'b0;
      abs_valid_r   <= 1'b0;
      order_valid_r <= 1'b0;
      part_valid_r  <= 1'b0;
    end else begin
      exp_valid_r   <= state_r == ST_ITEMS && step_r < STEP_W'(NUM_CORR);
      mant_valid_r  <= exp_valid_r;
      prod_valid_r  <= mant_valid_r;
      diff_valid_r  <= prod_valid_r;
      acc_valid_r   <= diff_valid_r;
      abs_valid_r   <= acc_valid_r && seg_r.last;
      order_valid_r <= abs_valid_r;
      part_valid_r  <= order_valid_r;
    end
  end

  // Find the exponent
  always_ff @(posedge i_clk) begin
    exp_item_r <= step_r[CORR_W-1:0];
    exp_z_r <= issue_z;
    exp_r <= issue_exp;
  end

  // Round to mantissas
  always_ff @(posedge i_clk) begin
    mant_item_r <= exp_item_r;
    mant_r.re   <= part_mant(exp_z_r.re, exp_r);
    mant_r.im   <= part_mant(exp_z_r.im, exp_r);
    mant_r.exp  <= exp_r;
  end

  // Multiply by the previous value
  always_ff @(posedge i_clk) begin
    prod_item_r <= mant_item_r;
    prod_mant_r <= mant_r;
    prod_shift_r <= SHIFT_W'(mant_r.exp) + SHIFT_W'(prev_r[mant_item_r].exp);
    prod_ac_r <= mant_r.re * prev_r[mant_item_r].re;
    prod_bd_r <= mant_r.im * prev_r[mant_item_r].im;
    prod_bc_r <= mant_r.im * prev_r[mant_item_r].re;
    prod_ad_r <= mant_r.re * prev_r[mant_item_r].im;
  end

  // Form and align the differential product
  always_comb begin
    diff_re = DIFF_W'(prod_ac_r) + DIFF_W'(prod_bd_r);
    diff_im = DIFF_W'(prod_bc_r) - DIFF_W'(prod_ad_r);
  end

  always_ff @(posedge i_clk) begin
    diff_item_r <= prod_item_r;
    diff_mant_r <= prod_mant_r;
    diff_re_r   <= SUM_W'(diff_re) <<< prod_shift_r;
    diff_im_r   <= SUM_W'(diff_im) <<< prod_shift_r;
  end

  // Accumulate with saturation. The sums of a paired word stay below the clamp in any order of
  // the two branches' segment ends, so sat32 never acts.
  always_comb begin
    acc_re = SUM_W'(running_r[diff_item_r].re) + diff_re_r;
    acc_im = SUM_W'(running_r[diff_item_r].im) + diff_im_r;
  end

  // Start the word on the primary's first segment, and only store the secondary's first values
  always_ff @(posedge i_clk) begin
    if (state_r == ST_READ) begin
      prev_r <= ram_rdata.prev[seg_r.branch];
      other_r <= ram_rdata.prev[!seg_r.branch];
      running_r <= ram_rdata.running;
    end else if (diff_valid_r) begin
      prev_r[diff_item_r] <= diff_mant_r;
      if (seg_r.first) begin
        if (!seg_r.branch) begin
          running_r[diff_item_r] <= '0;
        end
      end else begin
        running_r[diff_item_r].re <= sat32(acc_re);
        running_r[diff_item_r].im <= sat32(acc_im);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    acc_item_r <= diff_item_r;
  end

  // Take absolute values
  always_ff @(posedge i_clk) begin
    abs_item_r <= acc_item_r;
    abs_re_r <= running_r[acc_item_r].re[DPDI_W-1]
        ? DPDI_W'(-running_r[acc_item_r].re) : DPDI_W'(running_r[acc_item_r].re);
    abs_im_r <= running_r[acc_item_r].im[DPDI_W-1]
        ? DPDI_W'(-running_r[acc_item_r].im) : DPDI_W'(running_r[acc_item_r].im);
  end

  // Order the parts
  always_ff @(posedge i_clk) begin
    order_item_r <= abs_item_r;
    hi_r <= (abs_re_r >= abs_im_r) ? abs_re_r : abs_im_r;
    lo_r <= (abs_re_r >= abs_im_r) ? abs_im_r : abs_re_r;
  end

  // Scale the smaller part
  always_ff @(posedge i_clk) begin
    part_item_r <= order_item_r;
    part_hi_r   <= hi_r;
    part_lo_r   <= (lo_r >> 2) + (lo_r >> 3);
  end

  // Add and clamp
  assign mag_sum = (STAT_W + 1)'(part_hi_r) + (STAT_W + 1)'(part_lo_r);

  always_ff @(posedge i_clk) begin
    if (part_valid_r) begin
      mag_r[part_item_r] <= mag_sum[STAT_W] ? '1 : mag_sum[STAT_W-1:0];
    end
  end

  // Assemble the word statistic
  always_comb begin
    o_stat.ctx = seg_r.ctx;
    o_stat.word = seg_r.word;
    o_stat.t_early = mag_r[0];
    o_stat.t_ontime = mag_r[1];
    o_stat.t_late = mag_r[2];
    o_stat.u_early = mag_r[3];
    o_stat.u_ontime = mag_r[4];
    o_stat.u_late = mag_r[5];
    o_stat.s_re = running_r[1].re;
    o_stat.s_im = running_r[1].im;
    o_stat.su_re = running_r[4].re;
    o_stat.su_im = running_r[4].im;
  end

  assign o_push = state_r == ST_ITEMS && step_r == STEP_W'(LAST_STEP) && seg_r.last;
  assign o_done = state_r == ST_ITEMS && step_r == STEP_W'(LAST_STEP);
  assign o_done_release = !seg_r.last;
  assign o_done_ctx = seg_r.ctx;

`ifndef SYNTHESIS
  // Accept only with room for the statistic
  a_accept_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_out_space);

  // Magnitudes land before the push
  a_push_after_items :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |-> !part_valid_r && !abs_valid_r);
`endif

endmodule
