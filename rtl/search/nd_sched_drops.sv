// Dropped search hypotheses

module nd_sched_drops
  import nd_pkg::*;
#(
    parameter  int unsigned CARRIERS     = NUM_CARRIERS,
    localparam int unsigned CARRIER_BITS = $clog2(CARRIERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Passes left unsearched at expiry, jobs with no free entry, jobs dropped at a realignment
    input logic                 i_expire_valid,
    input logic [CARRIER_W-1:0] i_expire_carrier,
    input logic [          7:0] i_expire_amount,
    input logic                 i_create_valid,
    input logic [CARRIER_W-1:0] i_create_carrier,
    input logic                 i_realign       [CARRIERS],

    output evt_t o_evt_drop_hyp
);

  localparam int unsigned DROP_W = 10;
  localparam int unsigned HYPS_PER_JOB = NUM_HYPS;

  logic [      DROP_W-1:0] drop_r                [CARRIERS];
  logic [      DROP_W-1:0] drop_nxt              [CARRIERS];
  logic [CARRIER_BITS-1:0] drop_scan_r;
  evt_t                    drop_evt_nxt;

  // Dropped hypotheses are added a cycle late, away from the job update
  logic                    drop_sweep_r;
  logic [   CARRIER_W-1:0] drop_sweep_carrier_r;
  logic [             7:0] drop_sweep_amount_r;
  logic                    drop_create_r;
  logic [   CARRIER_W-1:0] drop_create_carrier_r;
  logic                    drop_realign_r        [CARRIERS];

  always_ff @(posedge i_clk) begin
    drop_sweep_carrier_r  <= i_expire_carrier;
    drop_sweep_amount_r   <= i_expire_amount;
    drop_create_carrier_r <= i_create_carrier;
  end

  // Add the dropped hypotheses and emit one carrier's count a cycle
  always_comb begin
    drop_evt_nxt = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      drop_nxt[c] = drop_r[c];
      if (drop_sweep_r && (drop_sweep_carrier_r == CARRIER_W'(c))) begin
        drop_nxt[c] = drop_nxt[c] + DROP_W'(drop_sweep_amount_r);
      end
      if (drop_create_r && (drop_create_carrier_r == CARRIER_W'(c))) begin
        drop_nxt[c] = drop_nxt[c] + DROP_W'(HYPS_PER_JOB);
      end
      if (drop_realign_r[c]) begin
        drop_nxt[c] = drop_nxt[c] + DROP_W'(HYPS_PER_JOB);
      end
    end
    if (drop_r[drop_scan_r] != '0) begin
      drop_evt_nxt.valid = 1'b1;
      drop_evt_nxt.carrier = CARRIER_W'(drop_scan_r);
      drop_evt_nxt.amount = (drop_r[drop_scan_r] > DROP_W'(255)) ? 8'd255 : 8'(drop_r[drop_scan_r]);
      drop_nxt[drop_scan_r] = drop_nxt[drop_scan_r] - DROP_W'(drop_evt_nxt.amount);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        drop_r[c] <= '0;
        drop_realign_r[c] <= 1'b0;
      end
      drop_scan_r <= '0;
      drop_sweep_r <= 1'b0;
      drop_create_r <= 1'b0;
      o_evt_drop_hyp <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        drop_r[c] <= drop_nxt[c];
        drop_realign_r[c] <= i_realign[c];
      end
      drop_scan_r <= drop_scan_r + 1'b1;
      drop_sweep_r <= i_expire_valid;
      drop_create_r <= i_create_valid;
      o_evt_drop_hyp <= drop_evt_nxt;
    end
  end

`ifndef SYNTHESIS
  // Emit only non-zero counts
  a_emit_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_drop_hyp.valid |-> o_evt_drop_hyp.amount != '0);
`endif

endmodule
