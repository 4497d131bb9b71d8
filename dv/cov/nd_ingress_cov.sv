// Ingress cover points

module nd_ingress_cov #(
    parameter int unsigned PORTS       = 16,
    parameter int unsigned CARRIERS    = PORTS,
    parameter int unsigned CARRIER_W   = 4,
    parameter int unsigned SLOT_LEFT_W = 13
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_overflow,
    input logic                   i_discard,
    input logic                   i_valid,
    input logic                   i_pair_order,
    input logic [   CARRIERS-1:0] i_tick_hit,
    input logic [   CARRIERS-1:0] i_tick_drop,
    input logic [   CARRIERS-1:0] i_secondary,
    input logic                   i_restart     [   PORTS],
    input logic [SLOT_LEFT_W-1:0] i_slot_left   [CARRIERS],
    input logic [SLOT_LEFT_W-1:0] i_tick_left   [CARRIERS],
    input logic                   i_slot_start,
    input logic [  CARRIER_W-1:0] i_slot_carrier
);

  // Frame ticks and slot starts of each carrier
  logic [CARRIERS-1:0] tick_moved;
  logic [CARRIERS-1:0] tick_aligned;
  logic [CARRIERS-1:0] slot_start;
  logic [CARRIERS-1:0] restart;
  logic [CARRIERS-1:0] primary;

  // Slot state since the last restart, kept apart from the unit's own flag
  logic [CARRIERS-1:0] moved_waiting_r;
  logic [CARRIERS-1:0] in_slot_r;
  logic [CARRIERS-1:0] aligned_in_slot_r;

  // Classify each tick by where its slot 0 starts. A tick is moved when slot 0 does not start
  // where the next slot would have started, so that the chips left differ across the tick.
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      tick_moved[c] = i_tick_hit[c] && (i_tick_left[c] != i_slot_left[c]);
      tick_aligned[c] = i_tick_hit[c] && !tick_moved[c];
      slot_start[c] = i_slot_start && (i_slot_carrier == CARRIER_W'(c));
      restart[c] = i_restart[c];
    end
    primary = ~i_secondary;
  end

  // Track the slot in progress. A tick applies ahead of the slot start of its own cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_waiting_r   <= '0;
      in_slot_r         <= '0;
      aligned_in_slot_r <= '0;
    end else begin
      moved_waiting_r <= (moved_waiting_r | tick_moved) & ~slot_start & ~restart;
      in_slot_r <= ((in_slot_r & ~tick_moved) | slot_start) & ~restart;
      aligned_in_slot_r <= (aligned_in_slot_r | (tick_aligned & in_slot_r)) & ~tick_moved &
          ~slot_start & ~restart;
    end
  end

  c_ingress_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overflow);
  c_ingress_discard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_discard);
  c_ingress_pair_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pair_order);
  c_ingress_beat_after_reset :
  cover property (@(posedge i_clk) i_rst_n && !$past(i_rst_n) && i_valid);
  c_ingress_tick_moved_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (tick_moved & moved_waiting_r & primary) != '0);
  c_ingress_tick_aligned_in_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (tick_aligned & in_slot_r & primary) != '0);
  c_ingress_tick_moved_after_aligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (tick_moved & aligned_in_slot_r & primary) != '0);

  // Check a moved tick leaves nothing to drop until its slot 0 starts or the carrier restarts
  a_no_drop_after_moved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tick_drop & moved_waiting_r & primary) == '0);

  nd_cov_dump u_dump ();

endmodule

bind nd_ingress nd_ingress_cov #(
    .PORTS      (NUM_CARRIERS),
    .CARRIERS   (CARRIERS),
    .CARRIER_W  (CARRIER_W),
    .SLOT_LEFT_W(SLOT_LEFT_W)
) u_cov (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_overflow    (o_evt_overflow.valid),
    .i_discard     (o_evt_discard.valid),
    .i_valid       (i_s_axis_tvalid),
    .i_pair_order  (o_pair_evt.valid),
    .i_tick_hit    (tick_hit),
    .i_tick_drop   (tick_drop),
    .i_secondary   (secondary),
    .i_restart     (i_restart),
    .i_slot_left   (slot_left_r),
    .i_tick_left   (eff_left),
    .i_slot_start  (gain_nxt.valid && gain_nxt.position.slot_start),
    .i_slot_carrier(gain_nxt.carrier)
);
