// Search job table cover points

module nd_sched_search_cov #(
    parameter int unsigned CARRIERS     = 16,
    parameter int unsigned CARRIER_W    = 4,
    parameter int unsigned HYPS_PER_JOB = 192,
    parameter int unsigned ENTRIES      = 4 * CARRIERS,
    parameter int unsigned DROP_W       = 10,
    parameter int unsigned JOB_W        = 16
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_restart       [CARRIERS],
    input logic                                  i_realign_drop  [CARRIERS],
    input logic [        ENTRIES-1:0][JOB_W-1:0] i_job_merged,
    input logic                                  i_create,
    input logic [$clog2(ENTRIES)-1:0]            i_create_index,
    input logic [        ENTRIES-1:0][JOB_W-1:0] i_job_next,
    input logic [         DROP_W-1:0]            i_drop_count    [CARRIERS],
    input logic [         DROP_W-1:0]            i_drop_next     [CARRIERS],
    input logic                                  i_sweep_drop,
    input logic [      CARRIER_W-1:0]            i_sweep_carrier,
    input logic [                7:0]            i_sweep_amount,
    input logic                                  i_create_drop,
    input logic [      CARRIER_W-1:0]            i_create_carrier,
    input logic                                  i_emit,
    input logic [      CARRIER_W-1:0]            i_emit_carrier,
    input logic [                7:0]            i_emit_amount,
    input logic                                  i_offer,
    input logic [      CARRIER_W-1:0]            i_offer_carrier,
    input logic                                  i_offer_pair,
    input logic                                  i_swept,
    input logic                                  i_sweep_expire,
    input logic                                  i_sweep_late
);

  localparam int unsigned ENTRIES_PER_CARRIER = ENTRIES / CARRIERS;

  // Leading fields of a job table entry, in the order of the table's own type
  typedef struct packed {
    logic             valid;
    logic             epoch;
    logic             pair;
    logic             ready;
    logic [JOB_W-5:0] rest;
  } job_head_t;

  job_head_t [ENTRIES-1:0] job_merged;
  job_head_t [ENTRIES-1:0] job_next;

  assign job_merged = i_job_merged;
  assign job_next   = i_job_next;

  // Jobs dropped by a realignment, and the count added for it
  logic [CARRIERS-1:0] realign;
  logic [CARRIERS-1:0] realign_lost;
  logic [DROP_W-1:0] realign_added[CARRIERS];
  logic [CARRIERS-1:0] realign_counted;
  logic [CARRIERS-1:0] restart;
  logic [CARRIERS-1:0] lost_r;
  logic [CARRIERS-1:0] uncounted_r;
  logic restart_held;

  // Find a valid job that was not ready before the realignment and is gone after it. A job
  // created in the same cycle is not ready yet.
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      realign[c] = i_realign_drop[c];
      restart[c] = i_restart[c] || ((c % 2 == 0) && i_restart[c|1]);
      realign_lost[c] = 1'b0;
      for (int e = 0; e < ENTRIES_PER_CARRIER; e++) begin
        int   index;
        logic pending;
        index   = c * ENTRIES_PER_CARRIER + e;
        pending = job_merged[index].valid && !job_merged[index].ready;
        if (i_create && (i_create_index == $clog2(ENTRIES)'(index))) begin
          pending = 1'b1;
        end
        if (realign[c] && pending && !job_next[index].valid) begin
          realign_lost[c] = 1'b1;
        end
      end
    end
  end

  // Take the other two kinds and the emitted count out of the carrier's change
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      realign_added[c] = i_drop_next[c] - i_drop_count[c];
      if (i_emit && (i_emit_carrier == CARRIER_W'(c))) begin
        realign_added[c] = realign_added[c] + DROP_W'(i_emit_amount);
      end
      if (i_sweep_drop && (i_sweep_carrier == CARRIER_W'(c))) begin
        realign_added[c] = realign_added[c] - DROP_W'(i_sweep_amount);
      end
      if (i_create_drop && (i_create_carrier == CARRIER_W'(c))) begin
        realign_added[c] = realign_added[c] - DROP_W'(HYPS_PER_JOB);
      end
      realign_counted[c] = realign_added[c] != '0;
    end
  end

  c_search_realign_no_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (realign & ~realign_lost) != '0);
  c_search_realign_drop_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (realign & realign_lost) != '0);

  // Find a pass offer held in the cycle its carrier's restart, or a restart of the pair's other
  // branch, clears the job table
  always_comb begin
    restart_held = 1'b0;
    for (int c = 0; c < CARRIERS; c++) begin
      if (i_offer && (i_offer_carrier == CARRIER_W'(c)) &&
          (i_restart[c] || (i_offer_pair && (c % 2 == 0) && i_restart[c|1]))) begin
        restart_held = 1'b1;
      end
    end
  end

  c_search_restart_pass_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) restart_held);

  // Find a pass offer held in the cycle the sweep expires its job or reaches a pair's lead
  c_search_expire_pass_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_offer && i_swept && i_sweep_expire);
  c_search_lead_pass_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_offer && i_swept && i_sweep_late && !i_sweep_expire);

  // Hold a drop for a cycle, and whether it was counted in its own cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= '0;
      uncounted_r <= '0;
    end else begin
      lost_r <= realign_lost;
      uncounted_r <= realign_lost & ~realign_counted & ~restart;
    end
  end

  // Check a realignment adds a whole job to the count, and only for a job it drops. The count
  // may be added in the cycle of the drop or the next. A restart of the carrier or of its
  // secondary in the same cycle also clears jobs, so only the count is checked then.
  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    a_realign_amount :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        realign_added[c] == '0 || realign_added[c] == DROP_W'(HYPS_PER_JOB));
    a_realign_count_dropped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        realign_counted[c] |-> realign_lost[c] || lost_r[c]);
    a_realign_drop_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) uncounted_r[c] |-> realign_counted[c]);
  end

  nd_cov_dump u_dump ();

endmodule

bind nd_sched_search nd_sched_search_cov #(
    .CARRIERS(CARRIERS),
    .CARRIER_W(CARRIER_W),
    .HYPS_PER_JOB(NUM_HYPS),
    .ENTRIES(ENTRIES),
    .JOB_W($bits(job_r[0]))
) u_cov (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_restart       (restart_r),
    .i_realign_drop  (realign_drop_r),
    .i_job_merged    (merged_job),
    .i_create        (create_write),
    .i_create_index  (create_index),
    .i_job_next      (job_nxt),
    .i_drop_count    (u_drops.drop_r),
    .i_drop_next     (u_drops.drop_nxt),
    .i_sweep_drop    (u_drops.drop_sweep_r),
    .i_sweep_carrier (u_drops.drop_sweep_carrier_r),
    .i_sweep_amount  (u_drops.drop_sweep_amount_r),
    .i_create_drop   (u_drops.drop_create_r),
    .i_create_carrier(u_drops.drop_create_carrier_r),
    .i_emit          (u_drops.drop_evt_nxt.valid),
    .i_emit_carrier  (u_drops.drop_evt_nxt.carrier),
    .i_emit_amount   (u_drops.drop_evt_nxt.amount),
    .i_offer         (cmd_valid_r && cmd_ok_r && !hold_r && table_ready_r && i_pass_ready),
    .i_offer_carrier (CARRIER_W'(cmd_index_r[ENTRY_W-1:2])),
    .i_offer_pair    (o_pass.branch != BRANCH_SINGLE),
    .i_swept         (cmd_swept_r),
    .i_sweep_expire  (sweep_expire),
    .i_sweep_late    (sweep_late)
);
