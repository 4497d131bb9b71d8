// Verification ring word fetch

module nd_vfetch
  import nd_pkg::*;
  import nd_vlane_pkg::*;
#(
    parameter  int unsigned LANES        = NUM_VLANES,
    parameter  int unsigned CARRIERS     = NUM_CARRIERS,
    localparam int unsigned LANE_BITS    = $clog2(LANES),
    localparam int unsigned CARRIER_BITS = $clog2(CARRIERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lane requests
    input  vfetch_t                  i_fetch [LANES],
    input  logic    [           3:0] i_offset[LANES],
    input  logic    [CHIP_POS_W-1:0] i_limit [LANES],
    output logic    [     LANES-1:0] o_gnt,
    output logic                     o_late,
    output vfill_t                   o_fill,

    // Write positions
    input wr_pos_t i_wr_pos[NUM_CARRIERS],

    // Sample memory port
    output smem_req_t o_vreq,
    input  logic      i_vgnt,
    input  smem_rd_t  i_rd
);

  localparam int unsigned TAG_LANE_LSB = 0;
  localparam int unsigned TAG_INDEX_LSB = VLANE_W;

  logic [LANE_BITS-1:0] rr_r;
  logic [LANE_BITS-1:0] rr_start;
  logic [LANE_BITS-1:0] pick_r;
  logic pick_valid_r;
  logic [LANE_BITS-1:0] pick_nxt;
  logic pick_valid_nxt;
  logic granted;
  logic [LANE_BITS-1:0] fill_lane;
  logic [FETCH_INDEX_W-1:0] fill_index;
  logic [RING_WORD_W-1:0] rotated;
  logic [CARRIER_W-1:0] late_carrier;
  logic [CHIP_POS_W-1:0] late_distance;

  // Present the lane picked last cycle, so that the memory address does not wait for the
  // round-robin search. A lane keeps its request until it is granted, so the pick stays valid.
  always_comb begin
    o_vreq.valid = pick_valid_r && i_fetch[pick_r].valid;
    o_vreq.carrier = i_fetch[pick_r].carrier;
    o_vreq.word = i_fetch[pick_r].word;
    o_vreq.tag = '0;
    o_vreq.tag[TAG_LANE_LSB+:VLANE_W] = VLANE_W'(pick_r);
    o_vreq.tag[TAG_INDEX_LSB+:FETCH_INDEX_W] = i_fetch[pick_r].index;
  end

  assign granted = o_vreq.valid && i_vgnt;

  always_comb begin
    o_gnt = '0;
    if (granted) begin
      o_gnt[pick_r] = 1'b1;
    end
  end

  // Flag a word already overwritten when granted. The chip count wraps, so the write position is
  // past the limit when limit - W is negative as a signed 32-bit number.
  assign late_carrier = CARRIER_W'(CARRIER_BITS'(i_fetch[pick_r].carrier));
  assign late_distance = i_limit[pick_r] - i_wr_pos[late_carrier].chip;
  assign o_late = late_distance[CHIP_POS_W-1];

  // Hold a refused pick, otherwise pick the next requesting lane round robin
  assign rr_start = granted ? pick_r + 1'b1 : rr_r;

  always_comb begin
    pick_nxt = rr_start;
    pick_valid_nxt = 1'b0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (i_fetch[(32'(rr_start)+k)%LANES].valid) begin
        pick_nxt = LANE_BITS'((32'(rr_start) + k) % LANES);
        pick_valid_nxt = 1'b1;
      end
    end
    if (o_vreq.valid && !i_vgnt) begin
      pick_nxt = pick_r;
      pick_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
      pick_valid_r <= 1'b0;
    end else begin
      rr_r <= rr_start;
      pick_valid_r <= pick_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_r <= pick_nxt;
  end

  // Rotate returned words to the lane's first chip
  assign fill_lane = i_rd.tag[TAG_LANE_LSB+:LANE_BITS];
  assign fill_index = i_rd.tag[TAG_INDEX_LSB+:FETCH_INDEX_W];
  assign rotated = RING_WORD_W'({i_rd.data, i_rd.data} >> (32'(i_offset[fill_lane]) * CHIP_BITS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fill.valid <= 1'b0;
    end else begin
      o_fill.valid <= i_rd.valid && i_rd.src == SRC_VERIFY;
    end
  end

  always_ff @(posedge i_clk) begin
    o_fill.lane  <= VLANE_W'(fill_lane);
    o_fill.index <= fill_index;
    o_fill.data  <= rotated;
  end

`ifndef SYNTHESIS
  // Requests name a ring word of the region
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vreq.valid |-> o_vreq.word < REGION_W'(REGION_WORDS));

  // A refused request is offered again
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vreq.valid && !i_vgnt |=> o_vreq.valid && pick_r == $past(
      pick_r
  ));
`endif

endmodule
