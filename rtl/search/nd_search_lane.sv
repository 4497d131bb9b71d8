// Search correlator lane

module nd_search_lane
  import nd_pkg::*;
  import nd_search_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_step,
    input  logic                      i_valid,
    input  logic                      i_load,
    input  logic                      i_last,
    input  logic                      i_gold,
    input  logic       [SAMPLE_W-1:0] i_sample_first,
    input  logic       [SAMPLE_W-1:0] i_sample_second,
    output logic                      o_offer,
    output logic       [         1:0] o_group,
    output phase_sum_t [  GROUPS-1:0] o_sum
);

  localparam int unsigned PHASES = CHIPS_PER_WORD;

  phase_sum_t                acc_r   [PHASES];
  logic        [        3:0] phase_r;
  logic        [ GROUPS-1:0] read_r;
  logic signed [VALUE_W-1:0] level_re[     2];
  logic signed [VALUE_W-1:0] level_im[     2];
  logic signed [VALUE_W-1:0] pair_re;
  logic signed [VALUE_W-1:0] pair_im;
  phase_sum_t                product;
  phase_sum_t                acc_in;

  // Take both levels, inverted on a negative Gold chip
  assign level_re[0] = VALUE_W'($signed(i_sample_first[LEVEL_W-1:0])) ^ {VALUE_W{i_gold}};
  assign level_im[0] = VALUE_W'($signed(i_sample_first[SAMPLE_W-1:LEVEL_W])) ^ {VALUE_W{i_gold}};
  assign level_re[1] = VALUE_W'($signed(i_sample_second[LEVEL_W-1:0])) ^ {VALUE_W{i_gold}};
  assign level_im[1] = VALUE_W'($signed(i_sample_second[SAMPLE_W-1:LEVEL_W])) ^ {VALUE_W{i_gold}};

  // Form the despread pair value. The mean of the values 2a + 1 and 2b + 1 is a + b + 1, and
  // ~a + ~b + 1 is its negation, so one five-bit add serves both Gold signs.
  assign pair_re = level_re[0] + level_re[1] + VALUE_W'(1);
  assign pair_im = level_im[0] + level_im[1] + VALUE_W'(1);
  assign product.re = PHASE_W'(pair_re);
  assign product.im = PHASE_W'(pair_im);

  // Load on the first 16 chips of a segment, add otherwise
  always_comb begin
    acc_in = product;
    if (!i_load) begin
      acc_in.re = acc_r[phase_r].re + product.re;
      acc_in.im = acc_r[phase_r].im + product.im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step && i_valid) begin
      acc_r[phase_r] <= acc_in;
    end
  end

  // Track the chip phase, segments are whole multiples of 16 chips
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (i_step && i_valid) begin
      phase_r <= phase_r + 4'd1;
    end
  end

  // Offer the four groups in the four steps after a segment closes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else if (i_step) begin
      read_r <= {read_r[GROUPS-2:0], i_valid && i_last};
    end
  end

  assign o_offer = |read_r;
  assign o_group = {read_r[3] | read_r[2], read_r[3] | read_r[1]};

  // Drive the bus only while offering
  always_comb begin
    for (int q = 0; q < GROUPS; q++) begin
      o_sum[q] = '0;
      if (o_offer) begin
        o_sum[q] = acc_r[{o_group, 2'(q)}];
      end
    end
  end

`ifndef SYNTHESIS
  // Segment closes on phase 15
  a_close_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_step && i_valid && i_last) |-> (phase_r == 4'd15));

  // One group at a time
  a_read_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(read_r));
`endif

endmodule
