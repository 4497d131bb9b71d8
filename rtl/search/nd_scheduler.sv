// Scheduler

module nd_scheduler
  import nd_pkg::*;
  import nd_search_pkg::*;
#(
    parameter int unsigned CARRIERS = NUM_CARRIERS
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  carrier_cfg_t i_cfg         [NUM_CARRIERS],
    input  global_cfg_t  i_glb,
    input  logic         i_restart     [NUM_CARRIERS],
    input  logic         i_table_ready,
    input  wr_pos_t      i_wr_pos      [NUM_CARRIERS],
    input  slot_evt_t    i_slot_evt,
    input  logic         i_realign     [NUM_CARRIERS],
    input  logic         i_realign_drop[NUM_CARRIERS],
    output pass_cmd_t    o_pass,
    input  logic         i_pass_ready,
    input  pass_done_t   i_pass_done,
    output pin_t         o_search_pin  [NUM_CARRIERS],
    output evt_t         o_evt_drop_hyp,
    output job_evt_t     o_job_evt,
    output job_evt_t     o_job_end,
    output job_evt_t     o_job_abort
);

  nd_sched_search #(
      .CARRIERS(CARRIERS)
  ) u_search (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_glb         (i_glb),
      .i_restart     (i_restart),
      .i_table_ready (i_table_ready),
      .i_wr_pos      (i_wr_pos),
      .i_slot_evt    (i_slot_evt),
      .i_realign     (i_realign),
      .i_realign_drop(i_realign_drop),
      .o_pass        (o_pass),
      .i_pass_ready  (i_pass_ready),
      .i_pass_done   (i_pass_done),
      .o_search_pin  (o_search_pin),
      .o_evt_drop_hyp(o_evt_drop_hyp),
      .o_job_evt     (o_job_evt),
      .o_job_end     (o_job_end),
      .o_job_abort   (o_job_abort)
  );

  // Check the table size, because entries are indexed by the low bits of a carrier
  if ((CARRIERS < 2) || (CARRIERS > NUM_CARRIERS) || ((CARRIERS & (CARRIERS - 1)) != 0))
  begin : g_carriers_check
    $error("nd_scheduler: CARRIERS must be a power of two from 2 to %0d", NUM_CARRIERS);
  end

endmodule
