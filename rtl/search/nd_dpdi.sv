// Search DPDI and statistics

module nd_dpdi
  import nd_pkg::*;
  import nd_search_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_valid,
    input  logic                                     i_slot,
    input  logic        [   HYP_W-1:0]               i_h,
    input  logic        [  LANE_W-1:0]               i_lane,
    input  logic                                     i_seg_first,
    input  logic                                     i_seg_last,
    input  logic                                     i_pass_last,
    input  logic                                     i_resume,
    input  logic                                     i_emit,
    input  logic        [   EXP_W-1:0]               i_exp,
    input  logic signed [NUM_SIGS-1:0][SEGSUM_W-1:0] i_re,
    input  logic signed [NUM_SIGS-1:0][SEGSUM_W-1:0] i_im,
    output stat_t                                    o_stat,
    output pass_done_t                               o_pass_done
);

  // State of four signatures of one lane
  typedef struct packed {
    logic signed [GROUP_SIGS-1:0][MANT_W-1:0] mant_re;
    logic signed [GROUP_SIGS-1:0][MANT_W-1:0] mant_im;
    logic signed [GROUP_SIGS-1:0][DPDI_W-1:0] sum_re;
    logic signed [GROUP_SIGS-1:0][DPDI_W-1:0] sum_im;
    logic [EXP_W-1:0]                         exp;
  } dpdi_row_t;

  // Tags that travel with one group
  typedef struct packed {
    logic              slot;
    logic [HYP_W-1:0]  h;
    logic [LANE_W-1:0] lane;
    logic [1:0]        group;
    logic              seg_first;
    logic              seg_last;
    logic              pass_last;
    logic              resume;
    logic              emit;
  } group_tag_t;

  logic        [           2:0]               stream_r;
  logic                                       stream_valid;
  logic        [           1:0]               stream_group;
  group_tag_t                                 hold_tag_r;
  logic        [     EXP_W-1:0]               hold_exp_r;

  logic                                       mant_valid_r;
  group_tag_t                                 mant_tag_r;
  logic        [     EXP_W-1:0]               mant_exp_r;
  logic signed [GROUP_SIGS-1:0][  MANT_W-1:0] mant_re_r;
  logic signed [GROUP_SIGS-1:0][  MANT_W-1:0] mant_im_r;

  dpdi_row_t                                  row_rd;
  dpdi_row_t                                  bank_rd       [2];
  logic        [           1:0]               read_group;
  logic        [      LANE_W:0]               read_row;
  logic        [      LANE_W:0]               write_row;
  dpdi_row_t                                  row_wr;

  logic                                       mul_valid_r;
  group_tag_t                                 mul_tag_r;
  logic        [   SHIFT_W-1:0]               mul_shift_r;
  logic        [     EXP_W-1:0]               mul_exp_r;
  logic signed [GROUP_SIGS-1:0][  MANT_W-1:0] mul_mant_re_r;
  logic signed [GROUP_SIGS-1:0][  MANT_W-1:0] mul_mant_im_r;
  logic signed [GROUP_SIGS-1:0][  DPDI_W-1:0] mul_sum_re_r;
  logic signed [GROUP_SIGS-1:0][  DPDI_W-1:0] mul_sum_im_r;
  logic signed [GROUP_SIGS-1:0][2*MANT_W-1:0] prod_ac_r;
  logic signed [GROUP_SIGS-1:0][2*MANT_W-1:0] prod_bd_r;
  logic signed [GROUP_SIGS-1:0][2*MANT_W-1:0] prod_bc_r;
  logic signed [GROUP_SIGS-1:0][2*MANT_W-1:0] prod_ad_r;

  logic                                       add_valid_r;
  group_tag_t                                 add_tag_r;
  logic        [   SHIFT_W-1:0]               add_shift_r;
  logic        [     EXP_W-1:0]               add_exp_r;
  logic signed [GROUP_SIGS-1:0][  MANT_W-1:0] add_mant_re_r;
  logic signed [GROUP_SIGS-1:0][  MANT_W-1:0] add_mant_im_r;
  logic signed [GROUP_SIGS-1:0][  DPDI_W-1:0] add_sum_re_r;
  logic signed [GROUP_SIGS-1:0][  DPDI_W-1:0] add_sum_im_r;
  logic signed [GROUP_SIGS-1:0][  PROD_W-1:0] diff_re_r;
  logic signed [GROUP_SIGS-1:0][  PROD_W-1:0] diff_im_r;

  logic                                       acc_valid_r;
  group_tag_t                                 acc_tag_r;
  logic        [     EXP_W-1:0]               acc_exp_r;
  logic signed [GROUP_SIGS-1:0][  MANT_W-1:0] acc_mant_re_r;
  logic signed [GROUP_SIGS-1:0][  MANT_W-1:0] acc_mant_im_r;
  logic signed [GROUP_SIGS-1:0][  DPDI_W-1:0] acc_sum_re_r;
  logic signed [GROUP_SIGS-1:0][  DPDI_W-1:0] acc_sum_im_r;

  logic                                       abs_valid_r;
  group_tag_t                                 abs_tag_r;
  logic        [GROUP_SIGS-1:0][  STAT_W-1:0] abs_re_r;
  logic        [GROUP_SIGS-1:0][  STAT_W-1:0] abs_im_r;

  logic                                       order_valid_r;
  // One tag type runs the whole pipeline, the lane and segment fields end here
  /* verilator lint_off UNUSEDSIGNAL */
  group_tag_t                                 order_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [GROUP_SIGS-1:0][  STAT_W-1:0] hi_r;
  logic        [GROUP_SIGS-1:0][  STAT_W-1:0] lo_r;

  // Stream the four signature groups of a lane, one a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_r <= '0;
    end else begin
      stream_r <= {stream_r[1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      hold_tag_r.slot <= i_slot;
      hold_tag_r.h <= i_h;
      hold_tag_r.lane <= i_lane;
      hold_tag_r.group <= '0;
      hold_tag_r.seg_first <= i_seg_first;
      hold_tag_r.seg_last <= i_seg_last;
      hold_tag_r.pass_last <= i_pass_last;
      hold_tag_r.resume <= i_resume;
      hold_tag_r.emit <= i_emit;
      hold_exp_r <= i_exp;
    end
  end

  assign stream_valid = i_valid || (|stream_r);
  assign stream_group = {stream_r[1] | stream_r[2], stream_r[0] | stream_r[2]};

  // Round each part to an 8-bit mantissa
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mant_valid_r <= 1'b0;
    end else begin
      mant_valid_r <= stream_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    group_tag_t               tag;
    logic        [ EXP_W-1:0] e;
    logic signed [SEGSUM_W:0] half;
    if (i_valid) begin
      tag = '{
          slot: i_slot,
          h: i_h,
          lane: i_lane,
          group: 2'd0,
          seg_first: i_seg_first,
          seg_last: i_seg_last,
          pass_last: i_pass_last,
          resume: i_resume,
          emit: i_emit
      };
      e = i_exp;
    end else begin
      tag = hold_tag_r;
      tag.group = stream_group;
      e = hold_exp_r;
    end
    half = (e == '0) ? '0 : ((SEGSUM_W + 1)'(1) <<< (e - 1'b1));
    for (int q = 0; q < GROUP_SIGS; q++) begin
      logic signed [SEGSUM_W:0] round_re;
      logic signed [SEGSUM_W:0] round_im;
      round_re = (SEGSUM_W + 1)'($signed(i_re[4*tag.group+2'(q)])) + half;
      round_im = (SEGSUM_W + 1)'($signed(i_im[4*tag.group+2'(q)])) + half;
      mant_re_r[q] <= MANT_W'(round_re >>> e);
      mant_im_r[q] <= MANT_W'(round_im >>> e);
    end
    mant_tag_r <= tag;
    mant_exp_r <= e;
  end

  // Read the previous segment of the same lane and group. Even and odd groups sit in two banks
  // of 96 rows so that each bank fits a 128-row register file. Both enables are held low in
  // reset because the stream flops are unknown until the first reset edge.
  assign read_group = i_valid ? 2'd0 : stream_group;
  assign read_row   = {i_valid ? i_lane : hold_tag_r.lane, read_group[1]};
  assign write_row  = {acc_tag_r.lane, acc_tag_r.group[1]};

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    nd_ram_1r1w #(
        .DEPTH(DPDI_ROWS / 2),
        .WIDTH(DPDI_ROW_W)
    ) u_state (
        .i_clk  (i_clk),
        .i_re   (stream_valid && i_rst_n && (read_group[0] == 1'(bank))),
        .i_raddr(read_row),
        .o_rdata(bank_rd[bank]),
        .i_we   (acc_valid_r && i_rst_n && (acc_tag_r.group[0] == 1'(bank))),
        .i_waddr(write_row),
        .i_wdata(row_wr)
    );
  end

  assign row_rd = bank_rd[mant_tag_r.group[0]];

  // Multiply m_l by conj(m_(l-1))
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= 1'b0;
    end else begin
      mul_valid_r <= mant_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < GROUP_SIGS; q++) begin
      prod_ac_r[q] <= $signed(mant_re_r[q]) * $signed(row_rd.mant_re[q]);
      prod_bd_r[q] <= $signed(mant_im_r[q]) * $signed(row_rd.mant_im[q]);
      prod_bc_r[q] <= $signed(mant_im_r[q]) * $signed(row_rd.mant_re[q]);
      prod_ad_r[q] <= $signed(mant_re_r[q]) * $signed(row_rd.mant_im[q]);
    end
    mul_tag_r <= mant_tag_r;
    mul_exp_r <= mant_exp_r;
    mul_shift_r <= SHIFT_W'(mant_exp_r) + SHIFT_W'(row_rd.exp);
    mul_mant_re_r <= mant_re_r;
    mul_mant_im_r <= mant_im_r;
    mul_sum_re_r <= row_rd.sum_re;
    mul_sum_im_r <= row_rd.sum_im;
  end

  // Form the differential product
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= mul_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < GROUP_SIGS; q++) begin
      diff_re_r[q] <= PROD_W'($signed(prod_ac_r[q])) + PROD_W'($signed(prod_bd_r[q]));
      diff_im_r[q] <= PROD_W'($signed(prod_bc_r[q])) - PROD_W'($signed(prod_ad_r[q]));
    end
    add_tag_r <= mul_tag_r;
    add_exp_r <= mul_exp_r;
    add_shift_r <= mul_shift_r;
    add_mant_re_r <= mul_mant_re_r;
    add_mant_im_r <= mul_mant_im_r;
    add_sum_re_r <= mul_sum_re_r;
    add_sum_im_r <= mul_sum_im_r;
  end

  // Align and accumulate with saturation. The first segment starts the sum at zero, except in the
  // secondary's pass of a pass pair, whose first segment keeps the primary's sum and forms no
  // product, because a product across the two branches would mix their carrier phases.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
    end else begin
      acc_valid_r <= add_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < GROUP_SIGS; q++) begin
      logic signed [DPDI_W:0] wide_re;
      logic signed [DPDI_W:0] wide_im;
      wide_re = (DPDI_W + 1)'($signed(add_sum_re_r[q])) +
          ((DPDI_W + 1)'($signed(diff_re_r[q])) <<< add_shift_r);
      wide_im = (DPDI_W + 1)'($signed(add_sum_im_r[q])) +
          ((DPDI_W + 1)'($signed(diff_im_r[q])) <<< add_shift_r);
      if (add_tag_r.seg_first) begin
        acc_sum_re_r[q] <= add_tag_r.resume ? add_sum_re_r[q] : '0;
        acc_sum_im_r[q] <= add_tag_r.resume ? add_sum_im_r[q] : '0;
      end else begin
        acc_sum_re_r[q] <= saturate(wide_re);
        acc_sum_im_r[q] <= saturate(wide_im);
      end
    end
    acc_tag_r <= add_tag_r;
    acc_exp_r <= add_exp_r;
    acc_mant_re_r <= add_mant_re_r;
    acc_mant_im_r <= add_mant_im_r;
  end

  always_comb begin
    row_wr.mant_re = acc_mant_re_r;
    row_wr.mant_im = acc_mant_im_r;
    row_wr.sum_re = acc_sum_re_r;
    row_wr.sum_im = acc_sum_im_r;
    row_wr.exp = acc_exp_r;
  end

  // Take magnitudes of the final sums, none from the primary's pass of a pass pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abs_valid_r   <= 1'b0;
      order_valid_r <= 1'b0;
    end else begin
      abs_valid_r   <= acc_valid_r && acc_tag_r.seg_last && acc_tag_r.emit;
      order_valid_r <= abs_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < GROUP_SIGS; q++) begin
      abs_re_r[q] <= acc_sum_re_r[q][DPDI_W-1] ? STAT_W'(-acc_sum_re_r[q]) : STAT_W'(acc_sum_re_r[q]);
      abs_im_r[q] <= acc_sum_im_r[q][DPDI_W-1] ? STAT_W'(-acc_sum_im_r[q]) : STAT_W'(acc_sum_im_r[q]);
    end
    abs_tag_r <= acc_tag_r;
  end

  // Order the parts
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < GROUP_SIGS; q++) begin
      if (abs_re_r[q] >= abs_im_r[q]) begin
        hi_r[q] <= abs_re_r[q];
        lo_r[q] <= abs_im_r[q];
      end else begin
        hi_r[q] <= abs_im_r[q];
        lo_r[q] <= abs_re_r[q];
      end
    end
    order_tag_r <= abs_tag_r;
  end

  logic                              sum_valid_r;
  logic                              sum_slot_r;
  logic [     HYP_W-1:0]             sum_h_r;
  logic [           1:0]             sum_group_r;
  logic                              sum_pass_last_r;
  logic [GROUP_SIGS-1:0][STAT_W-1:0] sum_hi_r;
  logic [GROUP_SIGS-1:0][STAT_W-1:0] sum_lo_r;

  // Add the two lo terms ahead of hi to keep the carry chain of the output stage short
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= order_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < GROUP_SIGS; q++) begin
      sum_hi_r[q] <= hi_r[q];
      sum_lo_r[q] <= (lo_r[q] >> 2) + (lo_r[q] >> 3);
    end
    sum_slot_r <= order_tag_r.slot;
    sum_h_r <= order_tag_r.h;
    sum_group_r <= order_tag_r.group;
    sum_pass_last_r <= order_tag_r.pass_last;
  end

  // Add hi and saturate, then emit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat.valid <= 1'b0;
      o_pass_done  <= '0;
    end else begin
      o_stat.valid <= sum_valid_r;
      o_pass_done.valid <= sum_valid_r && sum_pass_last_r && (sum_group_r == 2'd3);
      o_pass_done.slot <= sum_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < GROUP_SIGS; q++) begin
      logic [STAT_W:0] total;
      total = (STAT_W + 1)'(sum_hi_r[q]) + (STAT_W + 1)'(sum_lo_r[q]);
      o_stat.t[q] <= total[STAT_W] ? '1 : total[STAT_W-1:0];
    end
    o_stat.slot <= sum_slot_r;
    o_stat.h <= sum_h_r;
    o_stat.group <= sum_group_r;
  end

  // Clamp to the signed 32-bit range
  function automatic logic signed [DPDI_W-1:0] saturate(logic signed [DPDI_W:0] x);
    if (x[DPDI_W] != x[DPDI_W-1]) begin
      return x[DPDI_W] ? {1'b1, {(DPDI_W - 1) {1'b0}}} : {1'b0, {(DPDI_W - 1) {1'b1}}};
    end
    return x[DPDI_W-1:0];
  endfunction

`ifndef SYNTHESIS
  // A new lane result never cuts a stream short
  a_stream_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (stream_r[2:0] == '0));

  // Mantissas stay in range
  a_mantissa_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mant_valid_r |-> (mant_exp_r <= EXP_W'(6)));
`endif

endmodule
