// Multi-dwell controller testbench

module tb_controller;

  import nd_pkg::*;
  import nd_verify_pkg::*;
  import nd_controller_pkg::*;

  // Reference model
  import "DPI-C" function int ctrl_model_choose(
    input bit [NUM_CTX-1:0] live,
    input bit [NUM_CTX-1:0] paired,
    input bit [NUM_CTX-1:0] displaceable,
    input bit paired_cand,
    output bit [NUM_CTX-1:0] displaced
  );
  import "DPI-C" function int ctrl_model_weight(
    input bit [NUM_CTX-1:0] live,
    input bit [NUM_CTX-1:0] paired
  );

  localparam int NCTX = NUM_CTX;
  localparam int NTOMB = NUM_TOMBS;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam logic [STAT_W-1:0] TH_CPRE = 32'd1000;
  localparam logic [STAT_W-1:0] TH_CUW = 32'd2000;
  localparam logic [STAT_W-1:0] TH_VER = 32'd700;
  localparam logic [STAT_W-1:0] NOISE = 32'd123;
  localparam logic [FRAC_W-1:0] SIDELOBE = 8'h80;

  // Half-chip reach of the near-far check, and the bound on the live level's latency
  localparam int SPAN = 192;
  localparam int LIVE_BOUND = 256;

  // The controller picks a free context two cycles before it accepts a candidate
  localparam int FREE_DELAY = 3;

  // Stimulus records
  typedef struct {
    int carrier;
    int sig;
    int h;
    int slot;
    longint start_chip;
    longint send_chip;
    int race_ctx;
    int race_word;
    bit direct;
    string pattern;
    int strength;
    int retire_delay;
    bit late_word;
  } cand_req_t;

  typedef struct {
    string pattern;
    int strength;
    int retire_delay;
    bit late_word;
  } script_t;

  // Model context
  typedef struct {
    bit busy;
    bit live;
    bit paired;
    bit killed;
    bit retired;
    bit report_wait;
    longint free_at;
    int carrier;
    int sig;
    int h;
    int slot;
    int pos;
    int r;
    int nmd;
    int nw;
    int m;
    longint created_chip;
    longint created_cycle;
    longint bound;
    int pw;
    int md;
    bit has_word;
    longint last_cpre;
    longint last_scaled;
    longint cpre_level;
    longint cuw_level;
    longint level;
    longint far_scaled;
    longint acc_e;
    longint acc_o;
    longint acc_l;
    longint acc_re;
    longint acc_im;
    ending_e kind;
    reason_e reason;
  } mctx_t;

  typedef struct {
    bit valid;
    int carrier;
    int sig;
    int pos;
    int nw;
    longint expiry;
    longint cap;
  } mtomb_t;

  // Engine context
  typedef struct {
    bit active;
    bit killed;
    int carrier;
    int sig;
    int h;
    int r;
    int nw;
    longint base_chip;
    int next_word;
    longint retire_at;
    int latency;
    script_t script;
    bit late_sent;
  } ectx_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test_name;

  // DUT ports
  carrier_cfg_t cfg[NUM_CARRIERS];
  global_cfg_t glb;
  logic restart[NUM_CARRIERS];
  cand_t cand;
  logic cand_ready;
  thr_t thr[NUM_CARRIERS];
  wr_pos_t wr_pos[NUM_CARRIERS];
  own_hit_t own_hit;
  own_t own[NCTX+NTOMB];
  ctx_init_t ctx_init;
  logic ctx_init_valid;
  logic kill_valid;
  logic [CTX_W-1:0] kill_ctx;
  word_stat_t word;
  logic word_valid;
  logic word_ready;
  logic retired_valid;
  logic [CTX_W-1:0] retired_ctx;
  ending_t ending;
  logic ending_valid;
  logic ending_ready;
  evt_t evt_pti;
  evt_t evt_mdp;
  evt_t evt_reject;
  evt_t evt_drop_cand;
  logic [STAT_W-1:0] live_cpre[NUM_CARRIERS];

  nd_controller u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_glb           (glb),
      .i_restart       (restart),
      .i_cand          (cand),
      .o_cand_ready    (cand_ready),
      .i_thr           (thr),
      .i_wr_pos        (wr_pos),
      .i_own_hit       (own_hit),
      .o_live_cpre     (live_cpre),
      .o_own           (own),
      .o_ctx_init      (ctx_init),
      .o_ctx_init_valid(ctx_init_valid),
      .o_ctx_kill_valid(kill_valid),
      .o_ctx_kill      (kill_ctx),
      .i_word          (word),
      .i_word_valid    (word_valid),
      .o_word_ready    (word_ready),
      .i_retired_valid (retired_valid),
      .i_retired       (retired_ctx),
      .o_ending        (ending),
      .o_ending_valid  (ending_valid),
      .i_ending_ready  (ending_ready),
      .o_evt_pti       (evt_pti),
      .o_evt_mdp       (evt_mdp),
      .o_evt_reject    (evt_reject),
      .o_evt_drop_cand (evt_drop_cand)
  );

  // Testbench state
  longint chip[NUM_CARRIERS];
  bit stopped[NUM_CARRIERS];
  mctx_t m[NCTX];
  mctx_t m_empty;
  ectx_t e_empty;
  mtomb_t mt[$];
  ectx_t e[NCTX];
  cand_req_t cand_q[$];
  script_t scripts[string];
  cand_req_t cand_cur;
  bit cand_busy;
  bit cand_restart;
  word_stat_t word_q[$];
  word_stat_t decide_q[$];
  int retire_q[$];
  int restart_req[$];
  carrier_cfg_t restart_cfg[$];
  int word_restart_carrier = -1;
  int word_restart_offset = 0;
  int word_restart_wait = -1;
  bit word_restart_ending;
  int word_restart_tombs;
  int exp_init_ctx[$];
  cand_req_t exp_init_req[$];
  int exp_drops = 0;
  int seen_drops = 0;
  int cnt_pti = 0;
  int cnt_mdp = 0;
  int cnt_reject = 0;
  int exp_pti = 0;
  int exp_mdp = 0;
  int exp_reject = 0;
  int reports = 0;
  int reasons[2**$bits(reason_e)];
  int suppressed = 0;
  int allocated = 0;
  int started = 0;
  int late_words = 0;
  int turned = 0;
  int displaced_q[$];
  int alloc_rows[$];
  bit strict_rows = 1'b0;
  int weight_max = 0;
  int exp_ends[NUM_CARRIERS];
  int seen_ends[NUM_CARRIERS];
  int ready_percent = 100;
  int ready_seed = 7;
  int rand_seed = 1;
  int sig_latency[int];
  ending_t last_ending;
  longint live_expected[NUM_CARRIERS];
  longint live_changed[NUM_CARRIERS];
  bit live_pending[NUM_CARRIERS];
  int live_latency_max = 0;
  int live_latency_count = 0;

  // Helpers
  function automatic int nw_of(int carrier);
    return int'(nw_chips(cfg[carrier].nw));
  endfunction

  function automatic int rnd(int range);
    rand_seed = rand_seed * 1103515245 + 12345;
    return int'((unsigned'(rand_seed) >> 8) % unsigned'(range));
  endfunction

  function automatic bit near(int a, int b, int nw);
    int d;
    d = (a - b) & (2 * nw - 1);
    return d <= 2 || d >= 2 * nw - 2;
  endfunction

  // Circular distance within the near-far reach
  function automatic bit within_span(int a, int b, int nw);
    int d;
    d = (a - b) & (2 * nw - 1);
    return d <= SPAN || d >= 2 * nw - SPAN;
  endfunction

  function automatic longint far_scale(int carrier, longint level);
    return (longint'(cfg[carrier].nearfar) * level) >> 12;
  endfunction

  function automatic string key_of(int carrier, int sig, int h, longint base);
    return $sformatf("%0d/%0d/%0d/%0d", carrier, sig, h, base);
  endfunction

  function automatic longint sat_u(longint x);
    return (x > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : x;
  endfunction

  // Add to the 36-bit on-time sum, which the specification bounds so that it never wraps
  function automatic longint add_dp(longint acc, longint x);
    longint sum;
    sum = acc + x;
    if (sum >= 64'sd34359738368 || sum < -64'sd34359738368) begin
      $display("[%0d] ERROR the on-time sum %0d leaves 36 bits", cycle, sum);
      errors++;
    end
    return sum;
  endfunction

  function automatic longint max3(longint a, longint b, longint c);
    longint x;
    x = (a > b) ? a : b;
    return (c > x) ? c : x;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
  endtask

  // Build the word statistic of one pattern letter
  function automatic word_stat_t make_word(int ctx, int w, byte code, int strength);
    word_stat_t s;
    int low;
    low = 150 + rnd(200);
    s = '0;
    s.ctx = CTX_W'(ctx);
    s.word = R_W'(w);
    s.t_early = STAT_W'(low + rnd(100));
    s.t_ontime = STAT_W'(low + rnd(100));
    s.t_late = STAT_W'(low + rnd(100));
    s.u_early = STAT_W'(low + rnd(100));
    s.u_ontime = STAT_W'(low + rnd(100));
    s.u_late = STAT_W'(low + rnd(100));
    if (code == "P") begin
      s.t_early  = STAT_W'(strength / 2 + rnd(100));
      s.t_ontime = STAT_W'(strength + rnd(100));
      s.t_late   = STAT_W'(strength / 3 + rnd(100));
    end else if (code == "L") begin
      s.t_early  = STAT_W'(strength + rnd(100));
      s.t_ontime = STAT_W'(strength / 2 + rnd(100));
    end else if (code == "C") begin
      s.u_early  = STAT_W'(2500 + rnd(100));
      s.u_ontime = STAT_W'(5000 + rnd(100));
      s.u_late   = STAT_W'(1900 + rnd(100));
    end else if (code == "S" || code == "F") begin
      s.t_ontime = 32'hF000_0000;
      s.t_early  = 32'hF000_0000;
    end else if (code == "X") begin
      s.u_ontime = 32'hF000_0000;
    end else if (code == "B") begin
      s.t_ontime = STAT_W'(1500 + rnd(100));
      s.u_ontime = STAT_W'(5000 + rnd(100));
    end else if (code == "U") begin
      s.t_ontime = STAT_W'(8000 + rnd(100));
      s.u_ontime = STAT_W'(5000 + rnd(100));
    end else if (code == "E") begin
      s.t_ontime = 32'd6000;
      s.u_ontime = 32'd6000;
    end
    s.s_re  = DPDI_W'(rnd(1 << 28) - (1 << 27));
    s.s_im  = DPDI_W'(rnd(1 << 28) - (1 << 27));
    s.su_re = DPDI_W'(rnd(1 << 28) - (1 << 27));
    s.su_im = DPDI_W'(rnd(1 << 28) - (1 << 27));
    if (code == "S") begin
      s.s_re = 32'sh7000_0000;
      s.s_im = -32'sh7000_0000;
    end else if (code == "F") begin
      s.s_re = 32'sh8000_0000;
      s.s_im = 32'sh7fff_ffff;
    end else if (code == "X") begin
      s.su_re = 32'sh8000_0000;
      s.su_im = 32'sh7fff_ffff;
    end
    return s;
  endfunction

  // Model: is a position owned by a live context or a tombstone
  function automatic int model_owner(int carrier, int sig, int pos);
    int nw;
    nw = nw_of(carrier);
    for (int i = 0; i < NCTX; i++) begin
      if (m[i].live && m[i].carrier == carrier && m[i].sig == sig && near(m[i].pos, pos, nw)) begin
        return i;
      end
    end
    foreach (mt[i]) begin
      if (mt[i].valid && mt[i].carrier == carrier && mt[i].sig == sig && near(
              mt[i].pos, pos, nw
          ) && chip[carrier] <= mt[i].expiry) begin
        return NCTX + i;
      end
    end
    return -1;
  endfunction

  // Model: end a context
  task automatic model_end(int ctx, ending_e kind, reason_e reason);
    m[ctx].live = 1'b0;
    m[ctx].kind = kind;
    m[ctx].reason = reason;
    m[ctx].report_wait = kind != END_REJECT;
    exp_ends[m[ctx].carrier]++;
    if (kind == END_PTI) exp_pti++;
    else if (kind == END_MDP) exp_mdp++;
    else exp_reject++;
    if (kind != END_REJECT) begin
      mtomb_t t;
      int held;

      // Replace the earliest placed tombstone when every entry holds a live one
      held = 0;
      foreach (mt[i]) begin
        if (mt[i].valid && chip[mt[i].carrier] <= mt[i].expiry) held++;
      end
      if (held >= NTOMB) begin
        foreach (mt[i]) begin
          if (mt[i].valid && chip[mt[i].carrier] <= mt[i].expiry) begin
            $display("[%0d] model: tombstone %0d/%0d/%0d replaced", cycle, mt[i].carrier,
                     mt[i].sig, mt[i].pos);
            mt[i].valid = 1'b0;
            break;
          end
        end
      end
      t.valid = 1'b1;
      t.carrier = m[ctx].carrier;
      t.sig = m[ctx].sig;
      t.pos = m[ctx].pos;
      t.nw = m[ctx].nw;
      t.expiry = chip[m[ctx].carrier] + 2 * m[ctx].nw;
      t.cap = m[ctx].created_chip + (m[ctx].r + 1) * m[ctx].nw;
      mt.push_back(t);
    end
    $display("[%0d] model: context %0d ends %s %s (pw %0d md %0d)", cycle, ctx, kind.name(),
             reason.name(), m[ctx].pw, m[ctx].md);
  endtask

  // Model: a live context that has missed a word and never passed one
  function automatic bit model_displaceable(int c);
    return m[c].live && m[c].has_word && m[c].pw == 1 && m[c].md >= 1;
  endfunction

  // Model: a candidate of a paired primary weighs two
  function automatic bit model_paired(int carrier);
    return cfg[carrier].pair && carrier % 2 == 0;
  endfunction

  // Model: the context flags that the allocation by weight reads
  function automatic void model_flags(output bit [NCTX-1:0] live, output bit [NCTX-1:0] paired,
                                      output bit [NCTX-1:0] displaceable);
    for (int i = 0; i < NCTX; i++) begin
      live[i] = m[i].live;
      paired[i] = m[i].paired;
      displaceable[i] = model_displaceable(i);
    end
  endfunction

  function automatic int model_weight();
    bit [NCTX-1:0] live;
    bit [NCTX-1:0] paired;
    bit [NCTX-1:0] displaceable;
    model_flags(live, paired, displaceable);
    return ctrl_model_weight(live, paired);
  endfunction

  // Model: allocate or drop an accepted candidate
  task automatic model_candidate(cand_req_t req);
    int owner;
    int ctx;
    int model_ctx;
    if (cand_restart) begin
      $display("[%0d] model: candidate %0d/%0d/%0d dropped, its carrier restarted", cycle,
               req.carrier, req.sig, req.h);
      exp_drops++;
      return;
    end
    owner =
        model_owner(req.carrier, req.sig, (2 * req.start_chip + req.h) % (2 * nw_of(req.carrier)));
    if (owner >= 0) begin
      $display("[%0d] model: candidate %0d/%0d/%0d owned by %0d, no context", cycle, req.carrier,
               req.sig, req.h, owner);
      suppressed++;
      return;
    end
    // Ask the reference model for the outcome, with the displacements already made
    begin
      bit [NCTX-1:0] live;
      bit [NCTX-1:0] paired;
      bit [NCTX-1:0] displaceable;
      bit [NCTX-1:0] displaced;
      int weight;
      model_flags(live, paired, displaceable);
      weight = ctrl_model_weight(live, paired);
      model_ctx =
          ctrl_model_choose(live, paired, displaceable, model_paired(req.carrier), displaced);
      if (model_ctx >= 0 && displaced != '0) begin
        fail($sformatf(
             "candidate %0d/%0d/%0d taken at weight %0d, the model displaces %h first",
             req.carrier,
             req.sig,
             req.h,
             weight,
             displaced
             ));
      end
      if (model_ctx < 0) begin
        $display("[%0d] model: candidate %0d/%0d/%0d (weight %0d) dropped at live weight %0d",
                 cycle, req.carrier, req.sig, req.h, model_paired(req.carrier) ? 2 : 1, weight);
        exp_drops++;
        return;
      end
    end
    ctx = -1;
    for (int i = 0; i < NCTX; i++) begin
      if (!m[i].busy || (m[i].free_at != 0 && m[i].free_at <= cycle)) begin
        ctx = i;
        break;
      end
    end
    if (ctx < 0) begin
      fail($sformatf(
           "candidate %0d/%0d/%0d fits, but no context is free", req.carrier, req.sig, req.h));
      exp_drops++;
      return;
    end
    if (strict_rows && ctx != model_ctx) begin
      fail($sformatf(
           "candidate %0d/%0d/%0d takes context %0d, the model takes %0d",
           req.carrier,
           req.sig,
           req.h,
           ctx,
           model_ctx
           ));
    end
    m[ctx] = m_empty;
    m[ctx].busy = 1'b1;
    m[ctx].live = 1'b1;
    m[ctx].paired = model_paired(req.carrier);
    m[ctx].carrier = req.carrier;
    m[ctx].sig = req.sig;
    m[ctx].h = req.h;
    m[ctx].slot = req.slot;
    m[ctx].pos = int'((2 * req.start_chip + req.h) % (2 * nw_of(req.carrier)));
    m[ctx].r = int'(cfg[req.carrier].r);
    m[ctx].nmd = int'(cfg[req.carrier].nmd);
    m[ctx].nw = nw_of(req.carrier);
    m[ctx].m = int'(cfg[req.carrier].m);
    m[ctx].created_chip = chip[req.carrier];
    m[ctx].created_cycle = cycle + 3;
    m[ctx].bound = longint'(m[ctx].r + 1) * m[ctx].nw *
        longint'(cycles_per_chip(glb.capacity, cfg[req.carrier].rate));
    m[ctx].pw = 1;
    m[ctx].level = req.strength;
    m[ctx].far_scaled = far_scale(req.carrier, req.strength);
    exp_init_ctx.push_back(ctx);
    exp_init_req.push_back(req);
    scripts[key_of(req.carrier, req.sig, req.h, req.start_chip+nw_of(req.carrier))] = '{
        req.pattern, req.strength, req.retire_delay, req.late_word};
  endtask

  // Model: apply the dwell rules to one word
  task automatic model_word(word_stat_t s);
    int c;
    int w;
    longint cpre;
    longint cuw;
    longint scaled_x;
    longint level_before;
    bit far_self;
    bit pti;
    bit running;
    int far_q[$];
    c = int'(s.ctx);
    w = int'(s.word);
    if (!m[c].live) begin
      $display("[%0d] model: word %0d of ended context %0d is discarded", cycle, w, c);
      late_words++;
      return;
    end
    cpre = max3(s.t_early, s.t_ontime, s.t_late);
    cuw = max3(s.u_early, s.u_ontime, s.u_late);
    m[c].cuw_level = cuw;
    m[c].last_cpre = cpre;
    scaled_x = (longint'(glb.sidelobe) * cpre) >> 8;
    m[c].last_scaled = scaled_x;
    m[c].has_word = 1'b1;
    level_before = m[c].level;
    if (cpre > longint'(thr[m[c].carrier].ver)) begin
      m[c].level = cpre;
      m[c].far_scaled = far_scale(m[c].carrier, cpre);
    end

    // Find a PTI ending, or a running reject on a last word that passes Th_Cpre
    pti = cuw > TH_CUW && cuw > cpre;
    running = !pti && w == m[c].r && cpre > longint'(thr[m[c].carrier].cpre);

    // Turn a PTI or MDP ending into a near-far reject on the level before this word
    if (!running && (pti || w == m[c].r)) begin
      for (int j = 0; j < NCTX; j++) begin
        if (j != c && m[j].live && m[j].carrier == m[c].carrier && within_span(
                m[j].pos, m[c].pos, m[c].nw
            ) && level_before < m[j].far_scaled) begin
          turned++;
          model_end(c, END_REJECT, REASON_NEARFAR);
          return;
        end
      end
    end
    if (pti) begin
      m[c].acc_e  = sat_u(m[c].acc_e + s.u_early);
      m[c].acc_o  = sat_u(m[c].acc_o + s.u_ontime);
      m[c].acc_l  = sat_u(m[c].acc_l + s.u_late);
      m[c].acc_re = add_dp(m[c].acc_re, longint'(s.su_re));
      m[c].acc_im = add_dp(m[c].acc_im, longint'(s.su_im));
      model_end(c, END_PTI, REASON_NONE);
    end else if (running) begin
      model_end(c, END_REJECT, REASON_RUNNING);
    end else if (w == m[c].r) begin
      model_end(c, END_MDP, REASON_NONE);
    end else if (cpre > longint'(thr[m[c].carrier].ver)) begin
      m[c].pw++;
      m[c].cpre_level = cpre;
      m[c].acc_e = sat_u(m[c].acc_e + s.t_early);
      m[c].acc_o = sat_u(m[c].acc_o + s.t_ontime);
      m[c].acc_l = sat_u(m[c].acc_l + s.t_late);
      m[c].acc_re = add_dp(m[c].acc_re, longint'(s.s_re));
      m[c].acc_im = add_dp(m[c].acc_im, longint'(s.s_im));
    end else begin
      m[c].md++;
      if (m[c].md > m[c].nmd) model_end(c, END_REJECT, REASON_MISSED);
    end
    if (!m[c].live) return;

    // Resolve converging contexts, each scaled at its own latest word end
    for (int j = 0; j < NCTX; j++) begin
      if (j != c && m[j].live && m[j].has_word && m[j].carrier == m[c].carrier &&
          m[j].sig != m[c].sig && near(
              m[j].pos, m[c].pos, m[c].nw
          ) && cpre < m[j].last_scaled) begin
        model_end(c, END_REJECT, REASON_DUPLICATE);
        return;
      end
    end
    for (int j = 0; j < NCTX; j++) begin
      if (j != c && m[j].live && m[j].has_word && m[j].carrier == m[c].carrier &&
          m[j].sig != m[c].sig && near(
              m[j].pos, m[c].pos, m[c].nw
          ) && m[j].last_cpre < scaled_x) begin
        model_end(j, END_REJECT, REASON_DUPLICATE);
      end
    end

    // Resolve near-far pairs among the contexts left live, first-word ones included
    far_self = 1'b0;
    for (int j = 0; j < NCTX; j++) begin
      if (j != c && m[j].live && m[j].carrier == m[c].carrier && within_span(
              m[j].pos, m[c].pos, m[c].nw
          )) begin
        if (m[c].level < m[j].far_scaled) far_self = 1'b1;
        if (m[j].level < m[c].far_scaled) far_q.push_back(j);
      end
    end
    foreach (far_q[k]) model_end(far_q[k], END_REJECT, REASON_NEARFAR);
    if (far_self) model_end(c, END_REJECT, REASON_NEARFAR);
  endtask

  // Check the largest live level of each carrier, which must follow the model within the bound
  task automatic check_live_cpre();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      longint expected;
      expected = 0;
      for (int i = 0; i < NCTX; i++) begin
        if (m[i].live && m[i].carrier == c && m[i].level > expected) expected = m[i].level;
      end
      if (expected != live_expected[c]) begin
        live_expected[c] = expected;
        live_changed[c]  = cycle;
        live_pending[c]  = 1'b1;
      end
      if (live_pending[c] && longint'(live_cpre[c]) == expected) begin
        int latency;
        latency = int'(cycle - live_changed[c]);
        live_pending[c] = 1'b0;
        live_latency_count++;
        if (latency > live_latency_max) live_latency_max = latency;
      end
      if (live_pending[c] && cycle - live_changed[c] > LIVE_BOUND) begin
        fail($sformatf(
             "carrier %0d live level %0d, expected %0d since cycle %0d",
             c,
             live_cpre[c],
             expected,
             live_changed[c]
             ));
        live_pending[c] = 1'b0;
      end
    end
  endtask

  // Model: note that a context may be freed
  task automatic model_try_free(int c, int delay);
    if (m[c].busy && !m[c].live && m[c].killed && m[c].retired && !m[c].report_wait &&
        m[c].free_at == 0) begin
      m[c].free_at = cycle + delay;
    end
  endtask

  // Check one ending handed to the estimator
  task automatic check_ending(ending_t x);
    int c;
    c = int'(x.ctx);
    reports++;
    last_ending = x;
    $display("[%0d] estimator: context %0d %s pw %0d md %0d cpre %0d cuw %0d pair %0d", cycle, c,
             x.ending.name(), x.pw, x.md, x.cpre, x.cuw, x.pair);
    if (!m[c].report_wait || m[c].live) begin
      fail($sformatf("ending of context %0d not expected", c));
      return;
    end
    if (x.ending != m[c].kind || int'(x.carrier) != m[c].carrier || int'(x.sig) != m[c].sig ||
        int'(x.h) != m[c].h || int'(x.slot_num) != m[c].slot || int'(x.pos) != m[c].pos ||
        int'(x.pw) != m[c].pw || int'(x.md) != m[c].md || longint'(x.cpre) != m[c].cpre_level ||
        longint'(x.cuw) != m[c].cuw_level || x.noise != NOISE || int'(x.m) != m[c].m ||
        longint'(x.acc_early) != m[c].acc_e || longint'(x.acc_ontime) != m[c].acc_o ||
        longint'(x.acc_late) != m[c].acc_l || longint'(x.acc_dp_re) != m[c].acc_re ||
        longint'(x.acc_dp_im) != m[c].acc_im || x.pair != m[c].paired) begin
      fail($sformatf(
           {
             "context %0d ending %s pw %0d md %0d cpre %0d cuw %0d acc %0d/%0d/%0d %0d/%0d, ",
             "expected %s pw %0d md %0d cpre %0d cuw %0d acc %0d/%0d/%0d %0d/%0d"
           },
           c,
           x.ending.name(),
           x.pw,
           x.md,
           x.cpre,
           x.cuw,
           x.acc_early,
           x.acc_ontime,
           x.acc_late,
           x.acc_dp_re,
           x.acc_dp_im,
           m[c].kind.name(),
           m[c].pw,
           m[c].md,
           m[c].cpre_level,
           m[c].cuw_level,
           m[c].acc_e,
           m[c].acc_o,
           m[c].acc_l,
           m[c].acc_re,
           m[c].acc_im
           ));
    end
    m[c].report_wait = 1'b0;
    model_try_free(c, FREE_DELAY);
  endtask

  // Check one kill against the model
  task automatic check_kill(int c);
    reason_e reason;
    reason = u_dut.u_state.end_reason_r[c];
    if (m[c].live && reason == REASON_TIMEOUT) begin
      longint age;
      age = cycle - m[c].created_cycle;
      $display("[%0d] dut: context %0d timed out at age %0d of bound %0d", cycle, c, age,
               m[c].bound);
      if (age < m[c].bound - 72 || age > m[c].bound + 4) begin
        fail($sformatf("timeout of context %0d at age %0d, bound %0d", c, age, m[c].bound));
      end
      model_end(c, END_REJECT, REASON_TIMEOUT);
    end
    if (m[c].live || !m[c].busy || m[c].killed) begin
      fail($sformatf(
           "kill of context %0d not expected (live %0d busy %0d killed %0d)",
           c,
           m[c].live,
           m[c].busy,
           m[c].killed
           ));
      return;
    end
    if (reason != m[c].reason) begin
      fail($sformatf("context %0d ended for %s, expected %s", c, reason.name(), m[c].reason.name()
           ));
    end
    reasons[int'(reason)]++;
    m[c].killed = 1'b1;
  endtask

  // Clock and watchdog
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[%0d] ERROR watchdog expired in %s", cycle, test_name);
      $fatal(1, "tb_controller: watchdog");
    end
  end

  // Observe handshakes at the clock edge, drive inputs between edges
  always @(posedge clk) begin
    if (rst_n) begin
      tb_observe();
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      tb_drive();
    end
  end

  // Check a displacement against the reference model when the controller makes it
  task automatic check_displace();
    bit [NCTX-1:0] hit;
    bit [NCTX-1:0] live;
    bit [NCTX-1:0] paired;
    bit [NCTX-1:0] displaceable;
    bit [NCTX-1:0] expected;
    int model_ctx;
    hit = u_dut.displace_hit;
    if (hit == '0) return;
    model_flags(live, paired, displaceable);
    model_ctx =
        ctrl_model_choose(live, paired, displaceable, model_paired(cand_cur.carrier), expected);
    $display("[%0d] dut: contexts %h displaced at live weight %0d for a candidate of weight %0d",
             cycle, hit, ctrl_model_weight(live, paired), model_paired(cand_cur.carrier) ? 2 : 1);
    if (!cand_busy || model_ctx < 0 || hit != expected) begin
      fail($sformatf(
           "contexts %h displaced, the model displaces %h and gives context %0d (candidate %0d)",
           hit,
           expected,
           model_ctx,
           cand_busy
           ));
    end

    // Leave a context whose carrier restarts in this cycle to the restart
    for (int c = 0; c < NCTX; c++) begin
      if (hit[c] && m[c].live && !restart[m[c].carrier]) begin
        $display("[%0d] dut: context %0d displaced (pw %0d md %0d paired %0d)", cycle, c, m[c].pw,
                 m[c].md, m[c].paired);
        model_end(c, END_REJECT, REASON_DISPLACED);
        displaced_q.push_back(c);
      end
    end
  endtask

  task automatic tb_observe();
    // Candidate of a restarting carrier
    if (cand_busy && restart[cand_cur.carrier]) begin
      cand_restart = 1'b1;
    end

    // Displacement
    check_displace();

    // Candidate taken
    if (cand.valid && cand_ready) begin
      model_candidate(cand_cur);
      cand_busy = 1'b0;
    end

    // Word decided. The model takes each word in the cycle its end takes effect, and leaves a
    // word of a context whose carrier restarts in that cycle to the restart.
    if (u_dut.u_word.word_valid_r[4]) begin
      if (decide_q.size() == 0 || int'(decide_q[0].ctx) != int'(u_dut.word_ctx)) begin
        fail($sformatf("word of context %0d decided, but not taken in that order", u_dut.word_ctx));
      end else begin
        word_stat_t s;
        s = decide_q.pop_front();
        if (m[int'(s.ctx)].live && restart[m[int'(s.ctx)].carrier]) begin
          $display("[%0d] model: word %0d of context %0d meets its carrier's restart", cycle,
                   s.word, s.ctx);
        end else begin
          model_word(s);
        end
      end
    end

    // Word taken
    if (word_valid && word_ready) begin
      decide_q.push_back(word);
      void'(word_q.pop_front());
    end

    // Context started
    if (ctx_init_valid) started++;
    if (ctx_init_valid) begin
      if (exp_init_ctx.size() == 0) begin
        fail($sformatf("unexpected context %0d", ctx_init.ctx));
      end else begin
        int c;
        cand_req_t req;
        c   = exp_init_ctx.pop_front();
        req = exp_init_req.pop_front();
        allocated++;
        alloc_rows.push_back(c);
        if (int'(ctx_init.ctx) != c || int'(ctx_init.carrier) != req.carrier ||
            int'(ctx_init.sig) != req.sig || int'(ctx_init.h) != req.h ||
            longint'(ctx_init.base_chip) != req.start_chip + nw_of(
                req.carrier
            ) || ctx_init.r != cfg[req.carrier].r || ctx_init.nw != cfg[req.carrier].nw ||
                ctx_init.m != cfg[req.carrier].m || ctx_init.paired != m[c].paired) begin
          fail($sformatf(
               "context init %0d for %0d/%0d/%0d, expected %0d for %0d/%0d/%0d",
               ctx_init.ctx,
               ctx_init.carrier,
               ctx_init.sig,
               ctx_init.h,
               c,
               req.carrier,
               req.sig,
               req.h
               ));
        end
        $display("[%0d] dut: context %0d starts on %0d/%0d/%0d base %0d", cycle, c,
                 ctx_init.carrier, ctx_init.sig, ctx_init.h, ctx_init.base_chip);
        e[c] = e_empty;
        e[c].active = 1'b1;
        e[c].carrier = int'(ctx_init.carrier);
        e[c].sig = int'(ctx_init.sig);
        e[c].h = int'(ctx_init.h);
        e[c].r = int'(ctx_init.r);
        e[c].nw = int'(nw_chips(ctx_init.nw));
        e[c].base_chip = longint'(ctx_init.base_chip);
        e[c].next_word = 1;
        e[c].latency = 20 + rnd(150);
        if (sig_latency.exists(e[c].sig)) e[c].latency = sig_latency[e[c].sig];
        e[c].script = scripts[key_of(e[c].carrier, e[c].sig, e[c].h, e[c].base_chip)];
      end
    end

    // Candidate dropped
    if (evt_drop_cand.valid) begin
      seen_drops++;
    end

    // Endings counted
    if (evt_pti.valid) cnt_pti++;
    if (evt_mdp.valid) cnt_mdp++;
    if (evt_reject.valid) cnt_reject++;
    if (evt_pti.valid || evt_mdp.valid || evt_reject.valid) begin
      seen_ends[evt_reject.valid ? evt_reject.carrier : evt_pti.valid ? evt_pti.carrier :
                evt_mdp.carrier]++;
    end

    // Largest live weight
    begin
      int weight;
      weight = model_weight();
      if (weight > weight_max) weight_max = weight;
      if (weight > MAX_WEIGHT) fail($sformatf("live weight %0d", weight));
    end

    // Ending taken by the estimator
    if (ending_valid && ending_ready) begin
      check_ending(ending);
    end

    // Context killed
    if (kill_valid) begin
      int c;
      c = int'(kill_ctx);
      check_kill(c);
      e[c].killed = 1'b1;
      e[c].retire_at = cycle + 1 + e[c].script.retire_delay + rnd(8);
      $display("[%0d] dut: kill context %0d", cycle, c);
      if (e[c].script.late_word && e[c].next_word <= e[c].r) begin
        word_q.push_back(make_word(c, e[c].next_word, "C", 0));
        e[c].late_sent = 1'b1;
      end
    end

    // Context retired
    if (retired_valid) begin
      int c;
      c = int'(retired_ctx);
      m[c].retired = 1'b1;
      model_try_free(c, FREE_DELAY);
      e[c].active = 1'b0;
    end

    // Restart taken
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (restart[c]) begin
        for (int i = 0; i < NCTX; i++) begin
          if (m[i].live && m[i].carrier == c) begin
            model_end(i, END_REJECT,
                      (cfg[c].enable && glb.enable) ? REASON_RECONFIGURED : REASON_DISABLED);
          end
        end
        foreach (mt[i]) begin
          if (mt[i].carrier == c) mt[i].valid = 1'b0;
        end
        chip[c] = 0;
      end
    end

    // Largest live level
    check_live_cpre();
  endtask

  task automatic tb_drive();
    // Check live contexts stay within their bound
    for (int c = 0; c < NCTX; c++) begin
      if (m[c].live && cycle - m[c].created_cycle > m[c].bound + 8) begin
        fail($sformatf("context %0d outlived its bound", c));
        m[c].live = 1'b0;
      end
    end

    // Advance the carriers
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (!stopped[c]) chip[c]++;
      wr_pos[c].active = 1'b1;
      wr_pos[c].chip   = CHIP_POS_W'(chip[c]);
      wr_pos[c].ring   = '0;
    end

    // Engine: produce due words, hold a word queued for a killed context
    for (int c = 0; c < NCTX; c++) begin
      if (e[c].active && !e[c].killed && e[c].next_word <= e[c].r && !stopped[e[c].carrier] &&
          chip[e[c].carrier] >= e[c].base_chip + e[c].next_word * e[c].nw + e[c].latency) begin
        byte code;
        code = (e[c].next_word <= e[c].script.pattern.len()) ?
            e[c].script.pattern[e[c].next_word-1] : "M";
        if (code != "-") begin
          word_q.push_back(make_word(c, e[c].next_word, code, e[c].script.strength));
        end
        e[c].next_word++;
      end
    end

    // Engine: retire one context a cycle once no word of it is queued
    retired_valid = 1'b0;
    for (int c = 0; c < NCTX; c++) begin
      if (e[c].active && e[c].killed && cycle >= e[c].retire_at && !retired_valid) begin
        bit queued;
        queued = 1'b0;
        foreach (word_q[i]) if (int'(word_q[i].ctx) == c) queued = 1'b1;
        if (!queued) begin
          retired_valid = 1'b1;
          retired_ctx   = CTX_W'(c);
        end
      end
    end

    // Drive the head word
    word_valid = word_q.size() > 0;
    if (word_q.size() > 0) word = word_q[0];

    // Estimator backpressure
    ready_seed   = ready_seed * 69069 + 1;
    ending_ready = ((unsigned'(ready_seed) >> 16) % 100) < unsigned'(ready_percent);

    // Restart requests
    for (int c = 0; c < NUM_CARRIERS; c++) restart[c] = 1'b0;
    if (restart_req.size() > 0) begin
      int c;
      c = restart_req.pop_front();
      cfg[c] = restart_cfg.pop_front();
      restart[c] = 1'b1;
      $display("[%0d] tb: restart carrier %0d (enable %0d)", cycle, c, cfg[c].enable);
    end

    // Restart a carrier a set number of cycles from the decision of its next word, which comes
    // four cycles after the word enters the word stages
    if (word_restart_carrier >= 0) begin
      if (word_restart_wait < 0 && u_dut.u_word.word_valid_r[0] &&
          int'(u_dut.u_word.word1_carrier_r) == word_restart_carrier) begin
        word_restart_wait = 4 + word_restart_offset;
      end
      if (word_restart_wait == 0) begin
        restart[word_restart_carrier] = 1'b1;
        word_restart_ending = u_dut.word_ending && int'(u_dut.word_carrier) == word_restart_carrier;
        word_restart_tombs = $countones(u_dut.u_tombs.valid_r);
        $display("[%0d] tb: restart carrier %0d, %0d cycles from its word decision, %0d %s%s",
                 cycle, word_restart_carrier, word_restart_offset, word_restart_tombs,
                 "tombstones valid", word_restart_ending ? string'(", word ending") : string'(""));
        word_restart_carrier = -1;
      end
      word_restart_wait = (word_restart_wait > 0) ? word_restart_wait - 1 : -1;
    end

    // Peak: release the next candidate, suppressing owned ones
    own_hit = '0;
    if (!cand_busy && cand_q.size() > 0 && chip[cand_q[0].carrier] >= cand_q[0].send_chip &&
        (cand_q[0].race_ctx < 0 || (word_valid && int'(word.ctx) == cand_q[0].race_ctx &&
                                    int'(word.word) == cand_q[0].race_word))) begin
      cand_req_t req;
      int dut_owner;
      int model_own;
      int pos;
      req = cand_q.pop_front();
      pos = int'((2 * req.start_chip + req.h) % (2 * nw_of(req.carrier)));
      dut_owner = -1;
      for (int i = NCTX + NTOMB - 1; i >= 0; i--) begin
        if (own[i].valid && int'(own[i].carrier) == req.carrier && int'(own[i].sig) == req.sig &&
            near(
                int'(own[i].pos), pos, nw_of(req.carrier)
            )) begin
          dut_owner = i;
        end
      end
      model_own = model_owner(req.carrier, req.sig, pos);
      if (!req.direct && ((dut_owner >= 0) != (model_own >= 0))) begin
        fail($sformatf(
             "candidate %0d/%0d/%0d: ownership %0d, expected %0d",
             req.carrier,
             req.sig,
             req.h,
             dut_owner,
             model_own
             ));
      end
      if (!req.direct && dut_owner >= 0) begin
        $display("[%0d] peak: candidate %0d/%0d/%0d suppressed by entry %0d", cycle, req.carrier,
                 req.sig, req.h, dut_owner);
        suppressed++;
        own_hit.valid = 1'b1;
        own_hit.idx   = OWN_IDX_W'(dut_owner);
        if (model_own >= NCTX) begin
          longint renew;
          renew = chip[req.carrier] + 2 * mt[model_own-NCTX].nw;
          if (renew > mt[model_own-NCTX].cap) renew = mt[model_own-NCTX].cap;
          if (renew > mt[model_own-NCTX].expiry) mt[model_own-NCTX].expiry = renew;
        end
      end else begin
        cand_cur = req;
        cand_busy = 1'b1;
        cand_restart = 1'b0;
        cand.carrier = CARRIER_W'(req.carrier);
        cand.sig = SIG_W'(req.sig);
        cand.h = HYP_W'(req.h);
        cand.t = STAT_W'(req.strength);
        cand.slot_num = SLOT_NUM_W'(req.slot);
        cand.start_chip = CHIP_POS_W'(req.start_chip);
        cand.pos = HALF_POS_W'(pos);
        $display("[%0d] peak: candidate %0d/%0d/%0d pos %0d direct %0d", cycle, req.carrier,
                 req.sig, req.h, pos, req.direct);
      end
    end
    cand.valid = cand_busy;
  endtask

  // Scenario helpers
  task automatic push_cand(int carrier, int sig, int h, int slot, string pattern,
                           int strength = 3000, bit direct = 0, int retire_delay = 10,
                           bit late_word = 0, int extra = 0);
    cand_req_t r;
    r.carrier = carrier;
    r.sig = sig;
    r.h = h;
    r.slot = slot;
    r.start_chip = longint'(slot) * nw_of(carrier);
    r.send_chip = r.start_chip + nw_of(carrier) + 100 + extra;
    r.race_ctx = -1;
    r.race_word = 0;
    r.direct = direct;
    r.pattern = pattern;
    r.strength = strength;
    r.retire_delay = retire_delay;
    r.late_word = late_word;
    cand_q.push_back(r);
  endtask

  // Move the last candidate's slot start by a number of chips
  task automatic shift_last(int chips);
    cand_q[cand_q.size()-1].start_chip += chips;
    cand_q[cand_q.size()-1].send_chip += chips;
  endtask

  // Release the last candidate with the given word of a context, so that its end is in flight
  task automatic race_last(int ctx, int w);
    cand_q[cand_q.size()-1].race_ctx  = ctx;
    cand_q[cand_q.size()-1].race_word = w;
  endtask

  // Reset the controller alone and forget every expectation, optionally from the carriers' first
  // chip
  task automatic controller_reset(bit first_chip = 1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    $display("[%0d] tb: controller reset", cycle);
    repeat (3) @(negedge clk);
    for (int i = 0; i < NCTX; i++) begin
      m[i] = m_empty;
      e[i] = e_empty;
    end
    mt.delete();
    word_q.delete();
    decide_q.delete();
    word_restart_carrier = -1;
    word_restart_wait = -1;
    if (first_chip) begin
      for (int c = 0; c < NUM_CARRIERS; c++) chip[c] = 0;
    end
    exp_init_ctx.delete();
    exp_init_req.delete();
    cand_busy = 1'b0;
    cand.valid = 1'b0;
    word_valid = 1'b0;
    retired_valid = 1'b0;
    own_hit = '0;
    exp_drops = seen_drops;
    exp_pti = cnt_pti;
    exp_mdp = cnt_mdp;
    exp_reject = cnt_reject;
    exp_ends = seen_ends;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      live_expected[c] = 0;
      live_pending[c]  = 1'b0;
    end
    tb_drive();
    rst_n = 1'b1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_chip(int carrier, longint target);
    while (chip[carrier] < target) @(posedge clk);
  endtask

  task automatic request_restart(int carrier, bit enable);
    carrier_cfg_t c;
    c = cfg[carrier];
    c.enable = enable;
    restart_cfg.push_back(c);
    restart_req.push_back(carrier);
  endtask

  // Wait until the model and the engine are idle
  task automatic drain(int limit = 40000);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit && quiet < 300; i++) begin
      bit busy;
      busy = cand_q.size() > 0 || cand_busy || word_q.size() > 0 || decide_q.size() > 0 ||
          exp_init_ctx.size() > 0;
      for (int c = 0; c < NCTX; c++) begin
        if (m[c].live || (m[c].busy && m[c].free_at == 0)) busy = 1'b1;
      end
      quiet = busy ? 0 : quiet + 1;
      @(posedge clk);
    end
    if (quiet < 300) fail("model not idle at the end of the test");
  endtask

  task automatic final_checks();
    if (exp_init_ctx.size() != 0) fail("contexts expected but not started");
    if (seen_drops != exp_drops) fail($sformatf("drops %0d, expected %0d", seen_drops, exp_drops));
    if (cnt_pti != exp_pti || cnt_mdp != exp_mdp || cnt_reject != exp_reject) begin
      fail($sformatf(
           "counted PTI %0d MDP %0d reject %0d, expected %0d %0d %0d",
           cnt_pti,
           cnt_mdp,
           cnt_reject,
           exp_pti,
           exp_mdp,
           exp_reject
           ));
    end
    for (int c = 0; c < NCTX; c++) begin
      if (m[c].busy && m[c].report_wait) fail($sformatf("context %0d report not seen", c));
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (seen_ends[c] != exp_ends[c]) begin
        fail($sformatf("carrier %0d counted %0d endings, expected %0d", c, seen_ends[c], exp_ends[c]
             ));
      end
    end
  endtask

  task automatic expect_counts(int pti, int mdp, int reject, int drops);
    if (exp_pti != pti || exp_mdp != mdp || exp_reject != reject || exp_drops != drops) begin
      fail($sformatf(
           "scenario gave PTI %0d MDP %0d reject %0d drops %0d, planned %0d %0d %0d %0d",
           exp_pti,
           exp_mdp,
           exp_reject,
           exp_drops,
           pti,
           mdp,
           reject,
           drops
           ));
    end
  endtask

  task automatic expect_reason(reason_e reason, int count);
    if (reasons[int'(reason)] != count) begin
      fail($sformatf("%0d rejects for %s, planned %0d", reasons[int'(reason)], reason.name(), count
           ));
    end
  endtask

  // Scenarios
  `include "tb_controller_tests.svh"

  // Configure, reset, run one test
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "pti";
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      cfg[c] = '0;
      cfg[c].enable = 1'b1;
      cfg[c].rate = RATE_5M12;
      cfg[c].nw = NW_1024;
      cfg[c].m = SEG_256;
      cfg[c].r = R_W'(8);
      cfg[c].nmd = NMD_W'(1);
      cfg[c].xi_cpre = 8'h30;
      cfg[c].xi_cuw = 8'h30;
      restart[c] = 1'b0;
      thr[c] = '{valid: 1'b1, noise: NOISE, cpre: TH_CPRE, cuw: TH_CUW, ver: TH_VER};
      chip[c] = 0;
      stopped[c] = 1'b0;
      wr_pos[c] = '0;
    end
    glb = '0;
    glb.enable = 1'b1;
    glb.capacity = CAPACITY_W'(4);
    glb.sidelobe = SIDELOBE;
    cand = '0;
    own_hit = '0;
    word = '0;
    word_valid = 1'b0;
    retired_valid = 1'b0;
    retired_ctx = '0;
    ending_ready = 1'b1;
    for (int i = 0; i < NCTX; i++) begin
      m[i] = m_empty;
      e[i] = e_empty;
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      live_expected[c] = 0;
      live_changed[c] = 0;
      live_pending[c] = 1'b0;
      exp_ends[c] = 0;
      seen_ends[c] = 0;
    end
    $display("tb_controller: test %s", test_name);
    configure_test();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    run_test();
    drain();
    final_checks();
    $display(
        "tb_controller: %s: %0d contexts, %0d reports, %0d suppressed, %0d dropped, %0d late words",
        test_name, allocated, reports, suppressed, seen_drops, late_words);
    $display("tb_controller: %s: live level followed %0d changes, largest latency %0d cycles",
             test_name, live_latency_count, live_latency_max);
    $display("tb_controller: %s: largest live weight %0d", test_name, weight_max);
    if (errors != 0) begin
      $display("tb_controller: %s FAILED with %0d errors", test_name, errors);
      $fatal(1, "tb_controller: test failed");
    end
    $display("tb_controller: %s PASSED", test_name);
    $finish;
  end

endmodule
