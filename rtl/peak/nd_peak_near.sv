// Near-far threshold

module nd_peak_near
  import nd_pkg::*;
  import nd_peak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only NEARFAR is read
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t              i_cfg      [NUM_CARRIERS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [STAT_W-1:0] i_live_cpre[NUM_CARRIERS],

    input logic                  i_take,
    input logic                  i_take_slot,
    input logic [ CARRIER_W-1:0] i_take_carrier,
    input logic [CHIP_POS_W-1:0] i_take_start,

    input logic                  i_done      [NUM_JOB_STATES],
    input logic [    STAT_W-1:0] i_tjob      [NUM_JOB_STATES],
    input logic [ CARRIER_W-1:0] i_carrier   [NUM_JOB_STATES],
    input logic [CHIP_POS_W-1:0] i_start_chip[NUM_JOB_STATES],
    input nw_e                   i_nw        [NUM_JOB_STATES],

    // The beat is read only by the readiness check
    /* verilator lint_off UNUSEDSIGNAL */
    input beat_t i_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [STAT_W-1:0] o_thr_near[NUM_JOB_STATES]
);

  // Keep Tprev of each carrier, the largest statistic of its last completed job, and the start
  // chip of the slot that follows that job. Only the job of that slot takes Tprev and any other
  // takes 0, because a job dropped in between is not always announced to the peak manager.
  // A restart leaves both, because the first job to complete after it has no valid estimate,
  // releases nothing and sets both.
  logic [    STAT_W-1:0] tprev_r [NUM_CARRIERS];
  logic [CHIP_POS_W-1:0] follow_r[NUM_CARRIERS];

  // Note each completed job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        tprev_r[c]  <= '0;
        follow_r[c] <= '0;
      end
    end else begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        if (i_done[j]) begin
          tprev_r[i_carrier[j]]  <= i_tjob[j];
          follow_r[i_carrier[j]] <= i_start_chip[j] + CHIP_POS_W'(nw_chips(i_nw[j]));
        end
      end
    end
  end

  // Form the near-far threshold of a job from its first statistic on, one compare or multiply a
  // stage. The first statistic to be decided comes 12 beats later. Both job states share the
  // stages, because only one statistic arrives a cycle.
  localparam int unsigned NEAR_PROD_W = STAT_W + NEARFAR_W;

  logic                 near_valid_r [2];
  logic                 near_slot_r  [2];
  logic [   STAT_W-1:0] near_prev_r;
  logic [   STAT_W-1:0] near_live_r;
  logic [NEARFAR_W-1:0] near_gain_r;
  logic [   STAT_W-1:0] near_ref_r;
  logic [NEARFAR_W-1:0] near_scale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_valid_r[0] <= 1'b0;
      near_valid_r[1] <= 1'b0;
    end else begin
      near_valid_r[0] <= i_take;
      near_valid_r[1] <= near_valid_r[0];
    end
  end

  // Take Tprev when the job follows on, and the live level
  always_ff @(posedge i_clk) begin
    if (i_take) begin
      near_slot_r[0] <= i_take_slot;
      near_prev_r <= (i_take_start == follow_r[i_take_carrier]) ? tprev_r[i_take_carrier] : '0;
      near_live_r <= i_live_cpre[i_take_carrier];
      near_gain_r <= i_cfg[i_take_carrier].nearfar;
    end
  end

  // Choose the reference, then scale it
  logic [STAT_W-1:0] near_scaled;

  assign near_scaled = STAT_W'((NEAR_PROD_W'(near_scale_r) * NEAR_PROD_W'(near_ref_r)) >>
                               NEARFAR_SHIFT);

  always_ff @(posedge i_clk) begin
    near_slot_r[1] <= near_slot_r[0];
    near_ref_r     <= (near_prev_r > near_live_r) ? near_prev_r : near_live_r;
    near_scale_r   <= near_gain_r;
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      if (near_valid_r[1] && near_slot_r[1] == 1'(j)) o_thr_near[j] <= near_scaled;
    end
  end

`ifndef SYNTHESIS
  for (genvar j = 0; j < NUM_JOB_STATES; j++) begin : g_near_check
    // The near-far threshold is in place before the first statistic of its job is compared,
    // which the beat three hypotheses on does
    a_near_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_beat.valid && i_beat.slot == 1'(j) && i_beat.h >= 8'(FLUSH_HYPS) |->
        !(i_take && i_take_slot == 1'(j)) && !(near_valid_r[0] && near_slot_r[0] == 1'(j)));
  end

  // Two jobs of one carrier never complete together
  a_done_one_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done[0] && i_done[1] |-> i_carrier[0] != i_carrier[1]);
`endif

endmodule
