// Best candidates of each job

module nd_peak_rank
  import nd_pkg::*;
  import nd_peak_pkg::*;
#(
    parameter  int unsigned CANDIDATES = LIST_DEPTH,
    parameter  int unsigned STAT_LANES = LANES,
    localparam int unsigned LIST_BITS  = $clog2(CANDIDATES),
    localparam int unsigned LANE_BITS  = $clog2(STAT_LANES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ownership hits are queued by the parent
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t i_dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_epoch[NUM_JOB_STATES],
    input logic      i_clear[NUM_JOB_STATES],

    input logic i_release_valid,
    input logic i_release_slot,
    input logic i_release_quiet,
    input logic i_cancel[NUM_JOB_STATES],
    input logic i_cut   [NUM_JOB_STATES],

    input logic [ CARRIER_W-1:0] i_carrier   [NUM_JOB_STATES],
    input logic [SLOT_NUM_W-1:0] i_slot_num  [NUM_JOB_STATES],
    input logic [CHIP_POS_W-1:0] i_start_chip[NUM_JOB_STATES],
    input logic [HALF_POS_W-1:0] i_base      [NUM_JOB_STATES],
    input logic [HALF_POS_W-1:0] i_mask      [NUM_JOB_STATES],

    output logic o_release_done,
    output logic o_release_done_slot,

    output cand_t o_cand,
    input  logic  i_cand_ready,
    output evt_t  o_evt_drop_cand
);

  localparam int unsigned PTR_W = $clog2(CANDIDATES + 1);
  localparam int unsigned KEY_W = STAT_W + HYP_W + SIG_W;
  localparam int unsigned AMOUNT_MAX = 255;

  typedef struct packed {
    logic              valid;
    logic [STAT_W-1:0] t;
    logic [HYP_W-1:0]  h;
    logic [1:0]        group;
  } entry_t;

  typedef struct packed {
    logic             valid;
    logic [1:0]       lane;
    logic [KEY_W-1:0] key;
  } head_t;

  // Sorted lists, one per lane and job state
  entry_t                    list_r   [NUM_JOB_STATES] [STAT_LANES][CANDIDATES];
  logic   [STAT_COUNT_W-1:0] count_r  [NUM_JOB_STATES];

  // Insert each lane's candidate behind every entry it does not beat
  logic                      dec_take;
  logic   [  CANDIDATES-1:0] beats    [    STAT_LANES];
  entry_t                    fresh    [    STAT_LANES];

  assign dec_take = i_dec.valid && i_dec.epoch == i_epoch[i_dec.slot];

  always_comb begin
    for (int i = 0; i < STAT_LANES; i++) begin
      fresh[i].valid = 1'b1;
      fresh[i].t     = i_dec.t[i];
      fresh[i].h     = i_dec.h;
      fresh[i].group = i_dec.group;
      for (int k = 0; k < CANDIDATES; k++) begin
        beats[i][k] = !list_r[i_dec.slot][i][k].valid || i_dec.t[i] > list_r[i_dec.slot][i][k].t;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        count_r[j] <= '0;
        for (int i = 0; i < STAT_LANES; i++) begin
          for (int k = 0; k < CANDIDATES; k++) list_r[j][i][k].valid <= 1'b0;
        end
      end
    end else begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        if (i_clear[j]) begin
          count_r[j] <= '0;
          for (int i = 0; i < STAT_LANES; i++) begin
            for (int k = 0; k < CANDIDATES; k++) list_r[j][i][k].valid <= 1'b0;
          end
        end else if (dec_take && i_dec.slot == 1'(j)) begin
          count_r[j] <= count_r[j] + STAT_COUNT_W'($countones(i_dec.cand[STAT_LANES-1:0]));
          for (int i = 0; i < STAT_LANES; i++) begin
            if (i_dec.cand[i]) begin
              for (int k = 0; k < CANDIDATES; k++) begin
                if (beats[i][k]) begin
                  if (k == 0 || !beats[i][k-1]) list_r[j][i][k] <= fresh[i];
                  else list_r[j][i][k] <= list_r[j][i][k-1];
                end
              end
            end
          end
        end
      end
    end
  end

  // Release state
  typedef enum logic [2:0] {
    REL_IDLE,
    REL_HEAD,
    REL_PAIR,
    REL_BEST,
    REL_OUT,
    REL_DROP
  } rel_state_e;

  rel_state_e                    state_r;
  logic                          rel_slot_r;
  logic       [   CARRIER_W-1:0] rel_carrier_r;
  logic       [       PTR_W-1:0] ptr_r         [         LANES];
  logic       [       PTR_W-1:0] released_r;
  logic       [STAT_COUNT_W-1:0] drop_r;
  logic                          pend_r        [NUM_JOB_STATES];
  logic                          quiet_r       [NUM_JOB_STATES];
  logic                          older_r;
  head_t                         head_r        [         LANES];
  head_t                         pair_r        [             2];
  // Only the lane of the winner is read back, its key has done its job
  /* verilator lint_off UNUSEDSIGNAL */
  head_t                         best_r;
  entry_t                        best_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare keys, larger T first, then lower h, then lower signature
  function automatic head_t pick(head_t a, head_t b);
    if (a.valid && (!b.valid || a.key > b.key)) return a;
    return b;
  endfunction

  // Read the lane heads
  head_t head_now[LANES];

  always_comb begin
    for (int i = 0; i < LANES; i++) head_now[i] = '0;
    for (int i = 0; i < STAT_LANES; i++) begin
      automatic entry_t entry;
      entry = '0;
      if (ptr_r[i] < PTR_W'(CANDIDATES)) entry = list_r[rel_slot_r][i][ptr_r[i][LIST_BITS-1:0]];
      head_now[i].valid = entry.valid;
      head_now[i].lane  = 2'(i);
      head_now[i].key   = {entry.t, ~entry.h, ~{entry.group, 2'(i)}};
    end
  end

  // Pick the next job to release
  logic next_slot;
  logic next_valid;
  logic cancel_now;

  assign next_valid = pend_r[0] || pend_r[1];
  assign next_slot  = pend_r[1] && (!pend_r[0] || older_r);
  assign cancel_now = i_cancel[rel_slot_r];

  logic cand_free;

  assign cand_free = !o_cand.valid || i_cand_ready;

  logic [    SIG_W-1:0] best_sig;
  logic [LANE_BITS-1:0] best_lane;

  assign best_lane  = best_r.lane[LANE_BITS-1:0];
  assign best_entry = list_r[rel_slot_r][best_lane][ptr_r[best_r.lane][LIST_BITS-1:0]];
  assign best_sig   = {best_entry.group, best_r.lane};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= REL_IDLE;
      rel_slot_r      <= 1'b0;
      released_r      <= '0;
      drop_r          <= '0;
      older_r         <= 1'b0;
      o_release_done  <= 1'b0;
      o_cand.valid    <= 1'b0;
      o_evt_drop_cand <= '0;
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        pend_r[j]  <= 1'b0;
        quiet_r[j] <= 1'b0;
      end
      for (int i = 0; i < LANES; i++) ptr_r[i] <= '0;
    end else begin
      o_release_done        <= 1'b0;
      o_evt_drop_cand.valid <= 1'b0;
      if (i_cand_ready) o_cand.valid <= 1'b0;

      // Queue finished jobs
      if (i_release_valid) begin
        pend_r[i_release_slot]  <= 1'b1;
        quiet_r[i_release_slot] <= i_release_quiet;
        older_r                 <= pend_r[!i_release_slot] ? !i_release_slot : i_release_slot;
      end
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        if (i_cancel[j] || i_cut[j]) pend_r[j] <= 1'b0;
      end

      case (state_r)
        REL_IDLE: begin
          if (next_valid && !i_cancel[next_slot] && !i_cut[next_slot]) begin
            rel_slot_r        <= next_slot;
            rel_carrier_r     <= i_carrier[next_slot];
            pend_r[next_slot] <= 1'b0;
            released_r        <= '0;
            for (int i = 0; i < LANES; i++) ptr_r[i] <= '0;
            if (quiet_r[next_slot]) state_r <= REL_DROP;
            else state_r <= REL_HEAD;
            drop_r <= '0;
          end
        end
        REL_HEAD: begin
          for (int i = 0; i < LANES; i++) head_r[i] <= head_now[i];
          state_r <= REL_PAIR;
        end
        REL_PAIR: begin
          pair_r[0] <= pick(head_r[0], head_r[1]);
          pair_r[1] <= pick(head_r[2], head_r[3]);
          state_r   <= REL_BEST;
        end
        REL_BEST: begin
          best_r  <= pick(pair_r[0], pair_r[1]);
          state_r <= REL_OUT;
        end
        REL_OUT: begin
          if (!best_r.valid || released_r == PTR_W'(CANDIDATES)) begin
            drop_r  <= count_r[rel_slot_r] - STAT_COUNT_W'(released_r);
            state_r <= REL_DROP;
          end else if (cand_free) begin
            // Load no candidate in the cycle its job is cancelled, because the controller drops
            // only a candidate that is presented when its carrier restarts
            o_cand.valid <= !cancel_now;
            o_cand.carrier <= i_carrier[rel_slot_r];
            o_cand.sig <= best_sig;
            o_cand.h <= best_entry.h;
            o_cand.t <= best_entry.t;
            o_cand.slot_num <= i_slot_num[rel_slot_r];
            o_cand.start_chip <= i_start_chip[rel_slot_r];
            o_cand.pos <= (i_base[rel_slot_r] + HALF_POS_W'(best_entry.h)) & i_mask[rel_slot_r];
            ptr_r[best_r.lane] <= ptr_r[best_r.lane] + PTR_W'(1);
            released_r <= released_r + PTR_W'(1);
            state_r <= REL_HEAD;
          end
        end
        REL_DROP: begin
          if (drop_r != '0) begin
            o_evt_drop_cand.valid   <= 1'b1;
            o_evt_drop_cand.carrier <= rel_carrier_r;
            if (drop_r > STAT_COUNT_W'(AMOUNT_MAX)) begin
              o_evt_drop_cand.amount <= 8'(AMOUNT_MAX);
              drop_r                 <= drop_r - STAT_COUNT_W'(AMOUNT_MAX);
            end else begin
              o_evt_drop_cand.amount <= 8'(drop_r);
              drop_r                 <= '0;
            end
          end else begin
            o_release_done <= 1'b1;
            state_r        <= REL_IDLE;
          end
        end
        default: state_r <= REL_IDLE;
      endcase

      // Stop a job that was aborted while it was being released, and count none of its drops
      if (state_r != REL_IDLE && cancel_now) begin
        state_r               <= REL_IDLE;
        o_release_done        <= 1'b1;
        o_evt_drop_cand.valid <= 1'b0;
      end

      // Count what is left when the next job of the state cuts the release short
      if (state_r != REL_IDLE && state_r != REL_DROP && !cancel_now && i_cut[rel_slot_r]) begin
        drop_r  <= count_r[rel_slot_r] - STAT_COUNT_W'(released_r);
        state_r <= REL_DROP;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_release_done_slot <= rel_slot_r;
  end

`ifndef SYNTHESIS
  // The candidate holds until it is taken
  a_cand_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand.valid && !i_cand_ready |=> o_cand.valid && $stable(
      o_cand
  ));

  // Lists stay sorted
  for (genvar j = 0; j < NUM_JOB_STATES; j++) begin : g_sorted_slot
    for (genvar i = 0; i < STAT_LANES; i++) begin : g_sorted_lane
      for (genvar k = 1; k < CANDIDATES; k++) begin : g_sorted_entry
        a_sorted :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            list_r[j][i][k].valid |-> list_r[j][i][k-1].valid &&
            list_r[j][i][k-1].t >= list_r[j][i][k].t);
      end
    end
  end

  // Released candidates never exceed the limit
  a_release_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) released_r <= PTR_W'(CANDIDATES));

  // A job is not inserted into while it is released
  a_no_insert_in_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {REL_HEAD, REL_PAIR, REL_BEST, REL_OUT} && dec_take |->
      i_dec.slot != rel_slot_r || i_dec.cand == '0);

  // Candidate due for loading, and due in the cycle its job is cancelled
  logic cand_due;
  logic cand_cancelled;

  assign cand_due = state_r == REL_OUT && best_r.valid && released_r != PTR_W'(CANDIDATES) &&
      cand_free;
  assign cand_cancelled = cand_due && cancel_now;

  // Note the job states cancelled since their last job was queued for release
  logic cancelled_r[NUM_JOB_STATES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NUM_JOB_STATES; j++) cancelled_r[j] <= 1'b0;
    end else begin
      for (int j = 0; j < NUM_JOB_STATES; j++) begin
        if (i_release_valid && i_release_slot == 1'(j)) cancelled_r[j] <= 1'b0;
        else if (i_cancel[j]) cancelled_r[j] <= 1'b1;
      end
    end
  end

  // No candidate is loaded of a job cancelled at or before the load, by either branch of a pair
  a_cand_live_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_cancelled || (cand_due && cancelled_r[rel_slot_r]) |=> !o_cand.valid);

  // Drop event due in the cycle its job is cancelled
  logic drop_cancelled;

  assign drop_cancelled = state_r == REL_DROP && drop_r != '0 && cancel_now;

  // No drop event is loaded in the cycle its job is cancelled, by either branch of a pair
  a_no_drop_at_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_cancelled |=> !o_evt_drop_cand.valid);

  // A cancelled release is back in idle and reported done for its job state in the next cycle
  a_cancel_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != REL_IDLE && cancel_now |=>
      state_r == REL_IDLE && o_release_done && o_release_done_slot == $past(
      rel_slot_r
  ));
`endif

endmodule
