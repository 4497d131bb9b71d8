// Early-late timing divider

module nd_timing_divider
  import nd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_load,
    input  logic        [STAT_W-1:0] i_early,
    input  logic        [STAT_W-1:0] i_ontime,
    input  logic        [STAT_W-1:0] i_late,
    output logic                     o_done,
    output logic signed [       6:0] o_delta
);

  // den lies within 3 x 2^32 either side of zero and a doubled remainder stays below twice den,
  // so 36 signed bits hold every value
  localparam int unsigned DATA_W = 36;
  localparam int unsigned QUOTIENT_W = 5;
  localparam int unsigned STEP_W = 3;
  localparam logic [STEP_W-1:0] STEP_PREPARE = 3'd0;
  localparam logic [STEP_W-1:0] STEP_LIMIT = 3'd1;
  localparam logic [STEP_W-1:0] STEP_LAST = 3'd6;
  localparam logic signed [6:0] DELTA_MAX = 7'sd32;

  logic [STEP_W-1:0] step_r;
  logic done_r;
  logic signed [DATA_W-1:0] late_minus_early_r;
  logic signed [DATA_W-1:0] early_minus_late_r;
  logic signed [DATA_W-1:0] twice_ontime_plus_late_r;
  logic signed [DATA_W-1:0] twice_ontime_plus_early_r;
  logic signed [DATA_W-1:0] three_early_r;
  logic signed [DATA_W-1:0] three_late_r;
  logic signed [DATA_W-1:0] den_r;
  logic signed [DATA_W-1:0] magnitude_r;
  logic signed [DATA_W-1:0] rem_r;
  logic [QUOTIENT_W-1:0] quotient_r;
  logic negative_r;
  logic saturate_r;
  logic den_positive_r;

  // Sequence the steps after a load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b1;
      step_r <= '0;
    end else if (i_load) begin
      done_r <= 1'b0;
      step_r <= '0;
    end else if (!done_r) begin
      done_r <= (step_r == STEP_LAST);
      step_r <= step_r + 1'b1;
    end
  end

  // Form num, den and 3 |num|, one wide add a step. The terms of den are formed for both
  // orders of E and L, and the sign of num picks one, so that max and min need no compare.
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      late_minus_early_r <= DATA_W'(i_late) - DATA_W'(i_early);
      early_minus_late_r <= DATA_W'(i_early) - DATA_W'(i_late);
      twice_ontime_plus_late_r <= (DATA_W'(i_ontime) << 1) + DATA_W'(i_late);
      twice_ontime_plus_early_r <= (DATA_W'(i_ontime) << 1) + DATA_W'(i_early);
      three_early_r <= (DATA_W'(i_early) << 1) + DATA_W'(i_early);
      three_late_r <= (DATA_W'(i_late) << 1) + DATA_W'(i_late);
    end else if (!done_r && step_r == STEP_PREPARE) begin
      negative_r <= late_minus_early_r[DATA_W-1];
      if (late_minus_early_r[DATA_W-1]) begin
        den_r <= twice_ontime_plus_early_r - three_late_r;
        magnitude_r <= (early_minus_late_r <<< 1) + early_minus_late_r;
      end else begin
        den_r <= twice_ontime_plus_late_r - three_early_r;
        magnitude_r <= (late_minus_early_r <<< 1) + late_minus_early_r;
      end
    end
  end

  // Saturate at 32 when 3 |num| >= den, else restore five quotient bits
  always_ff @(posedge i_clk) begin
    if (!done_r && step_r == STEP_LIMIT) begin
      saturate_r <= (magnitude_r - den_r) >= 0;
      den_positive_r <= (den_r > 0);
      rem_r <= magnitude_r;
      quotient_r <= '0;
    end else if (!done_r && step_r > STEP_LIMIT) begin
      logic signed [DATA_W-1:0] doubled;
      logic signed [DATA_W-1:0] trial;
      doubled = rem_r <<< 1;
      trial   = doubled - den_r;
      if (trial >= 0) begin
        rem_r <= trial;
        quotient_r <= {quotient_r[QUOTIENT_W-2:0], 1'b1};
      end else begin
        rem_r <= doubled;
        quotient_r <= {quotient_r[QUOTIENT_W-2:0], 1'b0};
      end
    end
  end

  // Apply the sign of num
  always_comb begin
    logic signed [6:0] magnitude;
    magnitude = saturate_r ? DELTA_MAX : 7'(quotient_r);
    if (!den_positive_r) begin
      o_delta = '0;
    end else begin
      o_delta = negative_r ? -magnitude : magnitude;
    end
  end

  assign o_done = done_r;

`ifndef SYNTHESIS
  // Check the remainder stays below the divisor
  a_remainder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !done_r && step_r > STEP_LIMIT + 1 && den_positive_r && !saturate_r |-> rem_r < den_r);
`endif

endmodule
