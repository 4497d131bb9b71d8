// Restart sequencer of one carrier pair

module nd_pair_restart (
    input logic i_clk,
    input logic i_rst_n,

    // Global causes, in the cycle before the edge that completes their write
    input logic i_ctrl_enable,
    input logic i_gold_write,
    input logic i_enable_set,
    input logic i_enable_clear,

    // Beats in the ingress counting stage
    input logic i_primary_beat,
    input logic i_secondary_beat,
    input logic i_primary_boundary,
    input logic i_primary_running,
    input logic i_primary_restarting,

    // Primary configuration state, PAIR in force and PAIR after this edge
    input logic i_pending,
    input logic i_primary_pair,
    input logic i_primary_pair_next,
    input logic i_commit_pair,

    output logic o_beat_commit,
    output logic o_primary_restart,
    output logic o_take_commit,
    output logic o_secondary_restart,
    output logic o_secondary_release
);

  logic wait_r;
  logic commit_seen_r;
  logic secondary_wait_r;
  logic commit_due;

  // Route a commit that forms, changes or ends a pair through the restart beat
  assign o_beat_commit = i_ctrl_enable && i_pending && (i_primary_pair || i_commit_pair);

  // Find the commit's edge, the slot boundary when running and the COMMIT write otherwise.
  // A waiting code or enable restart takes the boundary beat and keeps the commit pending.
  always_comb begin
    if (i_primary_running) begin
      commit_due = i_primary_boundary && !i_primary_restarting && !wait_r;
    end else begin
      commit_due = commit_seen_r;
    end
    o_take_commit = o_beat_commit && i_primary_beat && commit_due;
    o_primary_restart = i_ctrl_enable && i_primary_beat && (wait_r || o_take_commit);
  end

  // Restart the secondary after its next beat, or with a stop
  assign o_secondary_restart = secondary_wait_r && i_secondary_beat;
  assign o_secondary_release = secondary_wait_r && i_enable_clear;

  // Hold causes until the restart beat. Causes that wait together give one restart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
      commit_seen_r <= 1'b0;
      secondary_wait_r <= 1'b0;
    end else begin
      // A code write that meets a restart beat waits for the next beat, taken after its edge
      if (i_enable_clear) begin
        wait_r <= 1'b0;
      end else if (i_primary_pair_next && ((i_gold_write && i_ctrl_enable) || i_enable_set)) begin
        wait_r <= 1'b1;
      end else if (o_primary_restart) begin
        wait_r <= 1'b0;
      end
      commit_seen_r <= i_pending && !o_take_commit;
      if (i_enable_clear) begin
        secondary_wait_r <= 1'b0;
      end else if (o_primary_restart) begin
        secondary_wait_r <= 1'b1;
      end else if (i_secondary_beat) begin
        secondary_wait_r <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Check a restart of the pair only follows a beat of the primary
  a_restart_at_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_primary_restart |-> i_primary_beat);
  a_commit_with_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take_commit |-> o_primary_restart);
  a_no_wait_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_ctrl_enable |-> !o_primary_restart && !o_secondary_restart);
  a_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_primary_beat && i_secondary_beat));
`endif

endmodule
