// Verification engine testbench

module tb_verify
  import nd_pkg::*;
  import nd_verify_pkg::*;
#(
    parameter int LANES      = NUM_VLANES,
    parameter int CONTEXTS   = NUM_CTX,
    parameter int CARRIERS   = NUM_CARRIERS,
    parameter int STATE_ROWS = CONTEXTS
);

  import "DPI-C" function void tbv_setup(
    input int test,
    input int seed
  );
  import "DPI-C" function void tbv_table(
    input  int entry,
    output int gold_a,
    output int gold_b,
    output int cover_state
  );
  import "DPI-C" function int tbv_num_carriers();
  import "DPI-C" function void tbv_carrier(
    input int c,
    output int nw_code,
    output int period,
    output int start,
    output int rate,
    output int pair,
    output longint length
  );
  import "DPI-C" function int tbv_chip(
    input int c,
    input longint a
  );
  import "DPI-C" function int tbv_num_ctx();
  import "DPI-C" function void tbv_ctx(
    input int i,
    output int ctx,
    output int carrier,
    output int sig,
    output int h,
    output longint base,
    output int nw_code,
    output int m_code,
    output int r,
    output longint init_chip,
    output int kill_mode,
    output int group,
    output int paired
  );
  import "DPI-C" function int tbv_check(
    input int i,
    input int word,
    input int t_e,
    input int t_o,
    input int t_l,
    input int u_e,
    input int u_o,
    input int u_l,
    input int s_re,
    input int s_im,
    input int su_re,
    input int su_im
  );
  import "DPI-C" function int tbv_mismatches();

  localparam int MAX_CHIPS = 24000;
  localparam int RUN_THRESHOLD = 24;
  localparam int MAX_CASES = 128;
  localparam longint RESET_AT = 30000;
  localparam int RR_TEST = 10;
  localparam int RR_ZERO_TEST = 12;
  localparam int RR_TOGETHER_TEST = 13;
  localparam int IDLE_TEST = 11;
  localparam int RESTART_TEST = 14;
  localparam int WORST_LAG_TEST = 15;
  localparam int PAIR_MIX_TEST = 17;
  localparam int PAIR_MIX_1024_TEST = 18;
  localparam longint RESTART_CHIP = 2600;
  localparam longint IDLE_BOUND = 100;
  localparam longint WAIT_BOUND = 1262;
  localparam longint CHAIN_WAIT_BOUND = 1411;
  localparam longint SCAN_LAG = 80;
  localparam longint BUSY_LAG = 300;
  localparam longint SETTLE = 1000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Engine ports
  carrier_cfg_t cfg[NUM_CARRIERS];
  global_cfg_t glb;
  logic restart[NUM_CARRIERS];
  wr_pos_t wr_pos[NUM_CARRIERS];
  code_state_t table_state[SEG_TABLE_DEPTH];
  logic table_ready;
  logic init_valid;
  ctx_init_t init;
  logic kill_valid;
  logic [CTX_W-1:0] kill_ctx;
  word_stat_t word;
  logic word_valid;
  logic word_ready;
  logic retired_valid;
  logic [CTX_W-1:0] retired;
  smem_req_t vreq;
  logic vgnt;
  smem_rd_t rd;
  pin_t pin[NUM_CARRIERS];
  evt_t drop_evt;

  nd_verify #(
      .LANES     (LANES),
      .CONTEXTS  (CONTEXTS),
      .CARRIERS  (CARRIERS),
      .STATE_ROWS(STATE_ROWS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_glb           (glb),
      .i_restart       (restart),
      .i_wr_pos        (wr_pos),
      .i_table         (table_state),
      .i_table_ready   (table_ready),
      .i_ctx_init_valid(init_valid),
      .i_ctx_init      (init),
      .i_ctx_kill_valid(kill_valid),
      .i_ctx_kill      (kill_ctx),
      .o_word          (word),
      .o_word_valid    (word_valid),
      .i_word_ready    (word_ready),
      .o_retired_valid (retired_valid),
      .o_retired       (retired),
      .o_vreq          (vreq),
      .i_vgnt          (vgnt),
      .i_rd            (rd),
      .o_verify_pin    (pin),
      .o_evt_drop_hyp  (drop_evt)
  );

  // Scenario
  int test_id;
  int seed;
  int num_carriers;
  int num_ctx;
  int car_nw[NUM_CARRIERS];
  int car_period[NUM_CARRIERS];
  int car_start[NUM_CARRIERS];
  int car_rate[NUM_CARRIERS];
  int car_pair[NUM_CARRIERS];
  longint car_length[NUM_CARRIERS];
  int ctx_id[MAX_CASES];
  int ctx_carrier[MAX_CASES];
  int ctx_sig[MAX_CASES];
  int ctx_h[MAX_CASES];
  longint ctx_base[MAX_CASES];
  int ctx_nw[MAX_CASES];
  int ctx_m[MAX_CASES];
  int ctx_r[MAX_CASES];
  longint ctx_init_chip[MAX_CASES];
  int ctx_kill_mode[MAX_CASES];
  int ctx_group[MAX_CASES];
  int ctx_paired[MAX_CASES];
  int index_of[NUM_CTX];
  bit held[NUM_CTX];

  // Context progress
  bit started[MAX_CASES];
  bit kill_sent[MAX_CASES];
  bit kill_queued[MAX_CASES];
  bit retired_seen[MAX_CASES];
  bit caught_up[MAX_CASES];
  int words_seen[MAX_CASES];
  int retire_count[MAX_CASES];
  longint start_cycle[MAX_CASES];
  longint kill_at[MAX_CASES];
  int lane_hold[LANES];

  // Ring model
  logic [RING_WORD_W-1:0] mem[NUM_CARRIERS][REGION_WORDS];
  logic [RING_WORD_W-1:0] open_word[NUM_CARRIERS];
  longint chips_done[NUM_CARRIERS];
  longint chip_time[NUM_CARRIERS][MAX_CHIPS];
  longint chip_shift[NUM_CARRIERS];
  logic [CHIP_POS_W-1:0] chip_origin[NUM_CARRIERS];
  bit wrap_run;
  longint restart_cycle;
  logic write_now;
  int write_carrier;
  logic [CARRIER_W-1:0] write_rr;
  smem_rd_t rd_stage;
  smem_rd_t rd_select;
  smem_rd_t rd_model;
  smem_rd_t smem_rd;
  smem_wr_t smem_wr;
  smem_req_t sreq;
  logic smem_vgnt;
  logic sgnt;
  bit use_smem;
  logic deny;

  // Results
  longint cycle;
  longint epoch;
  int errors;
  int words_total;
  int drops;
  int retires;
  longint block_cycles_sum;
  int block_count;
  int block_max;
  int lane_run[LANES];
  longint latency_max[2];
  longint latency_sum[2];
  int latency_count[2];
  longint catch_up_max;
  int unfinished;
  int late_drops;

  // Round-robin order of caught-up contexts
  int dispatched[MAX_CASES];
  longint last_dispatch[MAX_CASES];
  int rr_model;
  longint settled_at;
  longint wait_max;
  int rr_checked;
  bit order_checked;
  int idle_checked;
  longint idle_wait_max;
  longint ready_wait_max;
  longint caught_wait_max;
  longint margin_min;

  // Waits of caught-up blocks of paired contexts
  bit pair_checked;
  bit last_caught[MAX_CASES];
  longint pair_settled_at;
  int first_checked;
  int chain_checked;
  int chain_total;
  longint first_wait_max;
  longint chain_wait_max;

  function automatic int ring_len(int nw_code);
    return 2 * (1024 << nw_code) + 96;
  endfunction

  // Last chip of a block less one block, floor(h / 2) past its start
  function automatic int late_offset(int h);
    return h >> 1;
  endfunction

  // Chip count the engine sees for chip a of a carrier's run, modulo 2^32
  function automatic logic [CHIP_POS_W-1:0] engine_chip(int c, longint a);
    return CHIP_POS_W'(a) + chip_origin[c];
  endfunction

  // Chip of the run for a chip count of the engine, taken as a signed difference from the origin
  function automatic longint run_chip(int c, logic [CHIP_POS_W-1:0] chip);
    return longint'(signed'(chip - chip_origin[c]));
  endfunction

  function automatic longint word_start(int i, int w);
    return ctx_base[i] + longint'(w - 1) * longint'(1024 << ctx_nw[i]);
  endfunction

  // Last chip a word needs, the second sample of the late pair of its last chip
  function automatic longint word_last_chip(int i, int w);
    return word_start(i, w) + longint'(1024 << ctx_nw[i]) + longint'(late_offset(ctx_h[i]));
  endfunction

  // Cycle a chip of a context was written, the later of both branches for a paired context
  function automatic longint chip_written(int i, longint chip);
    automatic longint t = chip_time[ctx_carrier[i]][chip];
    if (ctx_paired[i] != 0 && chip_time[ctx_carrier[i]+1][chip] > t) begin
      t = chip_time[ctx_carrier[i]+1][chip];
    end
    return t;
  endfunction

  // Words the context must deliver
  function automatic int words_expected(int i);
    if (ctx_kill_mode[i] == 2) return 1;
    if (ctx_kill_mode[i] == 1) return 1;
    if (ctx_kill_mode[i] == 3 || ctx_kill_mode[i] == 4) return 0;
    return ctx_r[i];
  endfunction

  // Sample memory grant, ingress writes first
  assign vgnt = use_smem ? smem_vgnt : vreq.valid && !write_now && !deny;
  assign rd = use_smem ? smem_rd : rd_model;
  assign smem_wr.valid = write_now;

  // Sample memory of the design, with search reads beside the engine
  nd_smem_arb u_smem_arb (
      .i_wr_valid  (smem_wr.valid),
      .i_vreq_valid(vreq.valid),
      .i_sreq_valid(sreq.valid),
      .o_vgnt      (smem_vgnt),
      .o_sgnt      (sgnt)
  );

  nd_sample_mem u_smem (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_wr   (smem_wr),
      .i_vreq (vreq),
      .i_sreq (sreq),
      .i_vgnt (smem_vgnt),
      .i_sgnt (sgnt),
      .o_rd   (smem_rd)
  );

  always @(posedge clk) begin
    sreq.valid <= ($urandom % 4) == 0;
    sreq.carrier <= '0;
    sreq.word <= REGION_W'($urandom % 64);
    sreq.tag <= 8'($urandom);
  end

  initial begin
    int gold_a;
    int gold_b;
    int cover_state;

    if (!$value$plusargs("test=%d", test_id)) test_id = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    use_smem = $test$plusargs("smem");
    wrap_run = $test$plusargs("wrap");
    tbv_setup(test_id, seed);
    order_checked = test_id inside {RR_TEST, RR_ZERO_TEST, RR_TOGETHER_TEST, WORST_LAG_TEST};
    pair_checked = test_id inside {PAIR_MIX_TEST, PAIR_MIX_1024_TEST};
    num_carriers = tbv_num_carriers();
    num_ctx = tbv_num_ctx();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      car_length[c] = 0;
      car_nw[c] = 0;
      car_period[c] = 1;
      car_start[c] = 0;
      car_rate[c] = 2;
      car_pair[c] = 0;
    end
    for (int c = 0; c < num_carriers; c++) begin
      tbv_carrier(c, car_nw[c], car_period[c], car_start[c], car_rate[c], car_pair[c],
                  car_length[c]);
    end

    // Start each chip count 3 N_W chips short of 2^32 with +wrap, both carriers of a pair alike,
    // so that the count wraps in word 2 or 3 of most contexts
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      chip_origin[c] = '0;
      if (wrap_run) begin
        chip_origin[c] = CHIP_POS_W'(-(3 * (1024 << car_nw[c]) + 16 * (c / 2)));
      end
    end
    for (int j = 0; j < SEG_TABLE_DEPTH; j++) begin
      tbv_table(j, gold_a, gold_b, cover_state);
      table_state[j].gold_a = LFSR_W'(gold_a);
      table_state[j].gold_b = LFSR_W'(gold_b);
      table_state[j].cover_state = LFSR_W'(cover_state);
    end
    for (int i = 0; i < NUM_CTX; i++) index_of[i] = -1;
    for (int i = 0; i < num_ctx; i++) begin
      tbv_ctx(i, ctx_id[i], ctx_carrier[i], ctx_sig[i], ctx_h[i], ctx_base[i], ctx_nw[i], ctx_m[i],
              ctx_r[i], ctx_init_chip[i], ctx_kill_mode[i], ctx_group[i], ctx_paired[i]);

      // Refuse a scenario whose context or carrier numbers a reduced engine does not have
      if (ctx_id[i] >= CONTEXTS || ctx_carrier[i] >= CARRIERS) begin
        $fatal(1,
               "tb_verify: test %0d uses context %0d on carrier %0d of an engine with %0d and %0d",
               test_id, ctx_id[i], ctx_carrier[i], CONTEXTS, CARRIERS);
      end
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      cfg[c] = '0;
      cfg[c].enable = c < num_carriers;
      cfg[c].rate = rate_e'(car_rate[c]);
      cfg[c].nw = nw_e'(car_nw[c]);
      cfg[c].pair = car_pair[c] != 0;
    end
    glb = '0;
    $display(
        "tb_verify: test %0d seed %0d running on the %s, %0d lanes, %0d contexts and %0d carriers",
        test_id, seed, use_smem ? "design's sample memory" : "ring model", LANES, CONTEXTS,
        CARRIERS);
    if (wrap_run) begin
      $display("tb_verify: chip counts start at 0x%08h on carrier 0, wrapping at run chip %0d",
               chip_origin[0], run_chip(0, '0));
    end
  end

  // Count progress every cycle, and reset once in mid-traffic in test 7
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 6) rst_n <= 1'b1;
    if (cycle == 12) table_ready <= 1'b1;
    if (test_id == 7 && cycle == RESET_AT) begin
      rst_n <= 1'b0;
      $display("tb_verify: cycle %0d, reset in mid-traffic", cycle);
    end
    if (test_id == 7 && cycle == RESET_AT + 3) begin
      rst_n <= 1'b1;
      epoch = cycle + 1;
    end
  end

  initial begin
    cycle = 0;
    epoch = 0;
    errors = 0;
    words_total = 0;
    drops = 0;
    retires = 0;
    block_cycles_sum = 0;
    block_count = 0;
    block_max = 0;
    catch_up_max = 0;
    unfinished = 0;
    wait_max = 0;
    rr_checked = 0;
    idle_checked = 0;
    idle_wait_max = 0;
    ready_wait_max = 0;
    caught_wait_max = 0;
    margin_min = 1 << 30;
    first_checked = 0;
    chain_checked = 0;
    chain_total = 0;
    first_wait_max = 0;
    chain_wait_max = 0;
    late_drops = 0;
    restart_cycle = -1;
    table_ready = 1'b0;
    for (int g = 0; g < 2; g++) begin
      latency_max[g]   = 0;
      latency_sum[g]   = 0;
      latency_count[g] = 0;
    end
  end

  // Ring writes, one chip a cycle at most
  always @(posedge clk) begin
    if (!rst_n) begin
      write_now <= 1'b0;
      write_rr  <= '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        chips_done[c] = 0;
        chip_shift[c] = 0;
        wr_pos[c] <= '0;
        wr_pos[c].chip <= chip_origin[c];
        open_word[c] = '0;
        restart[c] <= 1'b0;
      end
    end else begin
      // Complete the chip presented this cycle
      if (write_now) begin
        automatic int c = write_carrier;
        automatic longint a = chips_done[c];
        mem[c][smem_wr.word] <= smem_wr.data;
        chips_done[c] = a + 1;
        if (a < MAX_CHIPS) chip_time[c][a] = cycle;
        wr_pos[c].active <= 1'b1;
        wr_pos[c].chip   <= engine_chip(c, a + 1);
        wr_pos[c].ring   <= RING_CHIP_W'((a + 1) % longint'(ring_len(car_nw[c])));
      end

      // Restart carrier 0 in the restart test, its write position from the cycle after the pulse
      restart[0] <= 1'b0;
      if (restart[0]) begin
        chips_done[0]  = 0;
        chip_origin[0] = '0;
        chip_shift[0]  = cycle - epoch - longint'(car_start[0]) - 16 + longint'(car_period[0]);
        wr_pos[0] <= '0;
        wr_pos[0].active <= 1'b1;
        open_word[0] = '0;
      end else if (test_id == RESTART_TEST && restart_cycle < 0 && chips_done[0] >= RESTART_CHIP)
      begin
        restart[0] <= 1'b1;
        restart_cycle = cycle + 1;
        $display("tb_verify: cycle %0d, carrier 0 restarts", restart_cycle);
      end

      // Present the next due chip, two beats a chip at most one beat a cycle
      write_now <= 1'b0;
      if (!write_now)
        for (int k = 0; k < NUM_CARRIERS; k++) begin
          automatic int c = (int'(write_rr) + k) % NUM_CARRIERS;
          automatic
          longint
          due = epoch + chip_shift[c] + longint'(car_start[c]) + 16 + chips_done[c] * car_period[c];
          if (c < num_carriers && chips_done[c] < car_length[c] && due <= cycle
            && !(write_now && write_carrier == c) && !(restart[0] && c == 0)) begin
            automatic longint a = chips_done[c];
            automatic int ring_chip = int'(a % longint'(ring_len(car_nw[c])));
            if (a % 16 == 0) open_word[c] = '0;
            open_word[c][(ring_chip%16)*CHIP_BITS+:CHIP_BITS] = CHIP_BITS'(tbv_chip(c, a));
            write_now <= 1'b1;
            write_carrier <= c;
            write_rr <= CARRIER_W'(c + 1);
            smem_wr.carrier <= CARRIER_W'(c);
            smem_wr.word <= REGION_W'(ring_chip / 16);
            smem_wr.data <= open_word[c];
            break;
          end
        end
    end
  end

  // Sample memory reads, data three cycles after the grant
  always @(posedge clk) begin
    deny <= ($urandom % 10) == 0 || (test_id == 6 && started[0]
        && cycle > start_cycle[0] + 20 && cycle < start_cycle[0] + 1400);
    if (dut.lane_late_drop != '0) late_drops++;
    if (!rst_n) begin
      rd_stage  <= '0;
      rd_select <= '0;
      rd_model  <= '0;
    end else begin
      rd_stage.valid <= vgnt;
      rd_stage.src <= SRC_VERIFY;
      rd_stage.tag <= vreq.tag;
      rd_stage.data <= mem[vreq.carrier][vreq.word];
      rd_select <= rd_stage;
      rd_model <= rd_select;
    end
  end

  // Start contexts when their carrier reaches the start chip
  always @(posedge clk) begin
    init_valid <= 1'b0;
    if (rst_n && table_ready) begin
      for (int i = 0; i < num_ctx; i++) begin
        if (!started[i] && !held[ctx_id[i]] && chips_done[ctx_carrier[i]] >= ctx_init_chip[i]) begin
          started[i] = 1'b1;
          held[ctx_id[i]] = 1'b1;
          if (ctx_kill_mode[i] == 3) begin
            kill_queued[i] = 1'b1;
            kill_at[i] = cycle + 1 + longint'($urandom % 130000);
          end
          index_of[ctx_id[i]] = i;
          start_cycle[i] = cycle;
          init_valid <= 1'b1;
          init.ctx <= CTX_W'(ctx_id[i]);
          init.carrier <= CARRIER_W'(ctx_carrier[i]);
          init.sig <= SIG_W'(ctx_sig[i]);
          init.h <= HYP_W'(ctx_h[i]);
          init.base_chip <= engine_chip(ctx_carrier[i], ctx_base[i]);
          init.nw <= nw_e'(ctx_nw[i]);
          init.m <= seg_e'(ctx_m[i]);
          init.r <= R_W'(ctx_r[i]);
          init.paired <= ctx_paired[i] != 0;
          break;
        end
      end
    end
  end

  // Controller model: take words, check them, kill and watch retires
  always @(posedge clk) begin
    word_ready <= ($urandom % 8) != 0;
    kill_valid <= 1'b0;
    if (!rst_n) begin
      for (int i = 0; i < NUM_CTX; i++) begin
        held[i] = 1'b0;
        index_of[i] = -1;
      end
      for (int i = 0; i < MAX_CASES; i++) begin
        started[i] = 1'b0;
        kill_sent[i] = 1'b0;
        kill_queued[i] = 1'b0;
        retired_seen[i] = 1'b0;
        caught_up[i] = 1'b0;
        words_seen[i] = 0;
        retire_count[i] = 0;
      end
    end else begin
      if (word_valid && word_ready) begin
        automatic int i = index_of[word.ctx];
        automatic int w = int'(word.word);
        automatic int g;
        automatic longint last;
        if (i < 0 || !started[i]) begin
          $display("ERROR: word of unknown context %0d", word.ctx);
          errors++;
        end else begin
          g = ctx_group[i];
          if (kill_sent[i]) begin
            $display("ERROR: word %0d of context %0d after its kill", w, word.ctx);
            errors++;
          end
          if (w != words_seen[i] + 1) begin
            $display("ERROR: context %0d gave word %0d after word %0d", word.ctx, w, words_seen[i]);
            errors++;
          end
          words_seen[i] = w;
          words_total++;
          errors += tbv_check(
              i,
              w,
              word.t_early,
              word.t_ontime,
              word.t_late,
              word.u_early,
              word.u_ontime,
              word.u_late,
              word.s_re,
              word.s_im,
              word.su_re,
              word.su_im
          );
          last = word_last_chip(i, w);
          if (last < MAX_CHIPS) begin
            latency_sum[g] += cycle - chip_written(i, last);
            latency_count[g]++;
            if (cycle - chip_written(i, last) > latency_max[g]) begin
              latency_max[g] = cycle - chip_written(i, last);
            end
          end
          if (words_total % 16 == 0) begin
            $display("tb_verify: cycle %0d, %0d words checked", cycle, words_total);
          end
          if ((ctx_kill_mode[i] == 0 && w == ctx_r[i]) || (ctx_kill_mode[i] == 2 && w == 1)) begin
            kill_queued[i] = 1'b1;
            kill_at[i] = cycle + longint'($urandom % 6);
          end
        end
      end

      // Kill in mid-block once the second word is running
      for (int k = 0; k < LANES; k++) begin
        if (dut.lane_active[k]) begin
          lane_hold[k] = lane_hold[k] + 1;
        end else begin
          lane_hold[k] = 0;
        end
        if (dut.lane_active[k] && lane_hold[k] == RUN_THRESHOLD) begin
          automatic int i = index_of[dut.lane_ctx[k]];
          if (i >= 0 && ctx_kill_mode[i] == 1 && words_seen[i] == 1 && !kill_queued[i]) begin
            kill_queued[i] = 1'b1;
            kill_at[i] = cycle;
            $display("tb_verify: cycle %0d, killing context %0d in mid-block on lane %0d", cycle,
                     ctx_id[i], k);
          end
        end
      end

      // Kill the restarted carrier's contexts in number order from the cycle after the restart
      if (restart[0]) begin
        for (int i = 0; i < num_ctx; i++) begin
          if (ctx_kill_mode[i] == 4 && started[i] && !kill_queued[i]) begin
            kill_queued[i] = 1'b1;
            kill_at[i] = cycle;
          end
        end
      end

      for (int i = 0; i < num_ctx; i++) begin
        if (kill_queued[i] && !kill_sent[i] && kill_at[i] <= cycle) begin
          kill_sent[i] = 1'b1;
          kill_valid <= 1'b1;
          kill_ctx   <= CTX_W'(ctx_id[i]);
          break;
        end
      end

      if (retired_valid) begin
        automatic int i = index_of[retired];
        retires++;
        if (i < 0 || !kill_sent[i]) begin
          $display("ERROR: retire of context %0d without a kill", retired);
          errors++;
        end else begin
          retire_count[i]++;
          retired_seen[i] = 1'b1;
          held[ctx_id[i]] = 1'b0;
          if (retire_count[i] > 1) begin
            $display("ERROR: context %0d retired twice", retired);
            errors++;
          end
        end
      end

      if (drop_evt.valid) drops += int'(drop_evt.amount);
    end
  end

  // Measure lane cycles per block and catch-up time
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < LANES; k++) lane_run[k] = 0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (dut.lane_active[k]) begin
          lane_run[k]++;
        end else if (lane_run[k] != 0) begin
          block_cycles_sum += lane_run[k];
          block_count++;
          if (lane_run[k] > block_max) block_max = lane_run[k];
          lane_run[k] = 0;
        end
      end
      // Measure the ring margin left at the dispatch check, ring - 16 less W - (c0 & ~15)
      if (dut.u_dispatch.d3_valid_r && !dut.u_dispatch.d3_discard_r) begin
        automatic longint ring = longint'(ring_len(int'(dut.u_dispatch.d3_nw_r)));
        automatic longint margin = ring - 16 - longint'(dut.u_dispatch.d3_word_dist_r);
        if (margin < margin_min) margin_min = margin;
      end
      // Mark a context caught up at the dispatch of any of its blocks. The context that leaves is
      // launch_ctx, because pick already holds the candidate for the next free lane.
      if (dut.u_dispatch.launch) begin
        automatic int i = index_of[dut.u_dispatch.launch_ctx];
        if (i >= 0 && !caught_up[i]) begin
          automatic
          longint
          lag = chips_done[ctx_carrier[i]] - (run_chip(
              ctx_carrier[i], dut.u_dispatch.next_chip_r[dut.u_dispatch.launch_ctx]
          ) + 16 + late_offset(
              ctx_h[i]
          ));
          if (lag <= 32) begin
            caught_up[i] = 1'b1;
            if (ctx_group[i] == 1) begin
              $display("tb_verify: context %0d caught up after %0d cycles (%0d chips)", ctx_id[i],
                       cycle - start_cycle[i],
                       (cycle - start_cycle[i]) / car_period[ctx_carrier[i]]);
              if (cycle - start_cycle[i] > catch_up_max) catch_up_max = cycle - start_cycle[i];
            end
          end
        end
      end
    end
  end

  // Last chip of a context's next block, and the cycle it became ready or -1. A paired context
  // runs the primary's block of a period, then the secondary's.
  function automatic longint block_last(int i, int ahead = 0);
    automatic int j = dispatched[i] + ahead;
    automatic int period = (ctx_paired[i] != 0) ? j / 2 : j;
    return ctx_base[i] + 16 * longint'(period) + 16 + longint'(late_offset(ctx_h[i]));
  endfunction

  function automatic longint ready_cycle(int i, int ahead);
    automatic longint last = block_last(i, ahead);
    automatic int j = dispatched[i] + ahead;
    automatic int c = ctx_carrier[i] + ((ctx_paired[i] != 0) ? j % 2 : 0);
    automatic int blocks = ctx_r[i] * ((1024 << ctx_nw[i]) / 16) * ((ctx_paired[i] != 0) ? 2 : 1);
    if (j >= blocks || last >= chips_done[c] || last >= MAX_CHIPS) begin
      return -1;
    end
    return chip_time[c][last];
  endfunction

  // A caught-up context that the dispatcher has seen for long enough and that no lane holds
  function automatic bit waits_caught_up(int i);
    automatic longint ready = ready_cycle(i, 0);
    if (!started[i] || kill_sent[i] || ready < 0 || ready_cycle(i, 1) >= 0) return 1'b0;
    return ready + SCAN_LAG <= cycle && last_dispatch[i] + BUSY_LAG <= cycle;
  endfunction

  function automatic int rr_distance(int ctx);
    return (ctx - rr_model + CONTEXTS) % CONTEXTS;
  endfunction

  // Check the round-robin order and the wait of caught-up blocks in the round-robin test
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < MAX_CASES; i++) begin
        dispatched[i] = 0;
        last_dispatch[i] = 0;
      end
      rr_model = -1;
      settled_at = -1;
      pair_settled_at = -1;
    end else if (dut.u_dispatch.launch) begin
      automatic int p = int'(dut.u_dispatch.launch_ctx);
      automatic int ip = index_of[p];
      automatic longint ready = (ip >= 0) ? ready_cycle(ip, 0) : -1;
      automatic bit caught = ready >= 0 && ready_cycle(ip, 1) < 0;
      automatic bit chained = dut.u_dispatch.chain_fire;
      automatic bit all_group0 = 1'b1;
      automatic bit restarted = ip >= 0 && ctx_kill_mode[ip] == 4 && restart_cycle >= 0;
      automatic bit all_caught = 1'b1;
      for (int i = 0; i < num_ctx; i++) begin
        if (!started[i] || !caught_up[i]) all_caught = 1'b0;
      end
      if (order_checked && settled_at < 0 && all_caught) begin
        settled_at = cycle + SETTLE;
        $display("tb_verify: cycle %0d, every context caught up, order checked from cycle %0d",
                 cycle, settled_at);
      end
      for (int i = 0; i < num_ctx; i++) begin
        if (ctx_group[i] == 0 && (!started[i] || !caught_up[i])) all_group0 = 1'b0;
      end
      if (pair_checked && pair_settled_at < 0 && all_group0) begin
        pair_settled_at = cycle + SETTLE;
        $display("tb_verify: cycle %0d, the first group caught up, waits checked from cycle %0d",
                 cycle, pair_settled_at);
      end

      // A paired block is caught up while the context has one ready block a branch at most. A
      // secondary block that follows its primary on the lane gets the bound of one more block.
      if (pair_checked && ip >= 0 && ctx_paired[ip] != 0 && ready >= 0) begin
        automatic bit pair_caught = ready_cycle(ip, 2) < 0 && ready_cycle(ip, 3) < 0;
        automatic
        bit
        measured = pair_settled_at >= 0 && cycle >= pair_settled_at && ctx_group[ip] == 0;
        if (chained) chain_total++;
        if (measured && chained && last_caught[ip]) begin
          chain_checked++;
          if (cycle - ready > chain_wait_max) chain_wait_max = cycle - ready;
          if (cycle - ready > CHAIN_WAIT_BOUND) begin
            $display("ERROR: cycle %0d, chained block of context %0d waited %0d cycles", cycle, p,
                     cycle - ready);
            errors++;
          end
        end else if (measured && !chained && pair_caught) begin
          first_checked++;
          if (cycle - ready > first_wait_max) first_wait_max = cycle - ready;
          if (cycle - ready > WAIT_BOUND) begin
            $display("ERROR: cycle %0d, caught-up block of context %0d waited %0d cycles", cycle,
                     p, cycle - ready);
            errors++;
          end
        end
        last_caught[ip] = !chained && pair_caught;
      end

      if (ip >= 0 && ready < 0 && block_last(ip) < MAX_CHIPS && !restarted) begin
        $display("ERROR: context %0d dispatched before its block %0d was ready", p, dispatched[ip]);
        errors++;
      end
      if (order_checked && settled_at >= 0 && cycle >= settled_at && ip >= 0) begin
        if (!caught) begin
          $display(
              "tb_verify: cycle %0d, context %0d dispatched with a backlog, order check restarts",
              cycle, p);
          rr_model = -1;
        end else begin
          // No context that waited long enough to be seen may lie before the pick
          if (rr_model >= 0) begin
            for (int i = 0; i < num_ctx; i++) begin
              automatic int q = ctx_id[i];
              if (i != ip && waits_caught_up(i) && rr_distance(q) < rr_distance(p)) begin
                $display(
                    "ERROR: cycle %0d, context %0d dispatched from pointer %0d ahead of context %0d, caught up and ready since cycle %0d",
                    cycle, p, rr_model, q, ready_cycle(i, 0));
                errors++;
              end
            end
            rr_checked++;
          end
          rr_model = (p + 1) % CONTEXTS;
          if (cycle - ready > wait_max) wait_max = cycle - ready;
          if (cycle - ready > WAIT_BOUND) begin
            $display("ERROR: cycle %0d, caught-up block of context %0d waited %0d cycles", cycle,
                     p, cycle - ready);
            errors++;
          end
        end
      end
      // On idle lanes a block that became ready after its context started goes out at once
      if (test_id == IDLE_TEST && ip >= 0 && ready > start_cycle[ip]) begin
        idle_checked++;
        if (cycle - ready > idle_wait_max) idle_wait_max = cycle - ready;
        if (cycle - ready > IDLE_BOUND) begin
          $display("ERROR: cycle %0d, block of context %0d waited %0d cycles on idle lanes", cycle,
                   p, cycle - ready);
          errors++;
        end
      end
      // Measure the wait of every dispatched block from the write of its last chip
      if (ip >= 0 && ready >= 0) begin
        if (cycle - ready > ready_wait_max) ready_wait_max = cycle - ready;
        if (caught && cycle - ready > caught_wait_max) caught_wait_max = cycle - ready;
      end
      if (ip >= 0) begin
        dispatched[ip]++;
        last_dispatch[ip] = cycle;
      end
    end
  end

  // Check that a granted read never needs a chip before the carrier's pin
  always @(posedge clk) begin
    if (rst_n && vgnt && !(restart_cycle >= 0 && vreq.carrier == '0)) begin
      automatic int c = int'(vreq.carrier);
      automatic longint len = longint'(ring_len(car_nw[c]));
      automatic longint newest = chips_done[c] - 1;
      automatic longint start = newest - ((newest - longint'(vreq.word) * 16) % len + len) % len;
      if (!pin[c].valid || run_chip(c, pin[c].chip) > start + 15) begin
        $display("ERROR: carrier %0d pin %0d valid %0d later than read word at chip %0d", c,
                 run_chip(c, pin[c].chip), pin[c].valid, start);
        errors++;
      end
    end
  end

  // End the test
  always @(posedge clk) begin
    automatic bit done = rst_n && cycle > 100 && (test_id != 7 || cycle > RESET_AT + 10);
    automatic longint limit = 0;
    for (int c = 0; c < num_carriers; c++) begin
      if (chips_done[c] < car_length[c]) done = 0;
      if (epoch + longint'(car_start[c]) + car_length[c] * car_period[c] > limit) begin
        limit = epoch + longint'(car_start[c]) + car_length[c] * car_period[c];
      end
    end
    for (int i = 0; i < num_ctx; i++) begin
      if (started[i] && kill_sent[i] && !retired_seen[i]) done = 0;
    end
    if (done) begin
      repeat (4000) @(posedge clk);
      finish_test();
    end
    if (cycle > limit + 200000) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      errors++;
      finish_test();
    end
  end

  // Check the wait and margin bounds of contexts created at the latest lag
  task automatic check_worst_lag();
    automatic longint nw = longint'(1024 << car_nw[0]);
    automatic longint period = longint'(car_period[0]);
    automatic longint delta = (2 * nw + 25 + period - 1) / period;
    automatic longint created_wait = (nw + 79 + delta) * period;
    automatic longint wait_bound = (nw + 95 + delta) * period;
    automatic longint margin_bound = nw - 143 - delta;
    $display(
        "tb_verify: creation lag %0d chips, longest wait %0d cycles (%0d chips), bound %0d cycles, least margin %0d chips, bound %0d",
        nw + 96 + delta, ready_wait_max, ready_wait_max / period, wait_bound, margin_min,
        margin_bound);

    // A wait short of the first block's wait at creation means the contexts were not late
    if (ready_wait_max < created_wait - period) begin
      $display("ERROR: longest wait %0d cycles, the first block of hypothesis 0 waits %0d",
               ready_wait_max, created_wait);
      errors++;
    end
    if (ready_wait_max > wait_bound) begin
      $display("ERROR: longest wait %0d cycles past the bound of %0d", ready_wait_max, wait_bound);
      errors++;
    end
    if (margin_min < margin_bound) begin
      $display("ERROR: least ring margin %0d chips below the bound of %0d", margin_min,
               margin_bound);
      errors++;
    end
  endtask

  task automatic finish_test();
    for (int i = 0; i < num_ctx; i++) begin
      automatic int want = words_expected(i);
      automatic longint need = word_last_chip(i, want);
      if (!started[i]) begin
        $display("ERROR: context %0d never started", ctx_id[i]);
        errors++;
      end else if (need >= car_length[ctx_carrier[i]]) begin
        unfinished++;
      end else begin
        if (ctx_kill_mode[i] == 4) begin
          if (retire_count[i] != 1 || words_seen[i] != 0) begin
            $display("ERROR: context %0d of the restarted carrier saw %0d words and %0d retires",
                     ctx_id[i], words_seen[i], retire_count[i]);
            errors++;
          end
        end else if (ctx_kill_mode[i] == 3) begin
          if (retire_count[i] != 1) begin
            $display("ERROR: context %0d killed at random saw %0d retires", ctx_id[i],
                     retire_count[i]);
            errors++;
          end
        end else if (ctx_kill_mode[i] == 1) begin
          if (words_seen[i] != 1 || retire_count[i] != 1) begin
            $display("ERROR: killed context %0d saw %0d words and %0d retires", ctx_id[i],
                     words_seen[i], retire_count[i]);
            errors++;
          end
        end else if (words_seen[i] != want || retire_count[i] != 1) begin
          $display("ERROR: context %0d saw %0d of %0d words and %0d retires", ctx_id[i],
                   words_seen[i], want, retire_count[i]);
          errors++;
        end
      end
    end
    if (test_id == 6) begin
      if (drops < 12 || drops > 64 || late_drops == 0) begin
        $display(
            "ERROR: %0d dropped blocks (%0d found at the fetch), expected 12 to 64 and one or more at the fetch",
            drops, late_drops);
        errors++;
      end
    end else if (drops != 0) begin
      $display("ERROR: %0d dropped blocks", drops);
      errors++;
    end
    $display(
        "tb_verify: %0d words, %0d retires, %0d dropped blocks (%0d at the fetch), %0d contexts cut by the end",
        words_total, retires, drops, late_drops, unfinished);
    $display("tb_verify: lane cycles per block: mean %0d.%02d, max %0d over %0d blocks",
             block_cycles_sum / block_count, (block_cycles_sum * 100 / block_count) % 100,
             block_max, block_count);
    for (int g = 0; g < 2; g++) begin
      if (latency_count[g] != 0) begin
        $display(
            "tb_verify: group %0d latency from last sample to word statistic: mean %0d, max %0d cycles",
            g, latency_sum[g] / latency_count[g], latency_max[g]);
      end
    end
    if (catch_up_max != 0) $display("tb_verify: longest catch-up %0d cycles", catch_up_max);
    $display(
        "tb_verify: longest wait of a ready block %0d cycles, %0d with one ready block, least ring margin at dispatch %0d chips",
        ready_wait_max, caught_wait_max, margin_min);
    if (test_id == WORST_LAG_TEST) check_worst_lag();
    if (test_id == IDLE_TEST) begin
      $display(
          "tb_verify: %0d blocks dispatched from idle lanes, longest wait %0d cycles (bound %0d)",
          idle_checked, idle_wait_max, IDLE_BOUND);
      if (idle_checked < 1000) begin
        $display("ERROR: only %0d blocks dispatched from idle lanes", idle_checked);
        errors++;
      end
    end
    if (pair_checked) begin
      $display(
          "tb_verify: %0d caught-up paired blocks from a pick, longest wait %0d cycles (bound %0d)",
          first_checked, first_wait_max, WAIT_BOUND);
      $display(
          "tb_verify: %0d of %0d chained secondary blocks measured, longest wait %0d cycles (bound %0d)",
          chain_checked, chain_total, chain_wait_max, CHAIN_WAIT_BOUND);
      if (first_checked < 100 || chain_checked < 100) begin
        $display("ERROR: only %0d picked and %0d chained caught-up blocks checked", first_checked,
                 chain_checked);
        errors++;
      end
      if (catch_up_max == 0) begin
        $display("ERROR: the late contexts never caught up");
        errors++;
      end
    end
    if (order_checked) begin
      $display(
          "tb_verify: %0d caught-up dispatches checked for order, longest wait %0d cycles (bound %0d)",
          rr_checked, wait_max, WAIT_BOUND);
      if (rr_checked < 100) begin
        $display("ERROR: only %0d caught-up dispatches checked", rr_checked);
        errors++;
      end
    end
    if (errors == 0 && tbv_mismatches() == 0) begin
      $display("tb_verify: test %0d PASSED", test_id);
      $finish;
    end else begin
      $display("tb_verify: test %0d FAILED with %0d errors", test_id, errors);
      $fatal(1, "tb_verify failed");
    end
  endtask

endmodule
