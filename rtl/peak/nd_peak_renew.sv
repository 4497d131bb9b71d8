// Tombstone renewal

module nd_peak_renew
  import nd_pkg::*;
  import nd_peak_pkg::*;
#(
    parameter  int unsigned CONTEXTS   = NUM_CTX,
    parameter  int unsigned TOMBSTONES = NUM_TOMBS,
    parameter  int unsigned STAT_LANES = LANES,
    localparam int unsigned TOMB_BITS  = $clog2(TOMBSTONES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only the position of the beat, the ownership hits of the decision and the valid bit of a
    // tombstone entry
    /* verilator lint_off UNUSEDSIGNAL */
    input beat_t     i_beat,
    input decision_t i_dec,
    input own_t      i_own          [CONTEXTS + TOMBSTONES],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_epoch        [       NUM_JOB_STATES],
    input logic      i_clear        [       NUM_JOB_STATES],
    input logic      i_kill         [       NUM_JOB_STATES],
    input logic      i_release_valid,
    input logic      i_release_slot,
    input logic      i_release_quiet,
    input logic      i_tomb_placed  [           TOMBSTONES],

    output own_hit_t o_own_hit
);

  // Note, for each hypothesis in flight, the tombstones placed since the scan read them. A hit
  // is decided 9 cycles after the beat three hypotheses on, which for the last three hypotheses
  // of a pass can be a whole gap between passes, and a placement meanwhile has replaced the
  // tombstone it hit. Eight hypotheses cover the window, because the next read of the same
  // hypothesis number comes at least 17 beats after that beat.
  localparam int unsigned FLIGHT = 8;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT);
  localparam int unsigned SCAN = (CONTEXTS + TOMBSTONES) / GROUPS;

  logic                                                  read_valid_r;
  logic                                                  read_slot_r;
  logic [      FLIGHT_W-1:0]                             read_hyp_r;
  logic [               1:0]                             read_group_r;
  logic [NUM_JOB_STATES-1:0][FLIGHT-1:0][TOMBSTONES-1:0] stale_r;
  logic [    TOMBSTONES-1:0]                             stale;

  // Follow the scan, which reads the table a cycle after the beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_valid_r <= 1'b0;
    else read_valid_r <= i_beat.valid;
  end

  always_ff @(posedge i_clk) begin
    read_slot_r  <= i_beat.slot;
    read_hyp_r   <= i_beat.h[FLIGHT_W-1:0];
    read_group_r <= i_beat.group;
  end

  // Clear an entry when its quarter is read and set it at a placement. A placement in the cycle
  // of the read wins, because the read still sees the old tombstone.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_JOB_STATES; j++) begin
      for (int w = 0; w < FLIGHT; w++) begin
        for (int t = 0; t < TOMBSTONES; t++) begin
          if (i_tomb_placed[t]) begin
            stale_r[j][w][t] <= 1'b1;
          end else if (read_valid_r && read_slot_r == 1'(j) && read_hyp_r == FLIGHT_W'(w) &&
                       read_group_r == 2'((CONTEXTS + t) / SCAN)) begin
            stale_r[j][w][t] <= 1'b0;
          end
        end
      end
    end
  end

  assign stale = stale_r[i_dec.slot][i_dec.h[FLIGHT_W-1:0]];

  // Mark the tombstones that a job hits, and renew them only once the job is released and not
  // quiet. A mark is dropped when its entry goes invalid or a new tombstone is placed in it, so
  // that a reused or replaced entry is not renewed.
  logic [TOMBSTONES-1:0] renew_r    [NUM_JOB_STATES];
  logic [TOMBSTONES-1:0] renew_hit;
  logic [TOMBSTONES-1:0] tomb_valid;
  logic [TOMBSTONES-1:0] tomb_keep;
  logic                  dec_own;

  assign dec_own = i_dec.valid && i_dec.epoch == i_epoch[i_dec.slot];

  always_comb begin
    renew_hit = '0;
    for (int i = 0; i < STAT_LANES; i++) begin
      if (dec_own && i_dec.hit[i] && 32'(i_dec.hit_idx[i]) >= CONTEXTS) begin
        renew_hit[TOMB_BITS'(32'(i_dec.hit_idx[i])-CONTEXTS)] = 1'b1;
      end
    end
    for (int t = 0; t < TOMBSTONES; t++) tomb_valid[t] = i_own[CONTEXTS+t].valid;
    for (int t = 0; t < TOMBSTONES; t++) tomb_keep[t] = tomb_valid[t] && !i_tomb_placed[t];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NUM_JOB_STATES; j++) renew_r[j] <= '0;
    end else begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        if (i_clear[j] || i_kill[j] || (i_release_valid && i_release_slot == 1'(j))) begin
          renew_r[j] <= '0;
        end else if (dec_own && i_dec.slot == 1'(j)) begin
          renew_r[j] <= (renew_r[j] | (renew_hit & ~stale)) & tomb_keep;
        end else begin
          renew_r[j] <= renew_r[j] & tomb_keep;
        end
      end
    end
  end

  // Send the marks of a released job one a cycle
  logic [TOMBSTONES-1:0] send_r;
  logic [TOMBSTONES-1:0] send_first;
  logic [ TOMB_BITS-1:0] send_idx;

  always_comb begin
    send_idx   = '0;
    send_first = '0;
    for (int t = TOMBSTONES - 1; t >= 0; t--) begin
      if (send_r[t]) send_idx = TOMB_BITS'(t);
    end
    if (send_r != '0) send_first[send_idx] = 1'b1;
  end

  // Drop a mark sent in the cycle of its entry's placement, because the controller would
  // apply it to the new tombstone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_r    <= '0;
      o_own_hit <= '0;
    end else begin
      o_own_hit.valid <= (send_first & tomb_keep) != '0;
      o_own_hit.idx   <= OWN_IDX_W'(CONTEXTS) + OWN_IDX_W'(send_idx);
      if (i_release_valid && !i_release_quiet) begin
        send_r <= ((send_r & ~send_first) | renew_r[i_release_slot]) & tomb_keep;
      end else begin
        send_r <= send_r & ~send_first & tomb_keep;
      end
    end
  end

`ifndef SYNTHESIS
  // Only tombstones are renewed
  a_hit_tomb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_own_hit.valid |-> 32'(o_own_hit.idx) >= CONTEXTS);

  // Stamp each read of the scan, each mark with the read of its latest hit and each entry with
  // its last placement
  longint unsigned cycle_r;
  longint unsigned placed_at_r[TOMBSTONES];
  longint unsigned read_at_r[NUM_JOB_STATES][NUM_HYPS + FLUSH_HYPS][GROUPS];
  int unsigned flight_h_r[NUM_JOB_STATES][FLIGHT][GROUPS];
  longint unsigned mark_at_r[NUM_JOB_STATES][TOMBSTONES];
  longint unsigned send_at_r[TOMBSTONES];
  longint unsigned hit_at_r;

  function automatic logic [1:0] quarter(logic [OWN_IDX_W-1:0] idx);
    return 2'(32'(idx) / SCAN);
  endfunction

  logic [HYP_W-1:0] read_h_r;

  always_ff @(posedge i_clk) read_h_r <= i_beat.h;

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      read_at_r[read_slot_r][read_h_r][read_group_r] <= cycle_r;
      flight_h_r[read_slot_r][read_hyp_r][read_group_r] <= 32'(read_h_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 1;
      for (int t = 0; t < TOMBSTONES; t++) placed_at_r[t] <= 0;
    end else begin
      cycle_r <= cycle_r + 1;
      for (int t = 0; t < TOMBSTONES; t++) begin
        if (i_tomb_placed[t]) placed_at_r[t] <= cycle_r;
        for (int j = 0; j < NUM_JOB_STATES; j++) begin
          if (dec_own && i_dec.slot == 1'(j) && renew_hit[t] && !stale[t]) begin
            for (int i = 0; i < STAT_LANES; i++) begin
              if (i_dec.hit[i] && 32'(i_dec.hit_idx[i]) == CONTEXTS + t) begin
                mark_at_r[j][t] <= read_at_r[j][i_dec.h][quarter(i_dec.hit_idx[i])];
              end
            end
          end
        end
        if (i_release_valid && !i_release_quiet && renew_r[i_release_slot][t]) begin
          if (!send_r[t] || send_first[t] || mark_at_r[i_release_slot][t] < send_at_r[t]) begin
            send_at_r[t] <= mark_at_r[i_release_slot][t];
          end
        end
      end
      hit_at_r <= send_at_r[send_idx];
    end
  end

  // A renewal is never sent for an entry placed anew since the scan read it for the latest hit
  // of the mark. A placement in the cycle the renewal arrives is dropped by the tombstone table.
  a_renew_not_replaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_own_hit.valid |-> placed_at_r[TOMB_BITS'(32'(o_own_hit.idx) - CONTEXTS)] < hit_at_r);

  // A hit is marked only when its entry was not placed anew after the scan read it
  for (genvar i = 0; i < STAT_LANES; i++) begin : g_hit_check
    logic [TOMB_BITS-1:0] hit_tomb;
    logic [          1:0] hit_quarter;
    assign hit_tomb    = TOMB_BITS'(32'(i_dec.hit_idx[i]) - CONTEXTS);
    assign hit_quarter = quarter(i_dec.hit_idx[i]);

    a_hit_read_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dec_own && i_dec.hit[i] && 32'(i_dec.hit_idx[i]) >= CONTEXTS && !stale[hit_tomb] |->
        placed_at_r[hit_tomb] < read_at_r[i_dec.slot][i_dec.h][hit_quarter]);
  end

  // No later hypothesis has reused the in-flight entry of a decided one
  a_flight_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_own |-> flight_h_r[i_dec.slot][i_dec.h[FLIGHT_W-1:0]][0] == 32'(i_dec.h) &&
      flight_h_r[i_dec.slot][i_dec.h[FLIGHT_W-1:0]][1] == 32'(i_dec.h) &&
      flight_h_r[i_dec.slot][i_dec.h[FLIGHT_W-1:0]][2] == 32'(i_dec.h) &&
      flight_h_r[i_dec.slot][i_dec.h[FLIGHT_W-1:0]][3] == 32'(i_dec.h));
`endif

endmodule
