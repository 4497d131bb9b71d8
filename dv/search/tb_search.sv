// Search path testbench top

module tb_search
  import nd_pkg::*;
  import nd_search_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_enable          [NUM_CARRIERS],
    input  logic [            1:0] i_rate            [NUM_CARRIERS],
    input  logic [            1:0] i_nw              [NUM_CARRIERS],
    input  logic [            1:0] i_m               [NUM_CARRIERS],
    input  logic                   i_pair            [NUM_CARRIERS],
    input  logic [ CAPACITY_W-1:0] i_capacity,
    input  logic [     LFSR_W-1:0] i_gold_code,
    input  logic                   i_table_ready,
    input  logic                   i_restart         [NUM_CARRIERS],
    input  logic                   i_active          [NUM_CARRIERS],
    input  logic [ CHIP_POS_W-1:0] i_wr_chip         [NUM_CARRIERS],
    input  logic [RING_CHIP_W-1:0] i_wr_ring         [NUM_CARRIERS],
    input  logic                   i_slot_valid,
    input  logic [  CARRIER_W-1:0] i_slot_carrier,
    input  logic [ SLOT_NUM_W-1:0] i_slot_num,
    input  logic [ CHIP_POS_W-1:0] i_slot_start,
    input  logic                   i_pass_hold,
    input  logic                   i_realign         [NUM_CARRIERS],
    input  logic                   i_realign_drop    [NUM_CARRIERS],
    output logic                   o_sreq_valid,
    output logic [  CARRIER_W-1:0] o_sreq_carrier,
    output logic [   REGION_W-1:0] o_sreq_word,
    output logic [            7:0] o_sreq_tag,
    input  logic                   i_sgnt,
    input  logic                   i_rd_valid,
    input  logic                   i_rd_verify,
    input  logic [            7:0] i_rd_tag,
    input  logic [RING_WORD_W-1:0] i_rd_data,
    output logic                   o_stat_valid,
    output logic                   o_stat_slot,
    output logic [      HYP_W-1:0] o_stat_h,
    output logic [            1:0] o_stat_group,
    output logic [     STAT_W-1:0] o_stat_t          [           4],
    output logic                   o_job_evt_valid,
    output logic                   o_job_evt_slot,
    output logic [  CARRIER_W-1:0] o_job_evt_carrier,
    output logic [ SLOT_NUM_W-1:0] o_job_evt_slot_num,
    output logic [ CHIP_POS_W-1:0] o_job_evt_start,
    output logic                   o_job_end_valid,
    output logic                   o_job_end_slot,
    output logic                   o_job_abort_valid,
    output logic                   o_job_abort_slot,
    output logic                   o_drop_valid,
    output logic [  CARRIER_W-1:0] o_drop_carrier,
    output logic [            7:0] o_drop_amount,
    output logic                   o_pin_valid       [NUM_CARRIERS],
    output logic [ CHIP_POS_W-1:0] o_pin_chip        [NUM_CARRIERS],
    output logic                   o_pass_issue,
    output logic [  CARRIER_W-1:0] o_pass_carrier,
    output logic [      HYP_W-1:0] o_pass_h0,
    output logic [            1:0] o_pass_branch,
    output logic [RING_CHIP_W-1:0] o_pass_ring,
    output logic                   o_pass_done,
    output logic                   o_pass_begin,
    output logic                   o_sweep_drop,
    output logic [  CARRIER_W-1:0] o_sweep_carrier,
    output logic                   o_sweep_offer
);

  carrier_cfg_t cfg        [   NUM_CARRIERS];
  global_cfg_t  glb;
  wr_pos_t      wr_pos     [   NUM_CARRIERS];
  slot_evt_t    slot_evt;
  code_state_t  table_state[SEG_TABLE_DEPTH];
  pass_cmd_t    pass;
  pass_cmd_t    pass_offer;
  logic         pass_ready;
  logic         accept;
  logic         hold_r;
  pass_done_t   pass_done;
  pin_t         pin        [   NUM_CARRIERS];
  evt_t         drop;
  job_evt_t     job_evt;
  job_evt_t     job_end;
  job_evt_t     job_abort;
  smem_req_t    sreq;
  smem_rd_t     rd;
  fht_offer_t   offer;
  pass_desc_t   pass_start;
  stat_t        stat;

  // Build the unit inputs
  always_comb begin
    glb = '0;
    glb.capacity = i_capacity;
    glb.gold_code = i_gold_code;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      cfg[c] = '0;
      cfg[c].enable = i_enable[c];
      cfg[c].rate = rate_e'(i_rate[c]);
      cfg[c].nw = nw_e'(i_nw[c]);
      cfg[c].m = seg_e'(i_m[c]);
      cfg[c].pair = i_pair[c];
      wr_pos[c].active = i_active[c];
      wr_pos[c].chip = i_wr_chip[c];
      wr_pos[c].ring = i_wr_ring[c];
    end
    for (int j = 0; j < SEG_TABLE_DEPTH; j++) begin
      table_state[j] = '0;
    end
    table_state[0].gold_a = GOLD_A_INIT;
    table_state[0].gold_b = i_gold_code;
    table_state[0].cover_state = COVER_INIT;
    slot_evt.valid = i_slot_valid;
    slot_evt.carrier = i_slot_carrier;
    slot_evt.slot_num = i_slot_num;
    slot_evt.start_chip = i_slot_start;
    rd.valid = i_rd_valid;
    rd.src = i_rd_verify ? SRC_VERIFY : SRC_SEARCH;
    rd.tag = i_rd_tag;
    rd.data = i_rd_data;
  end

  // Hold the pass handshake from the cycle after the input, so that a test can release a ready
  // job's pass at a chosen cycle. The register keeps the issue seen by the driver equal to the
  // one the scheduler takes at the next edge.
  always_ff @(posedge i_clk) begin
    hold_r <= i_pass_hold;
  end

  always_comb begin
    pass = pass_offer;
    pass.valid = pass_offer.valid && !hold_r;
    pass_ready = accept && !hold_r;
  end

  nd_scheduler u_scheduler (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_glb         (glb),
      .i_restart     (i_restart),
      .i_table_ready (i_table_ready),
      .i_wr_pos      (wr_pos),
      .i_slot_evt    (slot_evt),
      .i_realign     (i_realign),
      .i_realign_drop(i_realign_drop),
      .o_pass        (pass_offer),
      .i_pass_ready  (pass_ready),
      .i_pass_done   (pass_done),
      .o_search_pin  (pin),
      .o_evt_drop_hyp(drop),
      .o_job_evt     (job_evt),
      .o_job_end     (job_end),
      .o_job_abort   (job_abort)
  );

  nd_search u_search (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pass      (pass),
      .o_pass_ready(accept),
      .i_table     (table_state),
      .o_sreq      (sreq),
      .i_sgnt      (i_sgnt),
      .i_rd        (rd),
      .o_offer     (offer),
      .o_pass_start(pass_start)
  );

  nd_fht_dpdi u_fht_dpdi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_offer     (offer),
      .i_pass_start(pass_start),
      .o_stat      (stat),
      .o_pass_done (pass_done)
  );

  // Flatten the outputs
  always_comb begin
    o_sreq_valid = sreq.valid;
    o_sreq_carrier = sreq.carrier;
    o_sreq_word = sreq.word;
    o_sreq_tag = sreq.tag;
    o_stat_valid = stat.valid;
    o_stat_slot = stat.slot;
    o_stat_h = stat.h;
    o_stat_group = stat.group;
    for (int q = 0; q < 4; q++) begin
      o_stat_t[q] = stat.t[q];
    end
    o_job_evt_valid = job_evt.valid;
    o_job_evt_slot = job_evt.slot;
    o_job_evt_carrier = job_evt.carrier;
    o_job_evt_slot_num = job_evt.slot_num;
    o_job_evt_start = job_evt.start_chip;
    o_job_end_valid = job_end.valid;
    o_job_end_slot = job_end.slot;
    o_job_abort_valid = job_abort.valid;
    o_job_abort_slot = job_abort.slot;
    o_drop_valid = drop.valid;
    o_drop_carrier = drop.carrier;
    o_drop_amount = drop.amount;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      o_pin_valid[c] = pin[c].valid;
      o_pin_chip[c]  = pin[c].chip;
    end
    o_pass_issue = pass.valid && pass_ready;
    o_pass_carrier = pass.carrier;
    o_pass_h0 = pass.h0;
    o_pass_branch = pass.branch;
    o_pass_ring = pass.ring_chip;
    o_pass_done = pass_done.valid;
    o_pass_begin = pass_start.valid;
  end

  // Probe the sweep's visit that drops a job at its deadline or a pair's lead, and whether the
  // scheduler had that job's pass ready to issue in the same cycle apart from the sweep's hold
  always_comb begin
    o_sweep_carrier = CARRIER_W'(u_scheduler.u_search.sweep_index >> 2);
    o_sweep_drop = u_scheduler.u_search.sweep_expire || u_scheduler.u_search.pair_late;
    o_sweep_offer = o_sweep_drop && pass_ready &&
        (u_scheduler.u_search.cmd_index_r == u_scheduler.u_search.sweep_index) &&
        u_scheduler.u_search.cmd_valid_r && u_scheduler.u_search.cmd_ok_r &&
        !u_scheduler.u_search.hold_r && !u_scheduler.u_search.restart_any_r &&
        u_scheduler.u_search.table_ready_r;
  end

endmodule
