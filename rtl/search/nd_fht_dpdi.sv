// Search FHT and DPDI

module nd_fht_dpdi
  import nd_pkg::*;
  import nd_search_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  fht_offer_t i_offer,
    input  pass_desc_t i_pass_start,
    output stat_t      o_stat,
    output pass_done_t o_pass_done
);

  logic                                     lane_valid;
  logic                                     lane_slot;
  logic        [   HYP_W-1:0]               lane_h;
  logic        [  LANE_W-1:0]               lane_index;
  logic                                     lane_seg_first;
  logic                                     lane_seg_last;
  logic                                     lane_pass_last;
  logic                                     lane_resume;
  logic                                     lane_emit;
  logic        [   EXP_W-1:0]               lane_exp;
  logic signed [NUM_SIGS-1:0][SEGSUM_W-1:0] lane_re;
  logic signed [NUM_SIGS-1:0][SEGSUM_W-1:0] lane_im;

  nd_fht u_fht (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_offer     (i_offer),
      .i_pass_start(i_pass_start),
      .o_valid     (lane_valid),
      .o_slot      (lane_slot),
      .o_h         (lane_h),
      .o_lane      (lane_index),
      .o_seg_first (lane_seg_first),
      .o_seg_last  (lane_seg_last),
      .o_pass_last (lane_pass_last),
      .o_resume    (lane_resume),
      .o_emit      (lane_emit),
      .o_exp       (lane_exp),
      .o_re        (lane_re),
      .o_im        (lane_im)
  );

  nd_dpdi u_dpdi (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (lane_valid),
      .i_slot     (lane_slot),
      .i_h        (lane_h),
      .i_lane     (lane_index),
      .i_seg_first(lane_seg_first),
      .i_seg_last (lane_seg_last),
      .i_pass_last(lane_pass_last),
      .i_resume   (lane_resume),
      .i_emit     (lane_emit),
      .i_exp      (lane_exp),
      .i_re       (lane_re),
      .i_im       (lane_im),
      .o_stat     (o_stat),
      .o_pass_done(o_pass_done)
  );

`ifndef SYNTHESIS
  // Statistics of one job leave in order of h
  logic             last_valid_r[2];
  logic [HYP_W-1:0] last_h_r    [2];
  logic [      1:0] last_group_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r[0] <= 1'b0;
      last_valid_r[1] <= 1'b0;
    end else if (o_stat.valid) begin
      last_valid_r[o_stat.slot] <= 1'b1;
      last_h_r[o_stat.slot] <= o_stat.h;
      last_group_r[o_stat.slot] <= o_stat.group;
    end
  end

  a_stat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_stat.valid && last_valid_r[o_stat.slot] && o_stat.h != '0) |->
      ((o_stat.h == last_h_r[o_stat.slot] && o_stat.group == last_group_r[o_stat.slot] + 2'd1) ||
       (o_stat.h == last_h_r[o_stat.slot] + 1'b1 && o_stat.group == 2'd0 &&
        last_group_r[o_stat.slot] == 2'd3)));
`endif

endmodule
