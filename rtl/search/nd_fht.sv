// Search FHT and block exponent

module nd_fht
  import nd_pkg::*;
  import nd_search_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  fht_offer_t                               i_offer,
    input  pass_desc_t                               i_pass_start,
    output logic                                     o_valid,
    output logic                                     o_slot,
    output logic        [   HYP_W-1:0]               o_h,
    output logic        [  LANE_W-1:0]               o_lane,
    output logic                                     o_seg_first,
    output logic                                     o_seg_last,
    output logic                                     o_pass_last,
    output logic                                     o_resume,
    output logic                                     o_emit,
    output logic        [   EXP_W-1:0]               o_exp,
    output logic signed [NUM_SIGS-1:0][SEGSUM_W-1:0] o_re,
    output logic signed [NUM_SIGS-1:0][SEGSUM_W-1:0] o_im
);

  localparam int unsigned EXP_MAX = 6;

  // Tags that travel with one lane result
  typedef struct packed {
    logic              slot;
    logic [HYP_W-1:0]  h;
    logic [LANE_W-1:0] lane;
    logic              seg_first;
    logic              seg_last;
    logic              pass_last;
    logic              resume;
    logic              emit;
  } lane_tag_t;

  pass_desc_t                                desc_r      [2];
  logic                                      parity_r;
  logic        [   LANE_W-1:0]               lane_r;
  logic        [SEG_IDX_W-1:0]               seg_r;
  // The parity field only selects the table entry
  /* verilator lint_off UNUSEDSIGNAL */
  pass_desc_t                                desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      lane_end;
  logic                                      seg_end;
  lane_tag_t                                 tag_in;

  logic                                      wht_valid_r;
  logic        [          1:0]               wht_group_r;
  lane_tag_t                                 wht_tag_r;
  logic signed [   GROUPS-1:0][  WHT4_W-1:0] wht_re_r;
  logic signed [   GROUPS-1:0][  WHT4_W-1:0] wht_im_r;

  logic                                      acc_done_r;
  lane_tag_t                                 acc_tag_r;
  logic signed [ NUM_SIGS-1:0][SEGSUM_W-1:0] acc_re_r;
  logic signed [ NUM_SIGS-1:0][SEGSUM_W-1:0] acc_im_r;

  logic        [  EXP_MAX-1:0]               fits;
  logic        [    EXP_W-1:0]               exponent;
  lane_tag_t                                 out_tag_r;

  // Follow the pass, lane and segment of each offer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_r[0] <= '0;
      desc_r[1] <= '0;
    end else if (i_pass_start.valid) begin
      desc_r[i_pass_start.parity] <= i_pass_start;
    end
  end

  assign desc = desc_r[parity_r];
  assign lane_end = 32'(lane_r) == 32'(pass_lanes(desc.m)) - 1;
  assign seg_end = seg_r == last_segment(desc.nw, desc.m);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r <= 1'b1;
      lane_r <= '0;
      seg_r <= '0;
    end else if (i_offer.valid && (i_offer.group == 2'd3)) begin
      if (lane_end) begin
        lane_r <= '0;
        if (seg_end) begin
          seg_r <= '0;
          parity_r <= !parity_r;
        end else begin
          seg_r <= seg_r + 1'b1;
        end
      end else begin
        lane_r <= lane_r + 1'b1;
      end
    end
  end

  always_comb begin
    tag_in.slot = desc.slot;
    tag_in.h = desc.h0 + HYP_W'(lane_r);
    tag_in.lane = lane_r;
    tag_in.seg_first = seg_r == '0;
    tag_in.seg_last = seg_end;
    tag_in.pass_last = seg_end && lane_end;
    tag_in.resume = desc.branch == BRANCH_SECONDARY;
    tag_in.emit = desc.branch != BRANCH_PRIMARY;
  end

  // Transform the four phases of a group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wht_valid_r <= 1'b0;
    end else begin
      wht_valid_r <= i_offer.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [WHT4_W-1:0] x_re[GROUPS];
    logic signed [WHT4_W-1:0] x_im[GROUPS];
    for (int q = 0; q < GROUPS; q++) begin
      x_re[q] = WHT4_W'($signed(i_offer.re[q]));
      x_im[q] = WHT4_W'($signed(i_offer.im[q]));
    end
    wht_group_r <= i_offer.group;
    wht_tag_r   <= tag_in;
    wht_re_r[0] <= x_re[0] + x_re[1] + x_re[2] + x_re[3];
    wht_re_r[1] <= x_re[0] - x_re[1] + x_re[2] - x_re[3];
    wht_re_r[2] <= x_re[0] + x_re[1] - x_re[2] - x_re[3];
    wht_re_r[3] <= x_re[0] - x_re[1] - x_re[2] + x_re[3];
    wht_im_r[0] <= x_im[0] + x_im[1] + x_im[2] + x_im[3];
    wht_im_r[1] <= x_im[0] - x_im[1] + x_im[2] - x_im[3];
    wht_im_r[2] <= x_im[0] + x_im[1] - x_im[2] - x_im[3];
    wht_im_r[3] <= x_im[0] - x_im[1] - x_im[2] + x_im[3];
  end

  // Combine the groups, signature 4a+b takes sign (-1)^popcount(a & g)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_done_r <= 1'b0;
    end else begin
      acc_done_r <= wht_valid_r && (wht_group_r == 2'd3);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wht_valid_r) begin
      for (int a = 0; a < GROUPS; a++) begin
        for (int b = 0; b < GROUPS; b++) begin
          logic signed [SEGSUM_W-1:0] base_re;
          logic signed [SEGSUM_W-1:0] base_im;
          logic signed [SEGSUM_W-1:0] term_re;
          logic signed [SEGSUM_W-1:0] term_im;
          base_re = (wht_group_r == 2'd0) ? '0 : $signed(acc_re_r[4*a+b]);
          base_im = (wht_group_r == 2'd0) ? '0 : $signed(acc_im_r[4*a+b]);
          term_re = SEGSUM_W'($signed(wht_re_r[b]));
          term_im = SEGSUM_W'($signed(wht_im_r[b]));
          if (^(2'(a) & wht_group_r)) begin
            acc_re_r[4*a+b] <= base_re - term_re;
            acc_im_r[4*a+b] <= base_im - term_im;
          end else begin
            acc_re_r[4*a+b] <= base_re + term_re;
            acc_im_r[4*a+b] <= base_im + term_im;
          end
        end
      end
      acc_tag_r <= wht_tag_r;
    end
  end

  // Find the smallest e that fits every part into [-128, 127] * 2^e
  always_comb begin
    for (int e = 0; e < EXP_MAX; e++) begin
      logic signed [SEGSUM_W:0] upper;
      logic signed [SEGSUM_W:0] lower;
      upper   = (SEGSUM_W + 1)'(127) <<< e;
      lower   = -((SEGSUM_W + 1)'(128) <<< e);
      fits[e] = 1'b1;
      for (int s = 0; s < NUM_SIGS; s++) begin
        logic signed [SEGSUM_W:0] part_re;
        logic signed [SEGSUM_W:0] part_im;
        part_re = (SEGSUM_W + 1)'($signed(acc_re_r[s]));
        part_im = (SEGSUM_W + 1)'($signed(acc_im_r[s]));
        if (part_re > upper || part_re < lower || part_im > upper || part_im < lower) begin
          fits[e] = 1'b0;
        end
      end
    end
    exponent = EXP_W'(EXP_MAX);
    for (int e = EXP_MAX - 1; e >= 0; e--) begin
      if (fits[e]) begin
        exponent = EXP_W'(e);
      end
    end
  end

  // Hold the lane result for the four cycles of its mantissa stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= acc_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_done_r) begin
      o_re <= acc_re_r;
      o_im <= acc_im_r;
      o_exp <= exponent;
      out_tag_r <= acc_tag_r;
    end
  end

  assign o_slot = out_tag_r.slot;
  assign o_h = out_tag_r.h;
  assign o_lane = out_tag_r.lane;
  assign o_seg_first = out_tag_r.seg_first;
  assign o_seg_last = out_tag_r.seg_last;
  assign o_pass_last = out_tag_r.pass_last;
  assign o_resume = out_tag_r.resume;
  assign o_emit = out_tag_r.emit;

`ifndef SYNTHESIS
  // Groups of one lane arrive in order
  a_group_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_offer.valid && i_offer.group != 2'd3) |=>
      (!i_offer.valid || i_offer.group == $past(
      i_offer.group
  ) + 2'd1));

  // The secondary's pass of a pass pair comes right after the primary's. A restart can cut a
  // pass pair after its primary's pass, so a primary's pass need not be followed by a secondary's.
  branch_e last_branch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_branch_r <= BRANCH_SINGLE;
    end else if (i_pass_start.valid) begin
      last_branch_r <= i_pass_start.branch;
    end
  end

  a_pass_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pass_start.valid && (i_pass_start.branch == BRANCH_SECONDARY)) |->
      (last_branch_r == BRANCH_PRIMARY));

  // An offer always belongs to an announced pass
  a_pass_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_offer.valid |-> desc.valid);
`endif

endmodule
