// Verification engine

module nd_verify
  import nd_pkg::*;
  import nd_vlane_pkg::*;
  import nd_verify_pkg::*;
#(
    parameter  int unsigned LANES      = NUM_VLANES,
    parameter  int unsigned CONTEXTS   = NUM_CTX,
    parameter  int unsigned CARRIERS   = NUM_CARRIERS,
    parameter  int unsigned STATE_ROWS = CONTEXTS,
    localparam int unsigned LANE_BITS  = $clog2(LANES),
    localparam int unsigned CTX_BITS   = $clog2(CONTEXTS),
    localparam int unsigned ROW_BITS   = $clog2(STATE_ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and carrier state
    input carrier_cfg_t i_cfg        [   NUM_CARRIERS],
    // The controller kills a restarted carrier's contexts, so the engine needs no enable
    /* verilator lint_off UNUSEDSIGNAL */
    input global_cfg_t  i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_restart    [   NUM_CARRIERS],
    input wr_pos_t      i_wr_pos     [   NUM_CARRIERS],
    input code_state_t  i_table      [SEG_TABLE_DEPTH],
    input logic         i_table_ready,

    // Contexts from the controller
    input logic                  i_ctx_init_valid,
    input ctx_init_t             i_ctx_init,
    input logic                  i_ctx_kill_valid,
    input logic      [CTX_W-1:0] i_ctx_kill,

    // Word statistics and retires to the controller
    output word_stat_t             o_word,
    output logic                   o_word_valid,
    input  logic                   i_word_ready,
    output logic                   o_retired_valid,
    output logic       [CTX_W-1:0] o_retired,

    // Sample memory port
    output smem_req_t o_vreq,
    input  logic      i_vgnt,
    input  smem_rd_t  i_rd,

    // Ring pins and dropped blocks
    output pin_t o_verify_pin  [NUM_CARRIERS],
    output evt_t o_evt_drop_hyp
);

  localparam int unsigned WORD_FIFO_DEPTH = 2;
  localparam int unsigned WORD_COUNT_W = $clog2(WORD_FIFO_DEPTH + 1);

  // Context start row
  logic init_valid_r;
  logic [CTX_BITS-1:0] init_ctx_r;
  ctx_run_t init_row_r;

  // Run RAM arbitration
  logic [LANES-1:0] ram_req;
  logic [LANES-1:0] ram_gnt;
  logic ram_we[LANES];
  logic [CTX_W-1:0] ram_addr[LANES];
  ctx_run_t ram_wdata[LANES];
  logic [LANE_BITS-1:0] ram_rr_r;
  logic [LANE_BITS-1:0] ram_pick;
  logic ram_pick_valid;
  logic ram_en;
  logic ram_write;
  logic [CTX_BITS-1:0] ram_index;
  ctx_run_t ram_row;
  ctx_run_t ram_rdata;
  ctx_run_t ram_load;
  logic ram_rvalid_r;
  logic [LANE_BITS-1:0] ram_rlane_r;
  logic ram_rbranch_r;
  logic [BLOCK_W-1:0] ram_block;

  // Lanes
  vcmd_t cmd[LANES];
  logic [LANES-1:0] lane_done;
  logic [LANES-1:0] lane_release;
  logic [LANES-1:0] lane_late_drop;
  vfetch_t fetch[LANES];
  logic [3:0] fetch_offset[LANES];
  logic [CHIP_POS_W-1:0] fetch_limit[LANES];
  logic [LANES-1:0] fetch_gnt;
  logic fetch_late;
  vfill_t fill;
  logic seg_valid[LANES];
  vseg_t seg[LANES];
  logic [LANES-1:0] seg_ready;
  // Lane activity feeds the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] lane_active;
  logic [CTX_W-1:0] lane_ctx[LANES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] lane_branch;

  // Segment ends and word statistics
  logic seg_done;
  logic seg_release;
  // A reduced build reads only the low bits of the context number
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CTX_W-1:0] seg_done_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic word_push;
  word_stat_t word_in;
  word_stat_t word_head;
  logic word_full;
  logic word_empty;
  // Room is taken from o_full alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_COUNT_W-1:0] word_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic word_pop;
  logic head_killed;
  logic [CONTEXTS-1:0] killed;
  logic [CTX_BITS-1:0] retired;

  // Latch a context start for the run RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_valid_r <= 1'b0;
    end else begin
      init_valid_r <= i_ctx_init_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    init_ctx_r <= CTX_BITS'(i_ctx_init.ctx);
    init_row_r.sig <= i_ctx_init.sig;
    init_row_r.nw <= i_ctx_init.nw;
    init_row_r.m <= i_ctx_init.m;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      init_row_r.branch[b].word <= R_W'(1);
      init_row_r.branch[b].block <= '0;
      init_row_r.branch[b].code <= '0;
      init_row_r.branch[b].coherent <= '0;
    end
  end

  // Serve the run RAM, context starts first
  always_comb begin
    ram_pick = ram_rr_r;
    ram_pick_valid = 1'b0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (ram_req[(32'(ram_rr_r)+k)%LANES]) begin
        ram_pick = LANE_BITS'((32'(ram_rr_r) + k) % LANES);
        ram_pick_valid = 1'b1;
      end
    end
    ram_gnt = '0;
    if (!init_valid_r && ram_pick_valid) begin
      ram_gnt[ram_pick] = 1'b1;
    end
    ram_en = init_valid_r || ram_pick_valid;
    ram_write = init_valid_r || ram_we[ram_pick];
    ram_index = init_valid_r ? init_ctx_r : CTX_BITS'(ram_addr[ram_pick]);
    ram_row = init_valid_r ? init_row_r : ram_wdata[ram_pick];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_rr_r <= '0;
      ram_rvalid_r <= 1'b0;
      ram_rlane_r <= '0;
      ram_rbranch_r <= 1'b0;
    end else begin
      if (ram_gnt != '0) begin
        ram_rr_r <= ram_pick + 1'b1;
      end
      ram_rvalid_r  <= ram_gnt != '0 && !ram_we[ram_pick];
      ram_rlane_r   <= ram_pick;
      ram_rbranch_r <= lane_branch[ram_pick];
    end
  end

  // The state RAMs may keep more rows than the contexts use, so that a reduced build maps them to
  // the same macros as the full one
  nd_ram_sp #(
      .DEPTH(STATE_ROWS),
      .WIDTH($bits(ctx_run_t))
  ) u_run_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_write),
      .i_addr (ROW_BITS'(ram_index)),
      .i_wdata(ram_row),
      .o_rdata(ram_rdata)
  );

  // Start a segment of the reading lane's branch from the table, once for every lane
  assign ram_block = ram_rdata.branch[ram_rbranch_r].block;

  always_comb begin
    ram_load = ram_rdata;
    if ((ram_block & seg_block_mask(ram_rdata.m)) == '0) begin
      ram_load.branch[ram_rbranch_r].code = i_table[ram_block[BLOCK_W-1:3]];
    end
  end

  // Dispatch
  nd_vdispatch #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .CARRIERS(CARRIERS)
  ) u_dispatch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_restart       (i_restart),
      .i_wr_pos        (i_wr_pos),
      .i_table_ready   (i_table_ready),
      .i_ctx_init_valid(i_ctx_init_valid),
      .i_ctx_init      (i_ctx_init),
      .i_ctx_kill_valid(i_ctx_kill_valid),
      .i_ctx_kill      (CTX_BITS'(i_ctx_kill)),
      .o_retired_valid (o_retired_valid),
      .o_retired       (retired),
      .o_killed        (killed),
      .o_cmd           (cmd),
      .i_lane_done     (lane_done),
      .i_lane_release  (lane_release),
      .i_lane_late_drop(lane_late_drop),
      .i_seg_done      (seg_done),
      .i_seg_release   (seg_release),
      .i_seg_ctx       (CTX_BITS'(seg_done_ctx)),
      .i_word_release  (word_pop),
      .i_word_ctx      (CTX_BITS'(word_head.ctx)),
      .o_verify_pin    (o_verify_pin),
      .o_evt_drop_hyp  (o_evt_drop_hyp)
  );

  // Correlator lanes
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    nd_vlane #(
        .LANE(k)
    ) u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cmd         (cmd[k]),
        .o_done        (lane_done[k]),
        .o_done_release(lane_release[k]),
        .o_late_drop   (lane_late_drop[k]),
        .o_ram_req     (ram_req[k]),
        .o_ram_we      (ram_we[k]),
        .o_ram_addr    (ram_addr[k]),
        .o_ram_wdata   (ram_wdata[k]),
        .i_ram_gnt     (ram_gnt[k]),
        .i_ram_rvalid  (ram_rvalid_r && ram_rlane_r == LANE_BITS'(k)),
        .i_ram_rdata   (ram_load),
        .o_fetch       (fetch[k]),
        .o_fetch_offset(fetch_offset[k]),
        .o_fetch_limit (fetch_limit[k]),
        .i_fetch_gnt   (fetch_gnt[k]),
        .i_fetch_late  (fetch_late),
        .i_fill        (fill),
        .o_seg_valid   (seg_valid[k]),
        .o_seg         (seg[k]),
        .i_seg_ready   (seg_ready[k]),
        .o_active      (lane_active[k]),
        .o_ctx         (lane_ctx[k]),
        .o_branch      (lane_branch[k])
    );
  end

  // Ring word fetch
  nd_vfetch #(
      .LANES   (LANES),
      .CARRIERS(CARRIERS)
  ) u_fetch (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_fetch (fetch),
      .i_offset(fetch_offset),
      .i_limit (fetch_limit),
      .o_gnt   (fetch_gnt),
      .o_late  (fetch_late),
      .o_fill  (fill),
      .i_wr_pos(i_wr_pos),
      .o_vreq  (o_vreq),
      .i_vgnt  (i_vgnt),
      .i_rd    (i_rd)
  );

  // Segment-end DPDI
  nd_vsegend #(
      .LANES     (LANES),
      .STATE_ROWS(STATE_ROWS)
  ) u_segend (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_seg_valid   (seg_valid),
      .i_seg         (seg),
      .o_seg_ready   (seg_ready),
      .i_out_space   (!word_full),
      .o_push        (word_push),
      .o_stat        (word_in),
      .o_done        (seg_done),
      .o_done_release(seg_release),
      .o_done_ctx    (seg_done_ctx)
  );

  // Queue word statistics for the controller
  nd_fifo #(
      .DEPTH(WORD_FIFO_DEPTH),
      .WIDTH($bits(word_stat_t))
  ) u_word_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (word_push),
      .i_data (word_in),
      .o_full (word_full),
      .i_pop  (word_pop),
      .o_data (word_head),
      .o_empty(word_empty),
      .o_count(word_count)
  );

  // Discard statistics of killed contexts
  assign head_killed = killed[CTX_BITS'(word_head.ctx)];
  assign o_word_valid = !word_empty && !head_killed;
  assign o_word = word_head;
  assign word_pop = !word_empty && (head_killed || i_word_ready);
  assign o_retired = CTX_W'(retired);

  // Check the counts, because contexts and carriers are indexed by their low bits
  if (LANES < 2 || (LANES & (LANES - 1)) != 0 || CONTEXTS < 2 || (CONTEXTS & (CONTEXTS - 1)) != 0
      || CARRIERS < 2 || CARRIERS > NUM_CARRIERS || (CARRIERS & (CARRIERS - 1)) != 0
      || STATE_ROWS < CONTEXTS || STATE_ROWS > NUM_CTX)
  begin : g_count_check
    $error("nd_verify: counts must be powers of two from 2, STATE_ROWS from CONTEXTS to NUM_CTX");
  end

`ifndef SYNTHESIS
  logic [CONTEXTS-1:0] kill_open_r;

  // Track kills waiting for their retire
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_open_r <= '0;
    end else begin
      if (o_retired_valid) begin
        kill_open_r[retired] <= 1'b0;
      end
      if (i_ctx_kill_valid) begin
        kill_open_r[CTX_BITS'(i_ctx_kill)] <= 1'b1;
      end
    end
  end

  // One retire per kill
  a_retire_per_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retired_valid |-> kill_open_r[retired]);
  a_kill_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctx_kill_valid |-> !kill_open_r[CTX_BITS'(i_ctx_kill)]);

  // Proof form of one retire per kill
  a_retire_per_kill_flat :
  assert property (@(posedge i_clk) !i_rst_n || !o_retired_valid || kill_open_r[retired]);

  // No statistic of a killed context
  a_word_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid |-> !kill_open_r[CTX_BITS'(o_word.ctx)]);

  // Never one context on two lanes
  for (genvar a = 0; a < LANES; a++) begin : g_lane_a
    for (genvar b = a + 1; b < LANES; b++) begin : g_lane_b
      a_ctx_one_lane :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(lane_active[a] && lane_active[b] && lane_ctx[a] == lane_ctx[b]));
    end
  end

  // Follow the last chip each lane reads, c0 + 16 for an odd h and c0 + 17 for an even h. The
  // command gives c0 as its ring word's chip (limit less the ring) and the chip in that word.
  localparam int unsigned RESTART_HISTORY = 8;
  logic [CHIP_POS_W-1:0] read_last_r[LANES];
  logic [LANES-1:0] read_restart_r;
  logic [RESTART_HISTORY-1:0] restart_history_r[NUM_CARRIERS];

  // Remember recent restarts, because a command leaves the dispatcher a few cycles after it
  // sampled the write position
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (!i_rst_n) begin
        restart_history_r[c] <= '0;
      end else begin
        restart_history_r[c] <= {restart_history_r[c][RESTART_HISTORY-2:0], i_restart[c]};
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_read
    always_ff @(posedge i_clk) begin
      if (cmd[k].valid) begin
        read_last_r[k] <= cmd[k].limit - CHIP_POS_W'(ring_chips(cmd[k].nw)) +
            CHIP_POS_W'(cmd[k].ring[3:0]) + CHIP_POS_W'(BLOCK_CHIPS) + CHIP_POS_W'(cmd[k].phase);
      end
    end

    // Leave out a lane whose carrier restarted, because its chip count starts again
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_restart_r[k] <= 1'b0;
      end else if (cmd[k].valid) begin
        read_restart_r[k] <= i_restart[cmd[k].carrier] || restart_history_r[cmd[k].carrier] != '0;
      end else if (i_restart[fetch[k].carrier]) begin
        read_restart_r[k] <= 1'b1;
      end
    end

    // No lane reads a chip at or past its carrier's write position
    a_read_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fetch_gnt[k] && !read_restart_r[k]
        |-> signed'(i_wr_pos[fetch[k].carrier].chip - read_last_r[k]) > 0);
  end

  // The run RAM takes one access a cycle
  a_ram_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ram_gnt));

  // Context numbers stay below the count
  a_init_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctx_init_valid |-> 32'(i_ctx_init.ctx) < CONTEXTS);
  a_kill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctx_kill_valid |-> 32'(i_ctx_kill) < CONTEXTS);
`endif

endmodule
