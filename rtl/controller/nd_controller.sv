// Multi-dwell controller

module nd_controller
  import nd_pkg::*;
  import nd_verify_pkg::*;
  import nd_controller_pkg::*;
#(
    parameter  int unsigned CONTEXTS   = NUM_CTX,
    parameter  int unsigned TOMBSTONES = NUM_TOMBS,
    parameter  int unsigned CARRIERS   = NUM_CARRIERS,
    localparam int unsigned CTX_BITS   = $clog2(CONTEXTS),
    localparam int unsigned TOMB_BITS  = $clog2(TOMBSTONES)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  carrier_cfg_t              i_cfg           [             CARRIERS],
    // Only the enable, capacity and sidelobe fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t               i_glb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_restart       [             CARRIERS],
    input  cand_t                     i_cand,
    output logic                      o_cand_ready,
    input  thr_t                      i_thr           [             CARRIERS],
    input  wr_pos_t                   i_wr_pos        [             CARRIERS],
    input  own_hit_t                  i_own_hit,
    output logic         [STAT_W-1:0] o_live_cpre     [             CARRIERS],
    output own_t                      o_own           [CONTEXTS + TOMBSTONES],
    output logic                      o_tomb_placed   [           TOMBSTONES],
    output ctx_init_t                 o_ctx_init,
    output logic                      o_ctx_init_valid,
    output logic                      o_ctx_kill_valid,
    output logic         [ CTX_W-1:0] o_ctx_kill,
    input  word_stat_t                i_word,
    input  logic                      i_word_valid,
    output logic                      o_word_ready,
    input  logic                      i_retired_valid,
    input  logic         [ CTX_W-1:0] i_retired,
    output ending_t                   o_ending,
    output logic                      o_ending_valid,
    input  logic                      i_ending_ready,
    output evt_t                      o_evt_pti,
    output evt_t                      o_evt_mdp,
    output evt_t                      o_evt_reject,
    output evt_t                      o_evt_drop_cand
);

  localparam int unsigned STATIC_W = $bits(ctx_static_t);
  localparam int unsigned DYNAMIC_W = $bits(ctx_dynamic_t);
  localparam int unsigned NW_SHIFT_MIN = 10;

  // A build with fewer contexts scales the weight limit with them
  localparam int unsigned WEIGHT_LIMIT = MAX_WEIGHT * CONTEXTS / NUM_CTX;

  // Carrier inputs on the full carrier range, and their folding from the ports
  carrier_cfg_t cfg[NUM_CARRIERS];
  logic restart[NUM_CARRIERS];
  thr_t thr[NUM_CARRIERS];
  wr_pos_t wr_pos[NUM_CARRIERS];
  logic [STAT_W-1:0] live_cpre[NUM_CARRIERS];

  // Fold the carriers of a reduced build
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      cfg[c]     = i_cfg[fold_carrier(c, CARRIERS)];
      restart[c] = i_restart[fold_carrier(c, CARRIERS)];
      thr[c]     = i_thr[fold_carrier(c, CARRIERS)];
      wr_pos[c]  = i_wr_pos[fold_carrier(c, CARRIERS)];
    end
    for (int c = 0; c < CARRIERS; c++) begin
      o_live_cpre[c] = live_cpre[c];
    end
  end

  // Context state
  logic run_r;
  logic [CONTEXTS-1:0] live;
  logic [CONTEXTS-1:0] busy;
  logic [CONTEXTS-1:0] gen;
  logic [CONTEXTS-1:0] has_word;
  logic [CONTEXTS-1:0] displaceable;
  logic [CONTEXTS-1:0] paired;
  logic [CARRIER_W-1:0] carrier[CONTEXTS];
  logic [SIG_W-1:0] sig[CONTEXTS];
  logic [HALF_POS_W-1:0] pos[CONTEXTS];
  ending_e end_kind[CONTEXTS];
  logic [STAT_W-1:0] cpre_last_r[CONTEXTS];
  logic [STAT_W-1:0] cpre_scaled_r[CONTEXTS];
  logic [STAT_W-1:0] level_r[CONTEXTS];
  logic [STAT_W-1:0] level_scaled_r[CONTEXTS];
  logic [NEARFAR_W-1:0] nearfar[NUM_CARRIERS];
  logic level_we;
  logic [CTX_BITS-1:0] level_waddr;
  logic [STAT_W-1:0] level_wdata;
  logic [STAT_W-1:0] scaled_wdata;

  // Ending sources
  logic [CONTEXTS-1:0] restart_hit;
  logic [CONTEXTS-1:0] rule_hit;
  logic [CONTEXTS-1:0] dup_hit;
  logic [CONTEXTS-1:0] nearfar_hit;
  logic timeout_valid;
  logic [CTX_BITS-1:0] timeout_ctx;

  // Allocation
  logic alloc_commit;
  logic [CTX_BITS-1:0] alloc_ctx;
  logic alloc_paired;
  // The candidate is passed whole, and its span is read only by the bound check
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t alloc_cand;
  carrier_cfg_t alloc_cfg;
  logic [CHIP_POS_W-1:0] alloc_span;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAT_W-1:0] alloc_scaled;
  logic [CONTEXTS-1:0] displace_hit;

  // Word stages
  logic word0_valid_r;
  word_stat_t word0_r;
  logic [CTX_BITS-1:0] word_in_ctx;
  logic word_take;
  logic word_busy;
  logic word_stages_busy;
  logic word_accept;
  logic word_hazard;
  logic word_apply;
  logic word_ending;
  logic report_push;
  logic [CTX_BITS-1:0] word_ctx;
  dwell_e word_dwell;
  // Only the word length and the cap of the static record are read at a word end
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_static_t word_static;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAT_W-1:0] word_cpre;
  logic [STAT_W-1:0] word_scaled;
  logic [STAT_W-1:0] word_level;
  logic [STAT_W-1:0] word_level_scaled;
  logic [CARRIER_W-1:0] word_carrier;
  logic [SIG_W-1:0] word_sig;
  logic [HALF_POS_W-1:0] word_pos;
  logic [CHIP_POS_W-1:0] word_expiry;

  // Context RAMs
  logic ram_re;
  logic [CTX_BITS-1:0] ram_raddr;
  logic [STATIC_W-1:0] static_rdata;
  logic [DYNAMIC_W-1:0] dynamic_rdata;
  ctx_static_t static_wdata;
  ctx_dynamic_t dynamic_wdata;

  // Ending queue and estimator port
  logic queue_empty;
  logic [CTX_BITS-1:0] queue_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_full;
  logic [$clog2(CONTEXTS+1)-1:0] queue_count;
  ctx_static_t pres_static;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pres_read;
  logic pres_load_r;
  logic [CTX_BITS-1:0] pres_ctx_r;
  logic ending_valid_r;
  ending_t ending_r;
  ctx_dynamic_t pres_dynamic;


  // Tombstone port
  own_t tomb_own[TOMBSTONES];
  own_t tomb_insert_own;
  logic tomb_insert;
  logic tomb_renew;
  logic [TOMB_BITS-1:0] tomb_renew_idx;


  // Allocation

  // Accept nothing until the first cycle after reset
  always_ff @(posedge i_clk) begin
    run_r <= i_rst_n;
  end

  // Take candidates within the live weight, displacing contexts that have missed and never
  // passed to make room. A word at the port counts as in flight, so that its end is decided
  // first.
  assign word_busy = i_word_valid || word0_valid_r || word_stages_busy;

  nd_ctrl_alloc #(
      .CONTEXTS    (CONTEXTS),
      .TOMBSTONES  (TOMBSTONES),
      .NW_SHIFT_MIN(NW_SHIFT_MIN),
      .WEIGHT_LIMIT(WEIGHT_LIMIT)
  ) u_alloc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (run_r),
      .i_cfg           (cfg),
      .i_restart       (restart),
      .i_wr_pos        (wr_pos),
      .i_cand          (i_cand),
      .o_cand_ready    (o_cand_ready),
      .i_own           (o_own),
      .i_busy          (busy),
      .i_live          (live),
      .i_paired        (paired),
      .i_displaceable  (displaceable),
      .i_word_busy     (word_busy),
      .o_commit        (alloc_commit),
      .o_ctx           (alloc_ctx),
      .o_paired        (alloc_paired),
      .o_cand          (alloc_cand),
      .o_cfg           (alloc_cfg),
      .o_span          (alloc_span),
      .o_scaled        (alloc_scaled),
      .o_static        (static_wdata),
      .o_displace      (displace_hit),
      .o_ctx_init      (o_ctx_init),
      .o_ctx_init_valid(o_ctx_init_valid),
      .o_evt_drop_cand (o_evt_drop_cand)
  );

  // Arm the timeout
  nd_ctrl_timeout #(
      .CONTEXTS      (CONTEXTS),
      .CHIP_SHIFT_MIN(NW_SHIFT_MIN)
  ) u_timeout (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_arm_valid   (alloc_commit),
      .i_arm_ctx     (alloc_ctx),
      .i_arm_words   (alloc_cfg.r + 1'b1),
      .i_arm_nw      (alloc_cfg.nw),
      .i_arm_cpc     (cycles_per_chip(i_glb.capacity, alloc_cfg.rate)),
      .i_live        (live),
      .o_expire_valid(timeout_valid),
      .o_expire_ctx  (timeout_ctx)
  );

  // Word ends

  // Register each word before the hazard check, so that the ready output depends on no input
  assign o_word_ready = run_r && (!word0_valid_r || word_take);
  assign word_accept  = i_word_valid && o_word_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word0_valid_r <= 1'b0;
    end else begin
      word0_valid_r <= word_accept || (word0_valid_r && !word_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_accept) begin
      word0_r <= i_word;
    end
  end

  // Hold a word whose context is still in the pipeline
  assign word_in_ctx = CTX_BITS'(word0_r.ctx);


  assign word_take = word0_valid_r && !word_hazard && !pres_read;

  // Read the context record
  assign ram_re    = word_take || pres_read;
  assign ram_raddr = pres_read ? queue_head : word_in_ctx;

  nd_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH(STATIC_W)
  ) u_static_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(static_rdata),
      .i_we   (alloc_commit),
      .i_waddr(alloc_ctx),
      .i_wdata(static_wdata)
  );

  nd_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH(DYNAMIC_W)
  ) u_dynamic_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(dynamic_rdata),
      .i_we   (word_apply),
      .i_waddr(word_ctx),
      .i_wdata(dynamic_wdata)
  );

  // Decide the dwell of each word
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      nearfar[c] = cfg[c].nearfar;
    end
  end

  nd_ctrl_word #(
      .CONTEXTS(CONTEXTS)
  ) u_word (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_take         (word_take),
      .i_word         (word0_r),
      .i_ctx          (word_in_ctx),
      .o_hazard       (word_hazard),
      .o_busy         (word_stages_busy),
      .i_sidelobe     (i_glb.sidelobe),
      .i_nearfar      (nearfar),
      .i_thr          (thr),
      .i_wr_pos       (wr_pos),
      .i_static_rdata (ctx_static_t'(static_rdata)),
      .i_dynamic_rdata(ctx_dynamic_t'(dynamic_rdata)),
      .i_live         (live),
      .i_has_word     (has_word),
      .i_gen          (gen),
      .i_carrier      (carrier),
      .i_sig          (sig),
      .i_pos          (pos),
      .i_cpre_last    (cpre_last_r),
      .i_cpre_scaled  (cpre_scaled_r),
      .i_level        (level_r),
      .i_level_scaled (level_scaled_r),
      .o_apply        (word_apply),
      .o_ending       (word_ending),
      .o_ctx          (word_ctx),
      .o_dwell        (word_dwell),
      .o_dynamic      (dynamic_wdata),
      .o_static       (word_static),
      .o_cpre         (word_cpre),
      .o_scaled       (word_scaled),
      .o_level        (word_level),
      .o_level_scaled (word_level_scaled),
      .o_carrier      (word_carrier),
      .o_sig          (word_sig),
      .o_pos          (word_pos),
      .o_expiry       (word_expiry),
      .o_rule_hit     (rule_hit),
      .o_dup_hit      (dup_hit),
      .o_nearfar_hit  (nearfar_hit)
  );

  // Keep the latest statistics for the convergence check
  always_ff @(posedge i_clk) begin
    if (word_apply) begin
      cpre_last_r[word_ctx]   <= word_cpre;
      cpre_scaled_r[word_ctx] <= word_scaled;
    end
  end

  // Keep the Cpre level for the near-far check, from the search statistic at creation. A
  // commit waits for the word stages to empty, so the two never write in one cycle.
  assign level_we     = alloc_commit || word_apply;
  assign level_waddr  = alloc_commit ? alloc_ctx : word_ctx;
  assign level_wdata  = alloc_commit ? alloc_cand.t : word_level;
  assign scaled_wdata = alloc_commit ? alloc_scaled : word_level_scaled;

  always_ff @(posedge i_clk) begin
    if (level_we) begin
      level_r[level_waddr]        <= level_wdata;
      level_scaled_r[level_waddr] <= scaled_wdata;
    end
  end

  // Publish the largest live level of each carrier
  nd_ctrl_live #(
      .CONTEXTS(CONTEXTS)
  ) u_live (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_live     (live),
      .i_carrier  (carrier),
      .i_level    (level_r),
      .o_live_cpre(live_cpre)
  );

  // Endings

  // Step the context life cycle, and send one kill a cycle
  nd_ctrl_state #(
      .CONTEXTS(CONTEXTS)
  ) u_state (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_glb_enable    (i_glb.enable),
      .i_restart       (restart),
      .i_alloc_commit  (alloc_commit),
      .i_alloc_ctx     (alloc_ctx),
      .i_alloc_paired  (alloc_paired),
      .i_alloc_cand    (alloc_cand),
      .i_word_apply    (word_apply),
      .i_word_ending   (word_ending),
      .i_word_ctx      (word_ctx),
      .i_word_dwell    (word_dwell),
      .i_word_pw       (dynamic_wdata.pw),
      .i_rule_hit      (rule_hit),
      .i_dup_hit       (dup_hit),
      .i_nearfar_hit   (nearfar_hit),
      .i_displace_hit  (displace_hit),
      .i_timeout_valid (timeout_valid),
      .i_timeout_ctx   (timeout_ctx),
      .i_retired_valid (i_retired_valid),
      .i_retired       (i_retired),
      .i_ending_valid  (o_ending_valid),
      .i_ending_ready  (i_ending_ready),
      .i_ending_ctx    (ending_r.ctx),
      .o_live          (live),
      .o_busy          (busy),
      .o_gen           (gen),
      .o_has_word      (has_word),
      .o_displaceable  (displaceable),
      .o_paired        (paired),
      .o_restart_hit   (restart_hit),
      .o_carrier       (carrier),
      .o_sig           (sig),
      .o_pos           (pos),
      .o_end_kind      (end_kind),
      .o_ctx_kill_valid(o_ctx_kill_valid),
      .o_ctx_kill      (o_ctx_kill),
      .o_evt_pti       (o_evt_pti),
      .o_evt_mdp       (o_evt_mdp),
      .o_evt_reject    (o_evt_reject)
  );


  // Queue PTI and MDP endings for the estimator. The word stages leave a restart out of their
  // decision to keep the restart input off the long paths, so it is applied here.
  assign report_push = word_ending && !restart_hit[word_ctx];

  nd_fifo #(
      .DEPTH(CONTEXTS),
      .WIDTH(CTX_BITS)
  ) u_ending_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (report_push),
      .i_data (word_ctx),
      .o_full (queue_full),
      .i_pop  (pres_read),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  // Read the head record when the estimator port is free
  assign pres_read = !queue_empty && !pres_load_r && !ending_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pres_load_r    <= 1'b0;
      ending_valid_r <= 1'b0;
    end else begin
      pres_load_r <= pres_read;
      if (pres_load_r) begin
        ending_valid_r <= 1'b1;
      end else if (i_ending_ready) begin
        ending_valid_r <= 1'b0;
      end
    end
  end

  assign pres_static  = ctx_static_t'(static_rdata);
  assign pres_dynamic = ctx_dynamic_t'(dynamic_rdata);

  always_ff @(posedge i_clk) begin
    if (pres_read) begin
      pres_ctx_r <= queue_head;
    end
    if (pres_load_r) begin
      ending_r.ctx        <= CTX_W'(pres_ctx_r);
      ending_r.carrier    <= carrier[pres_ctx_r];
      ending_r.sig        <= sig[pres_ctx_r];
      ending_r.ending     <= end_kind[pres_ctx_r];
      ending_r.m          <= pres_static.m;
      ending_r.slot_num   <= pres_static.slot_num;
      ending_r.h          <= pres_static.h;
      ending_r.pos        <= pos[pres_ctx_r];
      ending_r.pw         <= pres_dynamic.pw;
      ending_r.md         <= pres_dynamic.md;
      ending_r.cpre       <= pres_dynamic.cpre;
      ending_r.cuw        <= pres_dynamic.cuw;
      ending_r.noise      <= pres_dynamic.noise;
      ending_r.acc_early  <= pres_dynamic.acc_early;
      ending_r.acc_ontime <= pres_dynamic.acc_ontime;
      ending_r.acc_late   <= pres_dynamic.acc_late;
      ending_r.acc_dp_re  <= pres_dynamic.acc_dp_re;
      ending_r.acc_dp_im  <= pres_dynamic.acc_dp_im;
      ending_r.pair       <= paired[pres_ctx_r];
    end
  end

  assign o_ending       = ending_r;
  assign o_ending_valid = ending_valid_r;

  // Ownership table

  // Leave a tombstone at each PTI and MDP ending
  always_comb begin
    tomb_insert_own.valid   = 1'b1;
    tomb_insert_own.carrier = word_carrier;
    tomb_insert_own.sig     = word_sig;
    tomb_insert_own.pos     = word_pos;
  end

  assign tomb_insert    = word_ending;
  assign tomb_renew     = i_own_hit.valid && (32'(i_own_hit.idx) >= CONTEXTS);
  assign tomb_renew_idx = TOMB_BITS'(32'(i_own_hit.idx) - CONTEXTS);

  nd_ctrl_tombs #(
      .TOMBSTONES(TOMBSTONES)
  ) u_tombs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_restart      (restart),
      .i_wr_pos       (wr_pos),
      .i_insert_valid (tomb_insert),
      .i_insert_own   (tomb_insert_own),
      .i_insert_nw    (word_static.nw),
      .i_insert_expiry(word_expiry),
      .i_insert_cap   (word_static.cap),
      .i_renew_valid  (tomb_renew),
      .i_renew_idx    (tomb_renew_idx),
      .o_tomb         (tomb_own),
      .o_placed       (o_tomb_placed)
  );

  // Publish live contexts and tombstones
  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      o_own[i].valid   = live[i];
      o_own[i].carrier = carrier[i];
      o_own[i].sig     = sig[i];
      o_own[i].pos     = pos[i];
    end
    for (int i = 0; i < TOMBSTONES; i++) begin
      o_own[CONTEXTS+i] = tomb_own[i];
    end
  end

`ifndef SYNTHESIS
  logic [31:0] live_weight;
  logic age_over;
  logic [TIME_W-1:0] age_r[CONTEXTS];
  logic [TIME_W-1:0] bound_r[CONTEXTS];

  // Track the age of every live context against its bound
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < CONTEXTS; i++) begin
      if (alloc_commit && alloc_ctx == CTX_BITS'(i)) begin
        age_r[i] <= TIME_W'(1);
        bound_r[i] <= TIME_W'(alloc_span) * TIME_W'(cycles_per_chip(
            i_glb.capacity, alloc_cfg.rate
        ));
      end else if (live[i]) begin
        age_r[i] <= age_r[i] + 1'b1;
      end
    end
  end

  always_comb begin
    age_over = 1'b0;
    for (int i = 0; i < CONTEXTS; i++) begin
      if (live[i] && age_r[i] > bound_r[i]) begin
        age_over = 1'b1;
      end
    end
  end

  // Sum the weights of the live contexts
  always_comb begin
    live_weight = '0;
    for (int i = 0; i < CONTEXTS; i++) begin
      if (live[i]) live_weight = live_weight + (paired[i] ? 32'd2 : 32'd1);
    end
  end

  // Check the live weight stays within its limit, in the form the proof takes
  a_weight_limit :
  assert property (@(posedge i_clk) !i_rst_n || live_weight <= WEIGHT_LIMIT);

  // Check a displaced context had no word end in flight
  a_displace_settled :
  assert property (@(posedge i_clk) !i_rst_n || displace_hit == '0 || !word_busy);

  // Check a commit never meets a word write-back, which the level registers rely on
  a_commit_apart :
  assert property (@(posedge i_clk) !i_rst_n || !(alloc_commit && word_apply));

`ifndef FORMAL
  // Check the bound in cycles, which the timeout proof covers at small sizes
  a_age_bound :
  assert property (@(posedge i_clk) !i_rst_n || !age_over);

  // Check the estimator port and the word input
  a_ending_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ending_valid && !i_ending_ready |=> o_ending_valid && $stable(
      o_ending
  ));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_push |-> !queue_full);
  a_word_ctx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_valid |-> 32'(i_word.ctx) < CONTEXTS);
`endif
`endif


endmodule
