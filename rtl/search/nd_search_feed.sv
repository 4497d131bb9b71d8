// Search sample and code feed

module nd_search_feed
  import nd_pkg::*;
  import nd_search_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  pass_cmd_t                  i_pass,
    output logic                       o_pass_ready,
    input  code_state_t                i_code_start,
    output smem_req_t                  o_sreq,
    input  logic                       i_sgnt,
    input  smem_rd_t                   i_rd,
    output logic                       o_step,
    output logic                       o_push_valid,
    output logic                       o_push_wide,
    output logic                       o_push_load,
    output logic                       o_push_last,
    output logic                       o_push_gold,
    output logic        [SAMPLE_W-1:0] o_push_even,
    output logic        [SAMPLE_W-1:0] o_push_odd,
    output pass_desc_t                 o_pass_start
);

  localparam int unsigned BUF_PTR_W = $clog2(WORD_BUF_DEPTH);
  localparam int unsigned BUF_CNT_W = $clog2(WORD_BUF_DEPTH + 1);
  localparam int unsigned WORDS_W = 9;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned GAP_W = 9;

  // Serializer view of one pass
  typedef struct packed {
    logic             valid;
    logic             slot;
    branch_e          branch;
    nw_e              nw;
    seg_e             m;
    logic [HYP_W-1:0] h0;
    logic [3:0]       first_chip;
  } ser_pass_t;

  // Requester
  logic                          req_active_r;
  logic        [  CARRIER_W-1:0] req_carrier_r;
  logic        [   REGION_W-1:0] req_word_r;
  logic        [   REGION_W-1:0] req_ring_words_r;
  logic        [    WORDS_W-1:0] req_left_r;
  logic        [      TAG_W-1:0] req_tag_r;
  logic        [      TAG_W-1:0] rsp_tag_r;
  logic        [  BUF_CNT_W-1:0] credit_r;
  logic                          req_fire;
  logic                          rsp_take;
  logic        [           13:0] word_span;

  // Word buffer
  logic        [RING_WORD_W-1:0] buf_r            [WORD_BUF_DEPTH];
  logic        [  BUF_PTR_W-1:0] buf_wr_r;
  logic        [  BUF_PTR_W-1:0] buf_rd_r;
  logic        [  BUF_CNT_W-1:0] buf_count_r;
  logic                          buf_pop;

  // Serializer
  ser_pass_t                     next_r;
  seg_e                          cur_m_r;
  logic                          parity_r;
  logic                          ser_active_r;
  logic        [     PUSH_W-1:0] push_r;
  logic        [     PUSH_W-1:0] push_end_r;
  logic        [     PUSH_W-1:0] word_chips_r;
  logic        [            9:0] seg_pos_r;
  logic        [            9:0] seg_end_r;
  logic        [            3:0] chip_r;
  code_state_t                   code_r;
  logic        [      GAP_W-1:0] idle_r;
  logic        [       LANE_W:0] prev_lanes_r;
  logic        [      GAP_W-1:0] gap_need;
  logic                          ser_start;
  logic                          push_fire;
  logic                          push_final;
  logic        [  CHIP_BITS-1:0] chip_bits;

  // Accept a pass when its words are not yet requested and a serializer slot is free
  assign o_pass_ready = !req_active_r && !next_r.valid;
  always_comb begin
    logic [13:0] pushes;
    pushes = 14'(nw_chips(i_pass.nw)) + 14'(pass_tail(i_pass.m));
    word_span = 14'(i_pass.ring_chip[3:0]) + pushes + 14'd15;
  end

  // Request ring words while credits last
  assign req_fire = o_sreq.valid && i_sgnt;
  assign o_sreq.valid = req_active_r && (credit_r != '0);
  assign o_sreq.carrier = req_carrier_r;
  assign o_sreq.word = req_word_r;
  assign o_sreq.tag = req_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_active_r <= 1'b0;
      req_left_r <= '0;
      req_tag_r <= '0;
    end else begin
      if (i_pass.valid && o_pass_ready) begin
        req_active_r <= 1'b1;
        req_left_r   <= WORDS_W'(word_span >> 4);
      end else if (req_fire) begin
        req_left_r <= req_left_r - 1'b1;
        req_tag_r  <= req_tag_r + 1'b1;
        if (req_left_r == WORDS_W'(1)) begin
          req_active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pass.valid && o_pass_ready) begin
      req_carrier_r <= i_pass.carrier;
      req_word_r <= REGION_W'(i_pass.ring_chip >> 4);
      req_ring_words_r <= REGION_W'(ring_chips(i_pass.nw) >> 4);
    end else if (req_fire) begin
      req_word_r <= (req_word_r == req_ring_words_r - 1'b1) ? '0 : req_word_r + 1'b1;
    end
  end

  // Count free buffer entries, a credit is taken at the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= BUF_CNT_W'(WORD_BUF_DEPTH);
    end else begin
      credit_r <= credit_r - BUF_CNT_W'(req_fire) + BUF_CNT_W'(buf_pop);
    end
  end

  // Take search words in request order
  assign rsp_take = i_rd.valid && (i_rd.src == SRC_SEARCH) && (i_rd.tag == rsp_tag_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_tag_r <= '0;
      buf_wr_r <= '0;
      buf_rd_r <= '0;
      buf_count_r <= '0;
    end else begin
      if (rsp_take) begin
        rsp_tag_r <= rsp_tag_r + 1'b1;
        buf_wr_r  <= buf_wr_r + 1'b1;
      end
      if (buf_pop) begin
        buf_rd_r <= buf_rd_r + 1'b1;
      end
      buf_count_r <= buf_count_r + BUF_CNT_W'(rsp_take) - BUF_CNT_W'(buf_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_take) begin
      buf_r[buf_wr_r] <= i_rd.data;
    end
  end

  // Queue the pass for the serializer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
    end else if (i_pass.valid && o_pass_ready) begin
      next_r.valid <= 1'b1;
      next_r.slot <= i_pass.slot;
      next_r.branch <= i_pass.branch;
      next_r.nw <= i_pass.nw;
      next_r.m <= i_pass.m;
      next_r.h0 <= i_pass.h0;
      next_r.first_chip <= i_pass.ring_chip[3:0];
    end else if (ser_start) begin
      next_r.valid <= 1'b0;
    end
  end

  // Hold a pass until its first lane cannot meet the last lane of the previous pass
  always_comb begin
    logic [GAP_W:0] need;
    need = (GAP_W + 1)'(prev_lanes_r) << 2;
    need = need - (GAP_W + 1)'(prev_lanes_r >> 1);
    need = need - (GAP_W + 1)'(seg_chips(next_r.m));
    gap_need = need[GAP_W] ? '0 : need[GAP_W-1:0];
  end

  assign ser_start = !ser_active_r && next_r.valid && (idle_r >= gap_need);

  // Stall every lane while the pass waits for its next word
  assign o_step = !(ser_active_r && (buf_count_r == '0));
  assign push_fire = ser_active_r && (buf_count_r != '0);
  assign push_final = push_fire && (push_r == push_end_r);
  assign buf_pop = push_fire && ((chip_r == 4'd15) || (push_r == push_end_r));
  assign chip_bits = buf_r[buf_rd_r][chip_r*CHIP_BITS+:CHIP_BITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ser_active_r <= 1'b0;
      parity_r <= 1'b0;
      idle_r <= '0;
      prev_lanes_r <= '0;
    end else begin
      if (ser_start) begin
        ser_active_r <= 1'b1;
        parity_r <= !parity_r;
      end else if (push_final) begin
        ser_active_r <= 1'b0;
        prev_lanes_r <= pass_lanes(cur_m_r);
      end
      if (ser_active_r) begin
        idle_r <= '0;
      end else if (idle_r != '1) begin
        idle_r <= idle_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ser_start) begin
      cur_m_r <= next_r.m;
      chip_r <= next_r.first_chip;
      push_r <= '0;
      push_end_r <= PUSH_W'(nw_chips(next_r.nw)) + PUSH_W'(pass_tail(next_r.m)) - 1'b1;
      word_chips_r <= PUSH_W'(nw_chips(next_r.nw));
      seg_pos_r <= '0;
      seg_end_r <= seg_chips(next_r.m) - 1'b1;
      code_r <= i_code_start;
    end else if (push_fire) begin
      chip_r <= chip_r + 4'd1;
      push_r <= push_r + 1'b1;
      seg_pos_r <= (seg_pos_r == seg_end_r) ? '0 : seg_pos_r + 1'b1;
      code_r <= code_step(code_r);
    end
  end

  // Push one chip a step
  assign o_push_valid = push_fire && (push_r < word_chips_r);
  assign o_push_wide  = cur_m_r != SEG_128;
  assign o_push_load  = seg_pos_r < 10'd16;
  assign o_push_last  = seg_pos_r == seg_end_r;
  assign o_push_gold  = gold_bit(code_r);
  assign o_push_even  = push_fire ? chip_bits[SAMPLE_W-1:0] : '0;
  assign o_push_odd   = push_fire ? chip_bits[CHIP_BITS-1:SAMPLE_W] : '0;

  // Announce the pass to the FHT side
  always_comb begin
    o_pass_start = '0;
    o_pass_start.valid = ser_start;
    o_pass_start.parity = !parity_r;
    o_pass_start.slot = next_r.slot;
    o_pass_start.branch = next_r.branch;
    o_pass_start.nw = next_r.nw;
    o_pass_start.m = next_r.m;
    o_pass_start.h0 = next_r.h0;
  end

`ifndef SYNTHESIS
  // Never more words in flight than buffer entries
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(credit_r) + 32'(buf_count_r)) <= WORD_BUF_DEPTH);

  // Buffer never overflows
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take |-> (32'(buf_count_r) < WORD_BUF_DEPTH || buf_pop));

  // Request held until granted
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sreq.valid && !i_sgnt) |=> (o_sreq.valid && $stable(
      o_sreq.word
  )));
`endif

endmodule
