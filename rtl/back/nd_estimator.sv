// Frequency and timing estimator

module nd_estimator
  import nd_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  ending_t                i_ending,
    input  logic                   i_ending_valid,
    output logic                   o_ending_ready,
    output logic    [REPORT_W-1:0] o_report,
    output logic                   o_report_valid,
    input  logic                   i_report_ready
);

  localparam int unsigned CORDIC_W = 36;
  localparam int unsigned PHI_W = ANGLE_W + 1;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned DELTA_W = 7;
  localparam int unsigned NORM_MSB = 30;
  localparam int unsigned SHIFT_W = $clog2(NORM_MSB + 1);
  localparam int unsigned MSB_W = $clog2(ACC_DP_W);

  typedef enum logic [1:0] {
    CAP_EMPTY,
    CAP_MEASURE,
    CAP_SCALE,
    CAP_FULL
  } cap_state_e;

  // Report fields that ride along with the computation
  typedef struct packed {
    logic                  pair;
    logic [CARRIER_W-1:0]  carrier;
    logic [SIG_W-1:0]      sig;
    ending_e               ending;
    seg_e                  m;
    logic [SLOT_NUM_W-1:0] slot_num;
    logic [HYP_W-1:0]      h;
    logic [HALF_POS_W-1:0] pos;
    logic [PW_W-1:0]       pw;
    logic [PW_W-1:0]       md;
    logic [STAT_W-1:0]     cpre;
    logic [STAT_W-1:0]     cuw;
    logic [STAT_W-1:0]     noise;
  } meta_t;

  // Shift that normalizes the on-time sum
  typedef struct packed {
    logic               zero;
    logic               left;
    logic [SHIFT_W-1:0] count;
  } norm_t;

  // Capture and normalization stage
  cap_state_e cap_state_r;
  meta_t cap_meta_r;
  logic signed [ACC_DP_W-1:0] cap_re_r;
  logic signed [ACC_DP_W-1:0] cap_im_r;
  norm_t cap_norm_r;
  logic [STAT_W-1:0] cap_early_r;
  logic [STAT_W-1:0] cap_ontime_r;
  logic [STAT_W-1:0] cap_late_r;
  logic cap_move;

  // First CORDIC half and the divider
  logic s1_valid_r;
  meta_t s1_meta_r;
  logic s1_zero_r;
  logic s1_free;
  logic s1_move;
  logic first_done;
  logic divider_done;
  logic signed [CORDIC_W-1:0] first_x;
  logic signed [CORDIC_W-1:0] first_y;
  logic signed [PHI_W-1:0] first_phi;
  logic signed [DELTA_W-1:0] delta;

  // Second CORDIC half
  logic s2_valid_r;
  meta_t s2_meta_r;
  logic s2_zero_r;
  logic signed [DELTA_W-1:0] s2_delta_r;
  logic s2_free;
  logic s2_move;
  logic second_done;
  logic signed [CORDIC_W-1:0] second_x;
  logic signed [CORDIC_W-1:0] second_y;
  logic signed [PHI_W-1:0] second_phi;

  // Report register
  logic out_valid_r;
  logic [REPORT_W-1:0] report_r;
  logic [SEQ_W-1:0] seq_r;
  logic out_free;

  // Move tokens forward when the next stage is free
  assign out_free = !out_valid_r || i_report_ready;
  assign s2_move = s2_valid_r && second_done && out_free;
  assign s2_free = !s2_valid_r || s2_move;
  assign s1_move = s1_valid_r && first_done && divider_done && s2_free;
  assign s1_free = !s1_valid_r || s1_move;
  assign cap_move = (cap_state_r == CAP_FULL) && s1_free;
  // Take a new ending only into an empty capture register, so that ready does not depend on the
  // report handshake. The capture stage is busy for four cycles at least, and the 8-cycle first
  // CORDIC half still sets the rate.
  assign o_ending_ready = i_rst_n && (cap_state_r == CAP_EMPTY);

  // Join the magnitudes, unsigned so that -2^35 gives 2^35
  function automatic logic [ACC_DP_W-1:0] leading_bits(logic signed [ACC_DP_W-1:0] x,
                                                       logic signed [ACC_DP_W-1:0] y);
    logic [ACC_DP_W-1:0] magnitude_x;
    logic [ACC_DP_W-1:0] magnitude_y;
    magnitude_x = x[ACC_DP_W-1] ? ACC_DP_W'(-x) : ACC_DP_W'(x);
    magnitude_y = y[ACC_DP_W-1] ? ACC_DP_W'(-y) : ACC_DP_W'(y);
    return magnitude_x | magnitude_y;
  endfunction

  // Find the shift that puts the leading one of max(|x|, |y|) at bit NORM_MSB
  function automatic norm_t norm_shift(logic signed [ACC_DP_W-1:0] x,
                                       logic signed [ACC_DP_W-1:0] y);
    logic [ACC_DP_W-1:0] leading;
    logic [MSB_W-1:0] msb;
    norm_t result;
    leading = leading_bits(x, y);
    msb = '0;
    for (int b = 1; b < ACC_DP_W; b++) begin
      if (leading[b]) begin
        msb = MSB_W'(b);
      end
    end
    result.zero = (leading == '0);
    result.left = (msb <= MSB_W'(NORM_MSB));
    result.count = result.left ? SHIFT_W'(MSB_W'(NORM_MSB) - msb) :
        SHIFT_W'(msb - MSB_W'(NORM_MSB));
    return result;
  endfunction

  // Capture an ending, measure its shift, then scale it in place
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_state_r <= CAP_EMPTY;
    end else begin
      unique case (cap_state_r)
        CAP_EMPTY: begin
          if (i_ending_valid) begin
            cap_state_r <= CAP_MEASURE;
          end
        end
        CAP_MEASURE: cap_state_r <= CAP_SCALE;
        CAP_SCALE: cap_state_r <= CAP_FULL;
        CAP_FULL: begin
          if (cap_move) begin
            cap_state_r <= CAP_EMPTY;
          end
        end
        default: cap_state_r <= CAP_EMPTY;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_state_r == CAP_MEASURE) begin
      cap_norm_r <= norm_shift(cap_re_r, cap_im_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ending_valid && o_ending_ready) begin
      cap_re_r <= i_ending.acc_dp_re;
      cap_im_r <= i_ending.acc_dp_im;
    end else if (cap_state_r == CAP_SCALE) begin
      cap_re_r <= cap_norm_r.left ? cap_re_r <<< cap_norm_r.count : cap_re_r >>> cap_norm_r.count;
      cap_im_r <= cap_norm_r.left ? cap_im_r <<< cap_norm_r.count : cap_im_r >>> cap_norm_r.count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ending_valid && o_ending_ready) begin
      cap_meta_r.pair <= i_ending.pair;
      cap_meta_r.carrier <= i_ending.carrier;
      cap_meta_r.sig <= i_ending.sig;
      cap_meta_r.ending <= i_ending.ending;
      cap_meta_r.m <= i_ending.m;
      cap_meta_r.slot_num <= i_ending.slot_num;
      cap_meta_r.h <= i_ending.h;
      cap_meta_r.pos <= i_ending.pos;
      cap_meta_r.pw <= i_ending.pw;
      cap_meta_r.md <= i_ending.md;
      cap_meta_r.cpre <= i_ending.cpre;
      cap_meta_r.cuw <= i_ending.cuw;
      cap_meta_r.noise <= i_ending.noise;
      cap_early_r <= i_ending.acc_early;
      cap_ontime_r <= i_ending.acc_ontime;
      cap_late_r <= i_ending.acc_late;
    end
  end

  // Pre-rotation and iterations 0 to 6, iteration 15 is left out because its ATAN entry is zero
  nd_cordic #(
      .PRE_ROTATE(1'b1),
      .FIRST_ITER(0),
      .LAST_ITER (6),
      .DATA_W    (CORDIC_W),
      .PHI_W     (PHI_W)
  ) u_cordic_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (cap_move),
      .i_x    (CORDIC_W'(cap_re_r)),
      .i_y    (CORDIC_W'(cap_im_r)),
      .i_phi  ('0),
      .o_done (first_done),
      .o_x    (first_x),
      .o_y    (first_y),
      .o_phi  (first_phi)
  );

  nd_timing_divider u_divider (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (cap_move),
      .i_early (cap_early_r),
      .i_ontime(cap_ontime_r),
      .i_late  (cap_late_r),
      .o_done  (divider_done),
      .o_delta (delta)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (cap_move) begin
      s1_valid_r <= 1'b1;
    end else if (s1_move) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_move) begin
      s1_meta_r <= cap_meta_r;
      s1_zero_r <= cap_norm_r.zero;
    end
  end

  // Iterations 7 to 14
  nd_cordic #(
      .PRE_ROTATE(1'b0),
      .FIRST_ITER(7),
      .LAST_ITER (14),
      .DATA_W    (CORDIC_W),
      .PHI_W     (PHI_W)
  ) u_cordic_second (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (s1_move),
      .i_x    (first_x),
      .i_y    (first_y),
      .i_phi  (first_phi),
      .o_done (second_done),
      .o_x    (second_x),
      .o_y    (second_y),
      .o_phi  (second_phi)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (s1_move) begin
      s2_valid_r <= 1'b1;
    end else if (s2_move) begin
      s2_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_move) begin
      s2_meta_r  <= s1_meta_r;
      s2_zero_r  <= s1_zero_r;
      s2_delta_r <= delta;
    end
  end

  // Assemble the 32-byte report
  function automatic logic [REPORT_W-1:0] assemble(meta_t meta, logic [SEQ_W-1:0] seq,
                                                   logic [ANGLE_W-1:0] freq,
                                                   logic signed [DELTA_W-1:0] delta_in);
    logic [7:0][31:0] words;
    logic [15:0] timing;
    timing = 16'({meta.h, 6'd0}) + 16'(delta_in);
    words = '0;
    words[0] = {5'd0, meta.pair, meta.ending, meta.sig, meta.carrier, seq};
    words[1] = {timing, meta.slot_num};
    words[2] = {4'd0, meta.m, meta.md, meta.pw, freq};
    words[3] = meta.cpre;
    words[4] = meta.cuw;
    words[5] = meta.noise;
    words[6] = 32'(meta.pos);
    return words;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      seq_r <= '0;
    end else if (s2_move) begin
      out_valid_r <= 1'b1;
      seq_r <= seq_r + 1'b1;
    end else if (i_report_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_move) begin
      // A zero sum reports frequency 0 in place of the CORDIC angle
      report_r <= assemble(s2_meta_r, seq_r, s2_zero_r ? '0 : second_phi[ANGLE_W-1:0], s2_delta_r);
    end
  end

  assign o_report = report_r;
  assign o_report_valid = out_valid_r;

  // The rotated vector itself is not reported
  logic unused_vector;
  assign unused_vector = ^{second_x, second_y, second_phi[PHI_W-1], i_ending.ctx};

`ifndef SYNTHESIS
  // Check the handshakes, the ending kinds and the scaled range
  a_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid && !i_report_ready |=> o_report_valid && $stable(
      o_report
  ));
  a_ending_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ending_valid |-> i_ending.ending inside {END_PTI, END_MDP});
  a_scaled_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_state_r == CAP_FULL && !cap_norm_r.zero |->
      leading_bits(
      cap_re_r, cap_im_r
  ) >> NORM_MSB inside {ACC_DP_W'(1), ACC_DP_W'(2), ACC_DP_W'(3)});
  a_halves_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> first_done == divider_done);
`endif

endmodule
