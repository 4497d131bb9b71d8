// Search correlator

module nd_search
  import nd_pkg::*;
  import nd_search_pkg::*;
#(
    parameter  int unsigned LANES       = NUM_SLANES,
    localparam int unsigned SAMPLE_TAPS = 7 * (LANES - 1) + 2,
    localparam int unsigned CODE_TAPS   = LANE_STAGGER * (LANES - 1) + 1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  pass_cmd_t   i_pass,
    output logic        o_pass_ready,
    input  code_state_t i_table     [SEG_TABLE_DEPTH],
    output smem_req_t   o_sreq,
    input  logic        i_sgnt,
    input  smem_rd_t    i_rd,
    output fht_offer_t  o_offer,
    output pass_desc_t  o_pass_start
);

  // Control carried down the code line
  typedef struct packed {
    logic valid;
    logic wide;
    logic load;
    logic last;
    logic gold;
  } chip_ctrl_t;

  logic                      step;
  logic                      push_valid;
  logic                      push_wide;
  logic                      push_load;
  logic                      push_last;
  logic                      push_gold;
  logic       [SAMPLE_W-1:0] push_even;
  logic       [SAMPLE_W-1:0] push_odd;
  logic       [SAMPLE_W-1:0] sample_r   [SAMPLE_TAPS];
  chip_ctrl_t                ctrl_r     [  CODE_TAPS];
  logic       [   LANES-1:0] lane_offer;
  logic       [         1:0] lane_group [      LANES];
  phase_sum_t [  GROUPS-1:0] lane_sum   [      LANES];
  logic       [         1:0] bus_group;
  phase_sum_t [  GROUPS-1:0] bus_sum;

  nd_search_feed u_feed (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pass      (i_pass),
      .o_pass_ready(o_pass_ready),
      .i_code_start(i_table[0]),
      .o_sreq      (o_sreq),
      .i_sgnt      (i_sgnt),
      .i_rd        (i_rd),
      .o_step      (step),
      .o_push_valid(push_valid),
      .o_push_wide (push_wide),
      .o_push_load (push_load),
      .o_push_last (push_last),
      .o_push_gold (push_gold),
      .o_push_even (push_even),
      .o_push_odd  (push_odd),
      .o_pass_start(o_pass_start)
  );

  // Shift two samples a step into the sample line
  always_ff @(posedge i_clk) begin
    if (step) begin
      sample_r[0] <= push_odd;
      sample_r[1] <= push_even;
      for (int k = 2; k < SAMPLE_TAPS; k++) begin
        sample_r[k] <= sample_r[k-2];
      end
    end
  end

  // Shift one chip of control a step into the code line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < CODE_TAPS; k++) begin
        ctrl_r[k] <= '0;
      end
    end else if (step) begin
      ctrl_r[0] <= '{
          valid: push_valid,
          wide: push_wide,
          load: push_load,
          last: push_last,
          gold: push_gold
      };
      for (int k = 1; k < CODE_TAPS; k++) begin
        ctrl_r[k] <= ctrl_r[k-1];
      end
    end
  end

  // Lane j works on chip n at step n + 4j and pairs samples 2n + h0 + j and 2n + h0 + j + 1,
  // which sit 7j + 1 and 7j taps down the sample line
  for (genvar j = 0; j < LANES; j++) begin : g_lane
    logic lane_valid;

    // Lanes above 31 sit out passes at M = 128
    if (j < NUM_SLANES_M128) begin : g_always
      assign lane_valid = ctrl_r[LANE_STAGGER*j].valid;
    end else begin : g_wide
      assign lane_valid = ctrl_r[LANE_STAGGER*j].valid && ctrl_r[LANE_STAGGER*j].wide;
    end

    nd_search_lane u_lane (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_step  (step),
        .i_valid (lane_valid),
        .i_load  (ctrl_r[LANE_STAGGER*j].load),
        .i_last  (ctrl_r[LANE_STAGGER*j].last),
        .i_gold  (ctrl_r[LANE_STAGGER*j].gold),
        .i_sample_first (sample_r[1+7*j]),
        .i_sample_second(sample_r[7*j]),
        .o_offer (lane_offer[j]),
        .o_group (lane_group[j]),
        .o_sum   (lane_sum[j])
    );
  end

  // Merge the lane offers, at most one lane drives the bus
  always_comb begin
    bus_group = '0;
    bus_sum   = '0;
    for (int j = 0; j < LANES; j++) begin
      bus_group = bus_group | lane_group[j];
      bus_sum   = bus_sum | lane_sum[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_offer.valid <= 1'b0;
    end else begin
      o_offer.valid <= step && (|lane_offer);
    end
  end

  always_ff @(posedge i_clk) begin
    o_offer.group <= bus_group;
    for (int q = 0; q < GROUPS; q++) begin
      o_offer.re[q] <= bus_sum[q].re;
      o_offer.im[q] <= bus_sum[q].im;
    end
  end

  // Check the lane count. A reduced build keeps lanes 0 to LANES - 1 as they are at full size.
  if (LANES < 1 || LANES > NUM_SLANES) begin : g_lanes_check
    $error("nd_search: LANES must lie between 1 and %0d", NUM_SLANES);
  end

`ifndef SYNTHESIS
  // The FHT is never offered two lanes in one cycle, whatever the mix of passes
  a_fht_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_offer));
`endif

endmodule
