// Noise estimator and peak manager testbench

module tb_peak;
  import nd_pkg::*;
  import nd_peak_pkg::*;

  // Noise estimator bench
  `include "noise_bench.svh"

  // Peak manager model
  import "DPI-C" function void pm_owner_set(
    input int i,
    input int valid,
    input int carrier,
    input int sig,
    input int pos
  );
  import "DPI-C" function int pm_find_peaks(
    input int unsigned th_cpre,
    input int estimate_valid,
    input int sidelobe,
    input int carrier,
    input int slot,
    input int unsigned start_chip,
    input int nw
  );
  import "DPI-C" function int pm_cand_sig(input int i);
  import "DPI-C" function int pm_cand_h(input int i);
  import "DPI-C" function int unsigned pm_cand_t(input int i);
  import "DPI-C" function int pm_cand_pos(input int i);
  import "DPI-C" function int pm_dropped();
  import "DPI-C" function int pm_hits();
  import "DPI-C" function int pm_hit(input int i);

  typedef int unsigned uint_t;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int SETTLE_CYCLES = 60;
  localparam int DRAIN_CYCLES = 4000;
  localparam int BACKGROUND = 1000;
  localparam int PEAK = 200_000;
  localparam int NOISE_WORDS = 160;

  // Peak manager ports
  logic     [STAT_W-1:0] live_cpre  [NUM_CARRIERS];
  own_t                  own        [ OWN_ENTRIES];
  logic                  tomb_placed[   NUM_TOMBS];
  cand_t                 cand;
  logic                  cand_ready;
  own_hit_t              own_hit;
  evt_t                  drop_evt;

  nd_peak u_peak (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_glb          (glb),
      .i_restart      (restart),
      .i_job_evt      (job_evt),
      .i_stat         (stat),
      .i_job_end      (job_end),
      .i_job_abort    (job_abort),
      .i_job_quiet    (job_quiet),
      .i_thr          (thr),
      .i_live_cpre    (live_cpre),
      .i_own          (own),
      .i_tomb_placed  (tomb_placed),
      .o_cand         (cand),
      .i_cand_ready   (cand_ready),
      .o_own_hit      (own_hit),
      .o_evt_drop_cand(drop_evt)
  );

  // Jobs
  typedef int unsigned grid_t[NUM_HYPS][NUM_SIGS];

  typedef struct {
    int          carrier;
    int          slot;
    int          slot_num;
    int unsigned start_chip;
    nw_e         nw;
    grid_t       t;
  } job_t;

  typedef struct {
    int          carrier;
    int          sig;
    int          h;
    int unsigned t;
    int          pos;
  } cand_rec_t;

  // Scoreboard
  string           test_name;
  int              errors;
  int              cycle;
  int              ready_pct;
  int              gap_pct;
  int              pass_delay;
  int              next_slot_num;
  longint unsigned rng;
  cand_rec_t       exp_cands     [int]          [$];
  cand_rec_t       seen_cands    [int]          [$];
  int              exp_drops     [NUM_CARRIERS];
  int              seen_drops    [NUM_CARRIERS];
  int              exp_hits      [           $];
  int              seen_hits     [           $];
  int              exp_quiet;
  int              seen_quiet;
  thr_t            exp_thr       [NUM_CARRIERS];
  bit              job_quiet_exp [int];
  longint unsigned exp_tprev     [NUM_CARRIERS];
  longint unsigned exp_th_near   [int];

  // Draw from a fixed-seed generator
  function automatic int unsigned draw();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return int'(rng[31:0]);
  endfunction

  function automatic int draw_range(int low, int high);
    return low + int'(draw() % uint_t'(high - low + 1));
  endfunction

  function automatic real draw_unit();
    return (real'(draw() >> 8) + 1.0) / 16777217.0;
  endfunction

  // Exponential statistic, the power of a complex Gaussian
  function automatic int unsigned draw_exp(real mean);
    real v;
    v = -mean * $ln(draw_unit());
    if (v > 4.0e9) v = 4.0e9;
    return uint_t'($rtoi(v));
  endfunction

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // Watch the outputs
  always @(posedge clk) begin
    if (rst_n) begin
      if (cand.valid && cand_ready) begin
        cand_rec_t r;
        r.carrier = int'(cand.carrier);
        r.sig     = int'(cand.sig);
        r.h       = int'(cand.h);
        r.t       = cand.t;
        r.pos     = int'(cand.pos);
        seen_cands[int'(cand.slot_num)].push_back(r);
      end
      if (drop_evt.valid) seen_drops[drop_evt.carrier] += int'(drop_evt.amount);
      if (own_hit.valid) seen_hits.push_back(int'(own_hit.idx));
      if (job_quiet.valid) seen_quiet++;
    end
  end

  // Hold back the controller side at random
  always @(negedge clk) cand_ready <= (draw_range(0, 99) < ready_pct);

  // Configure defaults
  task automatic set_defaults();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      cfg[c]         = '0;
      cfg[c].enable  = 1'b1;
      cfg[c].rate    = RATE_5M12;
      cfg[c].nw      = NW_1024;
      cfg[c].m       = SEG_256;
      cfg[c].r       = 5'd8;
      cfg[c].xi_cpre = 8'h30;
      cfg[c].xi_cuw  = 8'h50;
      cfg[c].xi_ver  = 8'h30;
      restart[c]     = 1'b0;
      live_cpre[c]   = '0;
      exp_tprev[c]   = 0;
      exp_thr[c]     = '0;
      exp_drops[c]   = 0;
      seen_drops[c]  = 0;
      pm_noise_restart(c);
    end
    glb             = '0;
    glb.enable      = 1'b1;
    glb.exclusion   = 8'h30;
    glb.sidelobe    = 8'h40;
    glb.noise_shift = 3'd4;
    glb.noise_floor = 32'd1;
    for (int i = 0; i < OWN_ENTRIES; i++) begin
      own[i] = '0;
      pm_owner_set(i, 0, 0, 0, 0);
    end
    for (int t = 0; t < NUM_TOMBS; t++) tomb_placed[t] = 1'b0;
    job_evt    = '0;
    stat       = '0;
    job_end    = '0;
    job_abort  = '0;
    ready_pct  = 70;
    gap_pct    = 10;
    pass_delay = 200;
    exp_quiet  = 0;
    seen_quiet = 0;
  endtask

  // Set one ownership entry in the unit and the model
  task automatic set_owner(int i, int carrier, int sig, int pos);
    own[i].valid   = 1'b1;
    own[i].carrier = CARRIER_W'(carrier);
    own[i].sig     = SIG_W'(sig);
    own[i].pos     = HALF_POS_W'(pos);
    pm_owner_set(i, 1, carrier, sig, pos);
  endtask

  // Start a job record with background statistics
  function automatic void new_job(ref job_t job, input int carrier, input int slot,
                                  input int unsigned start_chip);
    job.carrier    = carrier;
    job.slot       = slot;
    job.slot_num   = next_slot_num;
    job.start_chip = start_chip;
    job.nw         = cfg[carrier].nw;
    next_slot_num++;
    for (int h = 0; h < NUM_HYPS; h++) begin
      for (int s = 0; s < NUM_SIGS; s++) job.t[h][s] = uint_t'(draw_range(800, 1200));
    end
  endfunction

  function automatic void fill_exp(ref job_t job, input real mean);
    for (int h = 0; h < NUM_HYPS; h++) begin
      for (int s = 0; s < NUM_SIGS; s++) job.t[h][s] = draw_exp(mean);
    end
  endfunction

  // Place a peak with falling shoulders
  function automatic void add_peak(ref job_t job, input int h, input int sig,
                                   input int unsigned value);
    job.t[h][sig] = value;
    if (h > 0) job.t[h-1][sig] = value / 2;
    if (h < LAST_HYP) job.t[h+1][sig] = value / 2;
    if (h > 1) job.t[h-2][sig] = value / 4;
    if (h < LAST_HYP - 1) job.t[h+2][sig] = value / 4;
  endfunction

  // Predict a job with the model, in the order the unit sees the jobs
  function automatic void predict(ref job_t job);
    int c;
    int est_valid;
    int unsigned th;
    int quiet;
    int n;
    longint unsigned ref_level;
    longint unsigned th_near;
    c = job.carrier;
    for (int h = 0; h < NUM_HYPS; h++) begin
      for (int s = 0; s < NUM_SIGS; s++) pm_stat_set(h, s, job.t[h][s]);
    end
    est_valid = pm_noise_valid(c);
    th = (est_valid != 0) ? pm_scale(pm_noise(c), int'(cfg[c].xi_cpre)) : 0;

    // Raise the threshold to the near-far level of the larger of Tprev and the live level
    ref_level = (exp_tprev[c] > longint'(live_cpre[c])) ? exp_tprev[c] : longint'(live_cpre[c]);
    th_near = (longint'(cfg[c].nearfar) * ref_level) / 4096;
    exp_th_near[job.slot_num] = th_near;
    if (th_near > longint'(th)) th = uint_t'(th_near);
    exp_tprev[c] = 0;
    for (int h = 0; h < NUM_HYPS; h++) begin
      for (int s = 0; s < NUM_SIGS; s++) begin
        if (longint'(job.t[h][s]) > exp_tprev[c]) exp_tprev[c] = longint'(job.t[h][s]);
      end
    end

    quiet = pm_noise_update(
        c,
        int'(glb.exclusion),
        glb.noise_floor,
        int'(glb.noise_shift),
        int'(cfg[c].xi_cpre),
        int'(cfg[c].xi_cuw)
    );
    job_quiet_exp[job.slot_num] = (quiet != 0);
    exp_cands[job.slot_num] = {};
    if (quiet != 0) exp_quiet++;
    else begin
      n = pm_find_peaks(th, est_valid, int'(glb.sidelobe), c, job.slot_num, job.start_chip,
                        int'(nw_chips(job.nw)));
      for (int i = 0; i < n; i++) begin
        cand_rec_t r;
        r.carrier = c;
        r.sig     = pm_cand_sig(i);
        r.h       = pm_cand_h(i);
        r.t       = pm_cand_t(i);
        r.pos     = pm_cand_pos(i);
        exp_cands[job.slot_num].push_back(r);
      end
      exp_drops[c] += pm_dropped();
      for (int i = 0; i < pm_hits(); i++) begin
        if (pm_hit(i) >= NUM_CTX) exp_hits.push_back(pm_hit(i));
      end
    end
    exp_thr[c].valid = 1'b1;
    exp_thr[c].noise = pm_noise(c);
    exp_thr[c].cpre  = pm_scale(pm_noise(c), int'(cfg[c].xi_cpre));
    exp_thr[c].cuw   = pm_scale(pm_noise(c), int'(cfg[c].xi_cuw));
    exp_thr[c].ver   = pm_scale(pm_noise(c), int'(cfg[c].xi_ver));
    $display("  job %0d carrier %0d: threshold in %0d, quiet %0d, noise %0d, %0d released",
             job.slot_num, c, th, quiet, exp_thr[c].noise, exp_cands[job.slot_num].size());
  endfunction

  // Drive one cycle
  task automatic cycle_idle();
    @(negedge clk);
    job_evt   = '0;
    stat      = '0;
    job_end   = '0;
    job_abort = '0;
  endtask

  task automatic send_evt(ref job_t job);
    cycle_idle();
    job_evt.valid      = 1'b1;
    job_evt.slot       = 1'(job.slot);
    job_evt.carrier    = CARRIER_W'(job.carrier);
    job_evt.slot_num   = SLOT_NUM_W'(job.slot_num);
    job_evt.start_chip = job.start_chip;
    job_evt.nw         = job.nw;
  endtask

  task automatic send_end(ref job_t job);
    cycle_idle();
    job_end.valid = 1'b1;
    job_end.slot  = 1'(job.slot);
  endtask

  task automatic send_beat(ref job_t job, input int h, input int g);
    while (draw_range(0, 99) < gap_pct) cycle_idle();
    cycle_idle();
    stat.valid = 1'b1;
    stat.slot  = 1'(job.slot);
    stat.h     = HYP_W'(h);
    stat.group = 2'(g);
    for (int i = 0; i < LANES; i++) stat.t[i] = job.t[h][LANES*g+i];
  endtask

  task automatic send_hyps(ref job_t job, input int first, input int count);
    for (int h = first; h < first + count; h++) begin
      for (int g = 0; g < GROUPS; g++) send_beat(job, h, g);
    end
  endtask

  task automatic settle(int cycles);
    repeat (cycles) cycle_idle();
  endtask

  // Run one job alone
  task automatic run_job(ref job_t job);
    predict(job);
    send_evt(job);
    settle(draw_range(1, 4));
    settle(pass_delay);
    send_hyps(job, 0, NUM_HYPS);
    send_end(job);
    settle(SETTLE_CYCLES);
    check_thr();
  endtask

  // Run two jobs with their passes interleaved, as a set-aside job
  task automatic run_pair(ref job_t first, ref job_t second);
    predict(first);
    predict(second);
    send_evt(first);
    send_evt(second);
    settle(pass_delay);
    for (int pass = 0; pass < 4; pass++) begin
      send_hyps(first, 48 * pass, 48);
      if (pass == 3) send_end(first);
      send_hyps(second, 48 * pass, 48);
    end
    send_end(second);
    settle(SETTLE_CYCLES);
    check_thr();
  endtask

  // Run two jobs with their beats interleaved cycle by cycle
  task automatic run_mixed(ref job_t first, ref job_t second);
    predict(first);
    predict(second);
    send_evt(first);
    send_evt(second);
    settle(pass_delay);
    for (int h = 0; h < NUM_HYPS; h++) begin
      for (int g = 0; g < GROUPS; g++) begin
        send_beat(first, h, g);
        send_beat(second, h, g);
      end
    end
    send_end(first);
    send_end(second);
    settle(SETTLE_CYCLES);
    check_thr();
  endtask

  // Compare thresholds with the model
  task automatic check_thr();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (thr[c] !== exp_thr[c]) begin
        errors++;
        $display(
            "ERROR carrier %0d threshold: seen valid %0d noise %0d cpre %0d cuw %0d ver %0d, expected valid %0d noise %0d cpre %0d cuw %0d ver %0d",
            c, thr[c].valid, thr[c].noise, thr[c].cpre, thr[c].cuw, thr[c].ver, exp_thr[c].valid,
            exp_thr[c].noise, exp_thr[c].cpre, exp_thr[c].cuw, exp_thr[c].ver);
      end
    end
  endtask

  // Compare candidates, drops, hits and quiet jobs with the model
  task automatic check_all();
    int sorted_exp [$];
    int sorted_seen[$];
    settle(DRAIN_CYCLES);
    foreach (exp_cands[k]) begin
      if (!seen_cands.exists(k)) seen_cands[k] = {};
      if (seen_cands[k].size() != exp_cands[k].size()) begin
        errors++;
        $display("ERROR job %0d: %0d candidates seen, %0d expected", k, seen_cands[k].size(),
                 exp_cands[k].size());
      end
      for (int i = 0; i < exp_cands[k].size() && i < seen_cands[k].size(); i++) begin
        if (seen_cands[k][i] != exp_cands[k][i]) begin
          errors++;
          $display(
              "ERROR job %0d candidate %0d: seen c%0d s%0d h%0d t%0d pos%0d, expected c%0d s%0d h%0d t%0d pos%0d",
              k, i, seen_cands[k][i].carrier, seen_cands[k][i].sig, seen_cands[k][i].h,
              seen_cands[k][i].t, seen_cands[k][i].pos, exp_cands[k][i].carrier,
              exp_cands[k][i].sig, exp_cands[k][i].h, exp_cands[k][i].t, exp_cands[k][i].pos);
        end
      end
    end
    foreach (seen_cands[k]) begin
      if (!exp_cands.exists(k)) begin
        errors++;
        $display("ERROR job %0d: candidates from an unknown job", k);
      end
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (seen_drops[c] != exp_drops[c]) begin
        errors++;
        $display("ERROR carrier %0d: %0d dropped candidates counted, %0d expected", c,
                 seen_drops[c], exp_drops[c]);
      end
    end
    sorted_exp  = exp_hits.unique();
    sorted_seen = seen_hits.unique();
    sorted_exp.sort();
    sorted_seen.sort();
    if (sorted_exp != sorted_seen) begin
      errors++;
      $display("ERROR ownership hits: seen %p, expected %p", sorted_seen, sorted_exp);
    end
    if (seen_quiet != exp_quiet) begin
      errors++;
      $display("ERROR quiet jobs: %0d seen, %0d expected", seen_quiet, exp_quiet);
    end
    $display("  checked %0d jobs, %0d ownership hits, %0d quiet", exp_cands.size(),
             exp_hits.size(), exp_quiet);
  endtask

  // Hand-written expectation for a directed case
  task automatic expect_cand(int slot_num, int index, int sig, int h);
    if (exp_cands[slot_num].size() <= index) begin
      errors++;
      $display("ERROR job %0d: model released %0d candidates, case needs (s%0d, h%0d) at %0d",
               slot_num, exp_cands[slot_num].size(), sig, h, index);
    end else if (exp_cands[slot_num][index].sig != sig || exp_cands[slot_num][index].h != h) begin
      errors++;
      $display("ERROR job %0d candidate %0d: model gives (s%0d, h%0d), case needs (s%0d, h%0d)",
               slot_num, index, exp_cands[slot_num][index].sig, exp_cands[slot_num][index].h, sig,
               h);
    end
  endtask

  task automatic expect_count(int slot_num, int count);
    if (exp_cands[slot_num].size() != count) begin
      errors++;
      $display("ERROR job %0d: model released %0d candidates, case needs %0d", slot_num,
               exp_cands[slot_num].size(), count);
    end
  endtask

  // Warm a carrier up with one quiet background job
  task automatic warm_up(int carrier, int slot);
    job_t job;
    new_job(job, carrier, slot, 32'd5000);
    run_job(job);
  endtask

  // Noise-only runs, carriers in interleaved pairs
  task automatic test_noise(logic [XI_W-1:0] xi);
    job_t first;
    job_t second;
    real mean[4];
    real ratio;
    real fixed;
    real low;
    real high;
    mean = '{20_000.0, 150_000.0, 1_000_000.0, 30_000_000.0};
    for (int c = 0; c < 4; c++) cfg[c].xi_cpre = xi;

    // Find the censored-mean fixed point for exponential statistics
    low  = 0.3;
    high = 1.0;
    repeat (60) begin
      fixed = (low + high) / 2.0;
      if (fixed * (1.0 - $exp(-3.0 * fixed)) > 1.0 - (1.0 + 3.0 * fixed) * $exp(-3.0 * fixed))
        high = fixed;
      else low = fixed;
    end
    $display("  censored estimate of exponential noise settles at %0.4f of its mean", fixed);

    for (int word = 0; word < NOISE_WORDS; word++) begin
      for (int p = 0; p < 2; p++) begin
        new_job(first, 2 * p, 0, 32'(1024 * word + 17));
        new_job(second, 2 * p + 1, 1, 32'(1024 * word + 300));
        fill_exp(first, mean[2*p]);
        fill_exp(second, mean[2*p+1]);
        run_pair(first, second);
      end
      if (word % 32 == 31) $display("  word %0d done, %0d errors", word + 1, errors);
    end
    check_all();
    for (int c = 0; c < 4; c++) begin
      ratio = real'(thr[c].noise) / mean[c];
      $display("  carrier %0d: estimate %0d, %0.4f of the mean, %0.4f of the fixed point", c,
               thr[c].noise, ratio, ratio / fixed);
      if (ratio / fixed < 0.95 || ratio / fixed > 1.05) begin
        errors++;
        $display("ERROR carrier %0d: estimate not settled", c);
      end
    end
  endtask

  // Level rise after a start on an empty feed
  task automatic test_level_rise();
    job_t job;
    int   first_num;
    for (int word = 0; word < 6; word++) begin
      new_job(job, 5, word % 2, 32'(1024 * word));
      fill_exp(job, (word == 0) ? 40.0 : 1000.0);
      if (word == 0) first_num = job.slot_num;
      run_job(job);
      $display("  word %0d: noise %0d, threshold valid %0d", word, thr[5].noise, thr[5].valid);
      if (word == 1 && (thr[5].noise < 900 || thr[5].noise > 1100)) begin
        errors++;
        $display("ERROR estimate did not recover at the second word");
      end
    end
    if (!job_quiet_exp[first_num] || !job_quiet_exp[first_num+1] || job_quiet_exp[first_num+2]) begin
      errors++;
      $display("ERROR model quiet flags differ from the case");
    end
    check_all();
    if (seen_cands.exists(first_num + 1) && seen_cands[first_num+1].size() != 0) begin
      errors++;
      $display("ERROR the word after the rise released candidates");
    end
  endtask

  // Exactly 1,536 excluded statistics keep the estimate, one more restarts it
  task automatic test_exclusion_edge();
    job_t job;
    int   nums[3];
    for (int word = 0; word < 3; word++) begin
      new_job(job, 13, word % 2, 32'(1024 * word));
      for (int h = 0; h < NUM_HYPS; h++) begin
        for (int s = 0; s < NUM_SIGS; s++) begin
          job.t[h][s] = 1000;
          if (word > 0 && (h * NUM_SIGS + s) % 2 == 1) job.t[h][s] = 5000;
        end
      end
      if (word == 2) job.t[0][0] = 5000;
      nums[word] = job.slot_num;
      run_job(job);
      $display("  word %0d: noise %0d", word, thr[13].noise);
    end
    check_all();
    if (!job_quiet_exp[nums[0]] || job_quiet_exp[nums[1]] || !job_quiet_exp[nums[2]]) begin
      errors++;
      $display("ERROR model quiet flags %0d %0d %0d, case needs 1 0 1", job_quiet_exp[nums[0]],
               job_quiet_exp[nums[1]], job_quiet_exp[nums[2]]);
    end
  endtask

  // Two terminals on one signature, and a merge
  task automatic test_segment();
    job_t job;
    warm_up(3, 0);
    new_job(job, 3, 1, 32'd9000);
    add_peak(job, 20, 5, PEAK);
    add_peak(job, 26, 5, PEAK - 1000);
    add_peak(job, 60, 5, PEAK / 2);
    job.t[62][5] = PEAK / 2 + 7;
    job.t[63][5] = PEAK / 4;

    // Merge two equal maxima two half-chips apart into the lower one
    add_peak(job, 100, 9, PEAK / 3);
    add_peak(job, 102, 9, PEAK / 3);
    job.t[100][9] = PEAK / 3;
    run_job(job);
    check_all();
    expect_count(job.slot_num, 4);
    expect_cand(job.slot_num, 0, 5, 20);
    expect_cand(job.slot_num, 1, 5, 26);
    expect_cand(job.slot_num, 2, 5, 62);
    expect_cand(job.slot_num, 3, 9, 100);
  endtask

  // Two signatures at one timing
  task automatic test_collision();
    job_t job;
    warm_up(4, 1);
    new_job(job, 4, 0, 32'd7777);
    add_peak(job, 60, 2, PEAK);
    add_peak(job, 60, 9, PEAK * 4 / 5);
    run_job(job);
    check_all();
    expect_count(job.slot_num, 2);
    expect_cand(job.slot_num, 0, 2, 60);
    expect_cand(job.slot_num, 1, 9, 60);
  endtask

  // A weak signature next to a strong one is a sidelobe
  task automatic test_sidelobe();
    job_t job;
    warm_up(6, 0);
    new_job(job, 6, 1, 32'd1234);
    add_peak(job, 100, 3, PEAK);
    add_peak(job, 101, 7, PEAK / 8);
    add_peak(job, 140, 7, PEAK / 8);
    run_job(job);
    check_all();
    expect_count(job.slot_num, 2);
    expect_cand(job.slot_num, 0, 3, 100);
    expect_cand(job.slot_num, 1, 7, 140);
  endtask

  // Twelve peaks, the eight best kept
  task automatic test_overflow();
    job_t job;
    warm_up(7, 0);
    new_job(job, 7, 0, 32'd4321);
    for (int k = 0; k < 12; k++) add_peak(job, 10 + 15 * k, (5 * k) % 16, PEAK + 1000 * k);
    add_peak(job, 40, 15, PEAK + 11_000);
    run_job(job);
    check_all();
    expect_count(job.slot_num, 8);
    expect_cand(job.slot_num, 0, 15, 40);
    expect_cand(job.slot_num, 1, (5 * 11) % 16, 10 + 15 * 11);
    if (exp_drops[7] != 5) begin
      errors++;
      $display("ERROR model drops %0d, case needs 5", exp_drops[7]);
    end
  endtask

  // Owned candidates, live and tombstone, across the position wrap
  task automatic test_owned();
    job_t job;
    int   base;
    warm_up(8, 1);

    // Place slot start so that 2 S_k mod 2 N_W is 2046
    new_job(job, 8, 0, 32'(1024 * 3 + 1023));
    base = (2 * int'(job.start_chip)) % 2048;
    add_peak(job, 1, 12, PEAK);
    add_peak(job, 70, 4, PEAK);
    add_peak(job, 120, 8, PEAK);
    add_peak(job, 150, 6, PEAK);
    set_owner(5, 8, 4, (base + 71) % 2048);
    set_owner(70, 8, 12, 1);
    set_owner(71, 8, 12, 1);
    set_owner(20, 9, 8, (base + 120) % 2048);
    set_owner(90, 8, 6, (base + 153) % 2048);
    run_job(job);
    check_all();
    expect_count(job.slot_num, 2);
    expect_cand(job.slot_num, 0, 8, 120);
    expect_cand(job.slot_num, 1, 6, 150);
    if (exp_hits.size() != 1 || exp_hits[0] != 70) begin
      errors++;
      $display("ERROR model renewals %p, case needs 70", exp_hits);
    end
  endtask

  // A tombstone hit by a quiet job is not renewed, and one hit by the next job is
  task automatic test_quiet_renew();
    job_t job;
    int   nums[3];
    set_owner(NUM_CTX + 9, 14, 5, 80);
    for (int word = 0; word < 3; word++) begin
      new_job(job, 14, word % 2, 32'(1024 * word));
      fill_exp(job, (word == 0) ? 40.0 : 1000.0);
      if (word > 0) add_peak(job, 80, 5, PEAK);
      nums[word] = job.slot_num;
      run_job(job);
    end
    check_all();
    if (!job_quiet_exp[nums[0]] || !job_quiet_exp[nums[1]] || job_quiet_exp[nums[2]]) begin
      errors++;
      $display("ERROR model quiet flags %0d %0d %0d, case needs 1 1 0", job_quiet_exp[nums[0]],
               job_quiet_exp[nums[1]], job_quiet_exp[nums[2]]);
    end
    if (seen_hits.size() != 1) begin
      errors++;
      $display("ERROR %0d renewals seen, the case needs one from the last job", seen_hits.size());
    end
  endtask

  // Every tombstone that one job hits is renewed, 48 of them
  task automatic test_renew_burst();
    job_t job;
    int   base;
    warm_up(15, 0);
    new_job(job, 15, 1, 32'd5000);
    base = (2 * int'(job.start_chip)) % 2048;
    for (int k = 0; k < 3; k++) begin
      for (int sig = 0; sig < NUM_SIGS; sig++) begin
        add_peak(job, 40 + 60 * k, sig, PEAK);
        set_owner(NUM_CTX + 16 * k + sig, 15, sig, (base + 40 + 60 * k) % 2048);
      end
    end
    add_peak(job, 130, 3, PEAK);
    run_job(job);
    check_all();
    expect_count(job.slot_num, 1);
    if (seen_hits.size() != 3 * NUM_SIGS) begin
      errors++;
      $display("ERROR %0d renewals seen, the case needs %0d", seen_hits.size(), 3 * NUM_SIGS);
    end
  endtask

  // Place a new tombstone as the controller does, visible from the cycle after the pulse
  task automatic place_tomb(int t, int carrier, int sig, int pos);
    tomb_placed[t] = 1'b1;
    @(negedge clk);
    tomb_placed[t] = 1'b0;
    set_owner(NUM_CTX + t, carrier, sig, pos);
  endtask

  // Wait for the cycle in which the unit sends the mark of one tombstone, then replace it
  task automatic place_at_send(int t);
    int waited = 0;
    while (!u_peak.u_renew.send_first[t] && waited < 50_000) begin
      @(negedge clk);
      waited++;
    end
    if (!u_peak.u_renew.send_first[t]) begin
      errors++;
      $display("ERROR the mark of tombstone %0d was never sent", t);
    end else begin
      $display("  tombstone %0d placed in the cycle its mark is sent", NUM_CTX + t);
      place_tomb(t, 3, 2, 700);
    end
  endtask

  // A tombstone replaced after its hit is not renewed, whether it is replaced before the release
  // or in the cycle its mark is sent
  task automatic test_renew_replace();
    job_t job;
    int   base;
    int   first[$];
    warm_up(12, 0);
    new_job(job, 12, 1, 32'd5000);
    base = (2 * int'(job.start_chip)) % 2048;
    for (int k = 0; k < 3; k++) begin
      add_peak(job, 30 + 50 * k, 7, PEAK);
      set_owner(NUM_CTX + 20 + k, 12, 7, (base + 30 + 50 * k) % 2048);
    end

    // Replace the first tombstone once all three are hit
    $display("  job with tombstone %0d replaced before the release", NUM_CTX + 20);
    predict(job);
    send_evt(job);
    settle(pass_delay);
    send_hyps(job, 0, 150);
    cycle_idle();
    place_tomb(20, 3, 2, 500);
    send_hyps(job, 150, NUM_HYPS - 150);
    send_end(job);
    settle(SETTLE_CYCLES);
    check_thr();
    first = seen_hits;
    if (first.size() != 2 || first[0] != NUM_CTX + 21 || first[1] != NUM_CTX + 22) begin
      errors++;
      $display("ERROR renewals %p, the case needs %0d and %0d", first, NUM_CTX + 21, NUM_CTX + 22);
    end

    // Replace the last one in the cycle its mark is sent
    $display("  job with tombstone %0d replaced as its mark is sent", NUM_CTX + 22);
    seen_hits.delete();
    new_job(job, 12, 0, 32'd6024);
    base = (2 * int'(job.start_chip)) % 2048;
    for (int k = 1; k < 3; k++) add_peak(job, 30 + 50 * k, 7, PEAK);
    fork
      run_job(job);
      place_at_send(22);
    join
    if (seen_hits.size() != 1 || seen_hits[0] != NUM_CTX + 21) begin
      errors++;
      $display("ERROR renewals %p, the case needs %0d alone", seen_hits, NUM_CTX + 21);
    end

    // Compare candidates with the model, which renews every hit entry
    exp_hits.delete();
    exp_hits.push_back(NUM_CTX + 21);
    exp_hits.push_back(NUM_CTX + 22);
    seen_hits = {first, seen_hits};
    check_all();
  endtask

  // Send the beats of a job from one hypothesis and group to another, both included
  task automatic send_span(ref job_t job, input int first_h, input int first_g, input int last_h,
                           input int last_g);
    for (int b = GROUPS * first_h + first_g; b <= GROUPS * last_h + last_g; b++) begin
      send_beat(job, b / GROUPS, b % GROUPS);
    end
  endtask

  // Replace a tombstone after a number of idle cycles. After a beat, 1 idle cycle places it
  // before the scan reads the beat's quarter, and 2 place it after the read.
  task automatic place_after(int idle, int t, int carrier, int sig, int pos, string where);
    settle(idle);
    $display("  tombstone %0d placed %s, cycle %0d", NUM_CTX + t, where, cycle);
    tomb_placed[t] = 1'b1;
    cycle_idle();
    tomb_placed[t] = 1'b0;
    set_owner(NUM_CTX + t, carrier, sig, pos);
  endtask

  // Own a peak with a tombstone, in the unit and the model
  task automatic own_peak(ref job_t job, input int t, input int h, input int sig);
    add_peak(job, h, sig, PEAK);
    set_owner(NUM_CTX + t, job.carrier, sig, (2 * int'(job.start_chip) + h) % 2048);
  endtask

  // Predict a job and check that the model renews exactly the owning tombstones
  task automatic predict_owned(ref job_t job, input int owned[$]);
    int first;
    int hits  [$];
    first = exp_hits.size();
    predict(job);
    hits = exp_hits[first:$];
    hits.sort();
    foreach (owned[i]) owned[i] += NUM_CTX;
    owned.sort();
    if (hits != owned) begin
      errors++;
      $display("ERROR model renewals %p, the case owns %p", hits, owned);
    end
  endtask

  // List entry numbers for a message
  function automatic string entry_list(int entries[$]);
    string text = "";
    foreach (entries[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", entries[i])};
    return (entries.size() == 0) ? "none" : text;
  endfunction

  // Take the entries replaced after the read out of the model's renewals, because the model
  // reads the table once per job, and compare with the renewals the unit sent
  task automatic check_window(string name, int seen_first, int replaced[$], int kept[$]);
    int seen[$];
    foreach (replaced[i]) begin
      int found[$];
      found = exp_hits.find_index() with (item == NUM_CTX + replaced[i]);
      foreach (found[k]) exp_hits.delete(found[k] - k);
    end
    foreach (kept[i]) kept[i] += NUM_CTX;
    kept.sort();
    seen = seen_hits[seen_first:$];
    seen.sort();
    if (seen != kept) begin
      errors++;
      $display("ERROR %s: renewals seen %s, expected %s", name, entry_list(seen), entry_list(kept));
    end else begin
      $display("  %s: renewals %s as expected", name, entry_list(seen));
    end
  endtask

  // Tombstones replaced between the ownership scan's read and the decision of a hit are not
  // renewed, at points through the window and at the last three hypotheses of a pass
  task automatic test_renew_window();
    job_t job;
    int   base;
    int   first;
    warm_up(5, 0);

    // Points in one job. The scan reads tombstones 0 to 31 with group 2 and 32 to 63 with
    // group 3, and a signature's hits are decided 9 cycles after the beat of its group three
    // hypotheses on.
    $display("  job with replacements through the window");
    new_job(job, 5, 1, 32'd5000);
    base = (2 * int'(job.start_chip)) % 2048;
    own_peak(job, 2, 20, 1);
    own_peak(job, 40, 50, 5);
    own_peak(job, 3, 80, 9);
    own_peak(job, 41, 110, 14);
    own_peak(job, 4, 140, 3);
    own_peak(job, 42, 170, 7);
    predict_owned(job, '{2, 40, 3, 41, 4, 42});
    first = seen_hits.size();
    send_evt(job);
    settle(pass_delay);
    send_span(job, 0, 0, 20, 2);
    place_after(1, 2, 5, 1, (base + 20) % 2048, "one cycle before the read, owning the peak");
    send_span(job, 20, 3, 50, 3);
    place_after(2, 40, 3, 2, 700, "in the first cycle after the read");
    send_span(job, 51, 0, 82, 3);
    place_after(0, 3, 3, 2, 710, "between the read and the decision");
    send_span(job, 83, 0, 113, 3);
    place_after(9, 41, 3, 2, 720, "in the cycle before the decision");
    send_span(job, 114, 0, 143, 0);
    place_after(10, 4, 3, 2, 730, "in the cycle of the decision");
    send_span(job, 143, 1, LAST_HYP, 3);
    send_end(job);
    settle(SETTLE_CYCLES);
    check_thr();
    settle(DRAIN_CYCLES);
    check_window("window points", first, '{40, 3, 41, 4}, '{2, 42});

    // The last three hypotheses of a pass wait for the next pass to be decided
    $display("  job with replacements between passes");
    new_job(job, 5, 0, 32'd6024);
    own_peak(job, 10, 45, 1);
    own_peak(job, 43, 46, 6);
    own_peak(job, 11, 47, 11);
    own_peak(job, 44, 100, 3);
    predict_owned(job, '{10, 43, 11, 44});
    first = seen_hits.size();
    send_evt(job);
    settle(pass_delay);
    send_span(job, 0, 0, 47, 3);
    place_after(2, 10, 3, 2, 740, "after the last read of the pass");
    place_after(300, 43, 3, 2, 750, "in the gap between passes");
    place_after(300, 11, 3, 2, 760, "before the next pass");
    send_span(job, 48, 0, LAST_HYP, 3);
    send_end(job);
    settle(SETTLE_CYCLES);
    check_thr();
    settle(DRAIN_CYCLES);
    check_window("between passes", first, '{10, 43, 11}, '{44});

    // The last pass of a job is decided by the flush after its end
    $display("  job with replacements at the job end");
    new_job(job, 5, 1, 32'd7048);
    own_peak(job, 12, 189, 2);
    own_peak(job, 45, 190, 7);
    own_peak(job, 13, 191, 12);
    own_peak(job, 46, 120, 4);
    predict_owned(job, '{12, 45, 13, 46});
    first = seen_hits.size();
    send_evt(job);
    settle(pass_delay);
    send_span(job, 0, 0, LAST_HYP, 3);
    place_after(2, 12, 3, 2, 770, "after the last read of the job");
    place_after(200, 45, 3, 2, 780, "before the job end");
    send_end(job);
    place_after(0, 13, 3, 2, 790, "with the job end");
    settle(SETTLE_CYCLES);
    check_thr();
    settle(DRAIN_CYCLES);
    check_window("job end", first, '{12, 45, 13}, '{46});
    check_all();
  endtask

  // Edge hypotheses and a plateau
  task automatic test_edges();
    job_t job;
    warm_up(9, 0);
    new_job(job, 9, 1, 32'd100);
    add_peak(job, 0, 1, PEAK);
    add_peak(job, 191, 14, PEAK + 5);
    run_job(job);
    check_all();
    expect_count(job.slot_num, 2);
    expect_cand(job.slot_num, 0, 14, 191);
    expect_cand(job.slot_num, 1, 1, 0);
  endtask

  task automatic test_plateau();
    job_t job;
    warm_up(10, 0);
    new_job(job, 10, 0, 32'd100);
    add_peak(job, 80, 11, PEAK);
    job.t[81][11] = PEAK;
    job.t[82][11] = PEAK / 2;
    add_peak(job, 120, 0, PEAK);
    add_peak(job, 120, 4, PEAK);
    run_job(job);
    check_all();
    expect_count(job.slot_num, 3);
    expect_cand(job.slot_num, 0, 11, 80);
    expect_cand(job.slot_num, 1, 0, 120);
    expect_cand(job.slot_num, 2, 4, 120);
  endtask

  // Two jobs in flight, passes interleaved, with slow release
  task automatic test_interleave();
    job_t first;
    job_t second;
    warm_up(1, 0);
    warm_up(2, 1);
    ready_pct  = 20;
    pass_delay = 900;
    for (int round = 0; round < 4; round++) begin
      new_job(first, 1, round % 2, 32'(2000 + round * 1024));
      new_job(second, 2, 1 - round % 2, 32'(2500 + round * 1024));
      for (int k = 0; k < 10; k++) begin
        add_peak(first, 5 + 18 * k, draw_range(0, 15), draw_range(PEAK / 2, PEAK));
        add_peak(second, 7 + 18 * k, draw_range(0, 15), draw_range(PEAK / 2, PEAK));
      end
      if (round < 2) run_pair(first, second);
      else run_mixed(first, second);
    end
    check_all();
  endtask

  // Carrier restart and block reset in mid-job
  task automatic test_restart();
    job_t job;
    warm_up(11, 0);
    new_job(job, 11, 1, 32'd3000);
    add_peak(job, 50, 3, PEAK);
    send_evt(job);
    send_hyps(job, 0, 100);
    cycle_idle();
    restart[11]     = 1'b1;
    job_abort.valid = 1'b1;
    job_abort.slot  = 1'(job.slot);
    cycle_idle();
    restart[11] = 1'b0;
    pm_noise_restart(11);
    exp_thr[11] = '0;
    settle(SETTLE_CYCLES);
    check_thr();
    $display("  carrier restart in mid-job done");

    // Restart from the first word again
    warm_up(11, 1);
    new_job(job, 11, 0, 32'd6000);
    add_peak(job, 50, 3, PEAK);
    run_job(job);
    check_all();

    // Reset the block in mid-job, then run a first job at once
    new_job(job, 12, 0, 32'd6000);
    send_evt(job);
    send_hyps(job, 0, 60);
    @(negedge clk);
    rst_n = 1'b0;
    stat  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      pm_noise_restart(c);
      exp_thr[c] = '0;
    end
    exp_cands.delete();
    seen_cands.delete();
    exp_hits.delete();
    seen_hits.delete();
    exp_quiet  = 0;
    seen_quiet = 0;
    check_thr();
    new_job(job, 12, 0, 32'd6000);
    run_job(job);
    new_job(job, 12, 1, 32'd7024);
    add_peak(job, 50, 3, PEAK);
    run_job(job);
    check_all();
    expect_count(job.slot_num, 1);
  endtask

  // Near-far rule. Every job of a carrier here follows the previous one by a word, as the slots
  // do, unless the case drops one.
  localparam int unsigned FAR_RATIO = 12'h200;

  // Run a job after the previous one of its carrier, in the other job state
  task automatic run_next(ref job_t job, input job_t last);
    job.carrier    = last.carrier;
    job.slot       = 1 - last.slot;
    job.start_chip = last.start_chip + nw_chips(last.nw);
    run_job(job);
  endtask

  // A job of the carrier was dropped, so the next one has no Tprev
  function automatic void note_drop(int carrier);
    exp_tprev[carrier] = 0;
  endfunction

  // Check the near-far threshold that the model side gave a job
  task automatic expect_near(ref job_t job, input longint unsigned th_near);
    if (exp_th_near[job.slot_num] != th_near) begin
      errors++;
      $display("ERROR job %0d: near-far threshold %0d, case needs %0d", job.slot_num,
               exp_th_near[job.slot_num], th_near);
    end
  endtask

  // Start a carrier with a quiet job
  task automatic far_start(ref job_t job, input int carrier, input int unsigned start_chip);
    cfg[carrier].nearfar = NEARFAR_W'(FAR_RATIO);
    new_job(job, carrier, 0, start_chip);
    run_job(job);
  endtask

  // Threshold from the previous job's largest statistic, owned and at the last hypothesis
  task automatic test_near_prev();
    job_t last;
    job_t job;
    job_t other;
    far_start(last, 3, 32'd20_000);

    $display("  largest statistic owned, at h 191 of signature 15");
    new_job(job, 3, 0, 0);
    add_peak(job, 191, 15, 2_000_000);
    add_peak(job, 40, 2, 100_000);
    set_owner(2, 3, 15, (2 * (20_000 + 1024) + 191) % 2048);
    run_next(job, last);
    expect_count(job.slot_num, 1);
    expect_cand(job.slot_num, 0, 2, 40);
    last = job;

    $display("  a job of another carrier in between");
    warm_up(8, 0);
    new_job(other, 8, 1, 32'd9_000);
    add_peak(other, 77, 4, 32'd4_000_000_000);
    run_job(other);

    $display("  threshold 2,000,000 * 0x200 >> 12 = 250,000");
    new_job(job, 3, 0, 0);
    add_peak(job, 20, 7, 200_000);
    add_peak(job, 60, 9, 300_000);
    add_peak(job, 100, 1, 250_000);
    add_peak(job, 140, 4, 250_001);
    run_next(job, last);
    expect_near(job, 250_000);
    expect_count(job.slot_num, 2);
    expect_cand(job.slot_num, 0, 9, 60);
    expect_cand(job.slot_num, 1, 4, 140);

    $display("  full-scale product, NEARFAR 0xfff and Tprev 4,000,000,000");
    far_start(last, 13, 32'd50_000);
    cfg[13].nearfar = 12'hfff;
    new_job(job, 13, 0, 0);
    add_peak(job, 100, 3, 32'd4_000_000_000);
    run_next(job, last);
    last = job;
    new_job(job, 13, 0, 0);
    add_peak(job, 50, 6, 32'd3_999_023_437);
    add_peak(job, 120, 11, 32'd3_999_023_438);
    run_next(job, last);
    expect_near(job, 64'd3_999_023_437);
    expect_count(job.slot_num, 1);
    expect_cand(job.slot_num, 0, 11, 120);
    check_all();
  endtask

  // Threshold from the live level of the carrier, and from the larger of the two
  task automatic test_near_live();
    job_t last;
    job_t job;
    far_start(last, 4, 32'd30_000);

    $display("  live level 1,600,000 over a small Tprev, threshold 200,000");
    live_cpre[4] = 32'd1_600_000;
    live_cpre[5] = 32'hffff_ffff;
    new_job(job, 4, 0, 0);
    add_peak(job, 30, 0, 190_000);
    add_peak(job, 70, 8, 200_001);
    add_peak(job, 110, 12, 200_000);
    add_peak(job, 150, 13, 3_000_000);
    run_next(job, last);
    expect_near(job, 200_000);
    expect_count(job.slot_num, 2);
    expect_cand(job.slot_num, 0, 13, 150);
    expect_cand(job.slot_num, 1, 8, 70);
    last = job;

    $display("  Tprev 3,000,000 over the live level, threshold 375,000");
    live_cpre[4] = 32'd1_000_000;
    new_job(job, 4, 0, 0);
    add_peak(job, 50, 3, 370_000);
    add_peak(job, 90, 5, 380_000);
    run_next(job, last);
    expect_near(job, 375_000);
    expect_count(job.slot_num, 1);
    expect_cand(job.slot_num, 0, 5, 90);
    last = job;

    $display("  live level 8,000,000 over Tprev, threshold 1,000,000");
    live_cpre[4] = 32'd8_000_000;
    new_job(job, 4, 0, 0);
    add_peak(job, 35, 9, 999_999);
    add_peak(job, 95, 10, 1_000_001);
    run_next(job, last);
    expect_near(job, 1_000_000);
    expect_count(job.slot_num, 1);
    expect_cand(job.slot_num, 0, 10, 95);
    live_cpre[4] = '0;
    live_cpre[5] = '0;
    check_all();
  endtask

  // NEARFAR 0 leaves the search rule as it was, whatever Tprev and the live level
  task automatic test_near_off();
    job_t last;
    job_t job;
    far_start(last, 6, 32'd40_000);
    cfg[6].nearfar = '0;
    new_job(job, 6, 0, 0);
    add_peak(job, 100, 3, 32'd4_000_000_000);
    run_next(job, last);
    last = job;
    live_cpre[6] = 32'hffff_ffff;
    new_job(job, 6, 0, 0);
    for (int k = 0; k < 10; k++)
      add_peak(job, 8 + 18 * k, draw_range(0, 15), draw_range(10_000, 400_000));
    run_next(job, last);
    expect_near(job, 0);
    expect_count(job.slot_num, 8);
    live_cpre[6] = '0;
    check_all();
  endtask

  // A restart in mid-job leaves no Tprev from before it
  task automatic test_near_restart();
    job_t last;
    job_t job;
    job_t next;
    far_start(last, 11, 32'd60_000);
    new_job(job, 11, 0, 0);
    add_peak(job, 50, 3, 2_000_000);
    run_next(job, last);
    last = job;

    $display("  restart in the middle of the following job");
    new_job(job, 11, 1 - last.slot, last.start_chip + 1024);
    send_evt(job);
    send_hyps(job, 0, 100);
    cycle_idle();
    restart[11]     = 1'b1;
    job_abort.valid = 1'b1;
    job_abort.slot  = 1'(job.slot);
    cycle_idle();
    restart[11] = 1'b0;
    pm_noise_restart(11);
    exp_thr[11] = '0;
    note_drop(11);
    settle(SETTLE_CYCLES);

    $display("  first job after the restart at the start that follows the old job");
    run_job(job);
    new_job(next, 11, 0, 0);
    add_peak(next, 40, 2, 100_000);
    add_peak(next, 80, 6, 200_000);
    run_next(next, job);
    expect_count(next.slot_num, 2);
    check_all();
  endtask

  // A job dropped, one never announced and a slot start off the slot grid leave no Tprev
  task automatic test_near_drop();
    job_t last;
    job_t job;
    far_start(last, 12, 32'd70_000);
    new_job(job, 12, 0, 0);
    add_peak(job, 50, 3, 2_000_000);
    run_next(job, last);
    last = job;

    $display("  the following job aborted");
    new_job(job, 12, 1 - last.slot, last.start_chip + 1024);
    send_evt(job);
    send_hyps(job, 0, 120);
    cycle_idle();
    job_abort.valid = 1'b1;
    job_abort.slot  = 1'(job.slot);
    cycle_idle();
    note_drop(12);
    settle(SETTLE_CYCLES);
    last = job;
    new_job(job, 12, 0, 0);
    add_peak(job, 40, 2, 100_000);
    add_peak(job, 80, 6, 200_000);
    run_next(job, last);
    expect_near(job, 0);
    expect_count(job.slot_num, 2);
    last = job;

    $display("  threshold 25,000 from Tprev 200,000, then a slot never announced");
    new_job(job, 12, 0, 0);
    add_peak(job, 20, 1, 24_000);
    add_peak(job, 60, 2, 26_000);
    add_peak(job, 150, 9, 2_000_000);
    run_next(job, last);
    expect_near(job, 25_000);
    expect_count(job.slot_num, 2);
    last = job;
    last.start_chip += 1024;
    note_drop(12);
    new_job(job, 12, 0, 0);
    add_peak(job, 40, 2, 100_000);
    add_peak(job, 80, 6, 200_000);
    run_next(job, last);
    expect_near(job, 0);
    expect_count(job.slot_num, 2);
    last = job;

    $display("  a slot start off the slot grid, as after a frame tick");
    last.start_chip += 37;
    note_drop(12);
    new_job(job, 12, 0, 0);
    add_peak(job, 100, 3, 20_000);
    run_next(job, last);
    expect_near(job, 0);
    expect_count(job.slot_num, 1);
    check_all();
  endtask

  // Restart swept over a release. Every point starts from reset with the same jobs and no
  // random gaps or stalls, so the release repeats cycle for cycle.
  localparam int RELEASE_CARRIER = 6;
  localparam int NEXT_CARRIER = 10;
  localparam int RELEASE_MARGIN = 6;

  int release_end_cycle;
  int release_kill_cycle;
  int release_start_cycle;
  int release_done_cycle;
  int release_at[$];
  int release_late;
  int release_job_drops;
  int drop_at[$];
  int drop_amount[$];
  int ref_drop_at[$];
  int ref_drop_amount[$];

  // Note the presentations and drop events of the released job and the first release of job
  // state 0
  always @(posedge clk) begin
    if (rst_n && (test_name == "restart_release" || test_name == "restart_drop")) begin
      if (cand.valid && int'(cand.carrier) == RELEASE_CARRIER) begin
        release_at.push_back(cycle);
        if (release_kill_cycle >= 0 && cycle > release_kill_cycle) release_late++;
      end
      if (drop_evt.valid && int'(drop_evt.carrier) == RELEASE_CARRIER) begin
        drop_at.push_back(cycle);
        drop_amount.push_back(int'(drop_evt.amount));
      end
      if (u_peak.release_valid && !u_peak.release_slot && release_start_cycle < 0) begin
        release_start_cycle = cycle;
      end
      if (u_peak.release_done && !u_peak.release_done_slot && release_done_cycle < 0) begin
        release_done_cycle = cycle;
      end
    end
  end

  // Reset the unit and the scoreboard
  task automatic reset_point(bit pair);
    @(negedge clk);
    rst_n = 1'b0;
    set_defaults();
    ready_pct = 100;
    gap_pct = 0;
    cfg[RELEASE_CARRIER].pair = pair;
    exp_cands.delete();
    seen_cands.delete();
    exp_hits.delete();
    seen_hits.delete();
    release_at.delete();
    drop_at.delete();
    drop_amount.delete();
    release_late        = 0;
    release_kill_cycle  = -1;
    release_start_cycle = -1;
    release_done_cycle  = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Run a job with no random timing
  task automatic run_fixed(ref job_t job);
    predict(job);
    send_evt(job);
    settle(pass_delay);
    send_hyps(job, 0, NUM_HYPS);
    send_end(job);
  endtask

  // Run one point, restarting the carrier given at the offset from the job end, or never for a
  // negative offset. Return the number of errors.
  task automatic release_point(int offset, int restart_carrier, ref job_t warm, ref job_t warm_next,
                               ref job_t job, ref job_t next, input int ref_at[$],
                               input string name);
    int first_errors;
    int kill_at;
    int expected;
    int drops_expected;
    int drops_before;
    int drops_late;
    first_errors = errors;
    reset_point(restart_carrier != RELEASE_CARRIER && offset >= 0);
    run_fixed(warm);
    settle(SETTLE_CYCLES);
    run_fixed(warm_next);
    settle(SETTLE_CYCLES);

    // Restart for one cycle, sampled at the edge the offset names
    release_job_drops = exp_drops[RELEASE_CARRIER];
    run_fixed(job);
    release_job_drops = exp_drops[RELEASE_CARRIER] - release_job_drops;
    release_end_cycle = cycle;
    if (offset >= 0) begin
      settle(offset);
      release_kill_cycle = cycle;
      restart[restart_carrier] = 1'b1;
      cycle_idle();
      restart[restart_carrier] = 1'b0;
      pm_noise_restart(restart_carrier);
      exp_thr[restart_carrier] = '0;
    end
    settle(100);

    // Check the release has ended and job state 0 is free
    if (u_peak.state_r[0] != 0 || u_peak.u_rank.state_r != 0 || u_peak.u_rank.pend_r[0]) begin
      errors++;
      $display("ERROR %s offset %0d: release not ended, job state %0d, release state %0d", name,
               offset, u_peak.state_r[0], u_peak.u_rank.state_r);
    end

    // Check the candidates presented up to the restart against the reference presentations
    kill_at  = (offset >= 0) ? offset : 1 << 30;
    expected = 0;
    foreach (ref_at[i]) if (ref_at[i] <= kill_at) expected++;
    if (offset >= 0) begin
      if (release_late != 0) begin
        errors++;
        $display("ERROR %s offset %0d: %0d candidates presented after the restart", name, offset,
                 release_late);
      end
      if (release_at.size() != expected + release_late) begin
        errors++;
        $display("ERROR %s offset %0d: %0d candidates presented, %0d expected before the restart",
                 name, offset, release_at.size(), expected);
      end
      for (int i = 0; i < release_at.size() && i < expected; i++) begin
        if (release_at[i] - release_end_cycle != ref_at[i]) begin
          errors++;
          $display("ERROR %s offset %0d: candidate %0d presented at %0d, reference %0d", name,
                   offset, i, release_at[i] - release_end_cycle, ref_at[i]);
        end
      end
      for (int i = 0; i < seen_cands[job.slot_num].size() && i < expected; i++) begin
        if (seen_cands[job.slot_num][i] != exp_cands[job.slot_num][i]) begin
          errors++;
          $display("ERROR %s offset %0d: candidate %0d differs from the model", name, offset, i);
        end
      end
      exp_cands.delete(job.slot_num);
      seen_cands.delete(job.slot_num);

      // Check the drops counted up to the restart against the reference, and none after it
      drops_expected = 0;
      foreach (ref_drop_at[i]) if (ref_drop_at[i] <= kill_at) drops_expected += ref_drop_amount[i];
      drops_before = 0;
      drops_late   = 0;
      foreach (drop_at[i]) begin
        if (drop_at[i] > release_kill_cycle) drops_late += drop_amount[i];
        else drops_before += drop_amount[i];
      end
      if (drops_late != 0) begin
        errors++;
        $display("ERROR %s offset %0d: %0d dropped candidates counted after the restart", name,
                 offset, drops_late);
      end
      if (drops_before != drops_expected) begin
        errors++;
        $display(
            "ERROR %s offset %0d: %0d dropped candidates counted before the restart, %0d expected",
            name, offset, drops_before, drops_expected);
      end
      exp_drops[RELEASE_CARRIER] += drops_expected - release_job_drops;
    end

    // Run the next job of the state and check every job left
    run_fixed(next);
    settle(SETTLE_CYCLES);
    check_thr();
    check_all();
    expect_count(next.slot_num, 2);
    if (errors != first_errors) begin
      $display("  %s offset %0d (kill at %0d): FAILED, %0d errors", name, offset,
               release_kill_cycle - release_end_cycle, errors - first_errors);
    end
  endtask

  // Run the reference point, then restart the carrier, then the secondary of a pair, at every
  // edge from before the release to after its end
  task automatic sweep_release(ref job_t warm, ref job_t warm_next, ref job_t job, ref job_t next,
                               input int need_cands, input int need_drops);
    int ref_at[$];
    int ref_drops;
    int first;
    int last;
    int failed;
    int points;

    // Reference run without a restart
    release_point(-1, RELEASE_CARRIER, warm, warm_next, job, next, ref_at, "reference");
    foreach (release_at[i]) ref_at.push_back(release_at[i] - release_end_cycle);
    ref_drop_at.delete();
    ref_drop_amount.delete();
    ref_drops = 0;
    foreach (drop_at[i]) begin
      ref_drop_at.push_back(drop_at[i] - release_end_cycle);
      ref_drop_amount.push_back(drop_amount[i]);
      ref_drops += drop_amount[i];
    end
    first = release_start_cycle - release_end_cycle;
    last  = release_done_cycle - release_end_cycle;
    $write("  reference: release from %0d to %0d cycles after the job end, candidates at", first,
           last);
    foreach (ref_at[i]) $write(" %0d", ref_at[i]);
    $write(", drop events at");
    foreach (ref_drop_at[i]) $write(" %0d (%0d)", ref_drop_at[i], ref_drop_amount[i]);
    $display("");
    if (ref_at.size() < need_cands || first < 0 || last <= first) begin
      errors++;
      $display("ERROR reference release has %0d candidates, case needs %0d or more", ref_at.size(),
               need_cands);
      return;
    end
    if (release_job_drops != need_drops || ref_drops != need_drops) begin
      errors++;
      $display("ERROR reference drops %0d, model %0d, case needs %0d", ref_drops,
               release_job_drops, need_drops);
      return;
    end

    // Restart at every edge around the release
    failed = 0;
    points = 0;
    for (int offset = first - RELEASE_MARGIN; offset <= last + RELEASE_MARGIN; offset++) begin
      int point_errors = errors;
      int presented = 0;
      int dropped = 0;
      foreach (ref_at[i]) if (ref_at[i] <= offset) presented++;
      foreach (ref_drop_at[i]) if (ref_drop_at[i] <= offset) dropped += ref_drop_amount[i];
      release_point(offset, RELEASE_CARRIER, warm, warm_next, job, next, ref_at, "carrier");
      release_point(offset, RELEASE_CARRIER + 1, warm, warm_next, job, next, ref_at, "secondary");
      points += 2;
      if (errors != point_errors) failed++;
      $display(
          "  restart at %0d, %0d candidates presented and %0d drops counted before it, %0d errors",
          offset, presented, dropped, errors - point_errors);
    end
    $display("  %0d points at %0d offsets, %0d offsets failed", points, points / 2, failed);
  endtask

  task automatic test_restart_release();
    job_t warm;
    job_t warm_next;
    job_t job;
    job_t next;

    // Two carriers warmed up in job state 1, then seven candidates in state 0, then two
    new_job(warm, RELEASE_CARRIER, 1, 32'd4000);
    new_job(warm_next, NEXT_CARRIER, 1, 32'd4100);
    new_job(job, RELEASE_CARRIER, 0, 32'd5024);
    for (int k = 0; k < 7; k++) add_peak(job, 8 + 27 * k, (3 * k + 1) % 16, PEAK + 5000 * k);
    new_job(next, NEXT_CARRIER, 0, 32'd5124);
    add_peak(next, 40, 2, PEAK);
    add_peak(next, 120, 9, PEAK / 2);
    sweep_release(warm, warm_next, job, next, 6, 0);
  endtask

  // Restart swept over releases with dropped candidates. The drops of the second job take two
  // events, of 255 and 9.
  task automatic test_restart_drop();
    job_t warm;
    job_t warm_next;
    job_t job;
    job_t next;

    // Two carriers warmed up in job state 1, then 13 candidates in state 0, then two
    new_job(warm, RELEASE_CARRIER, 1, 32'd4000);
    new_job(warm_next, NEXT_CARRIER, 1, 32'd4100);
    new_job(job, RELEASE_CARRIER, 0, 32'd5024);
    for (int k = 0; k < 12; k++) add_peak(job, 10 + 15 * k, (5 * k) % 16, PEAK + 1000 * k);
    add_peak(job, 40, 15, PEAK + 11_000);
    new_job(next, NEXT_CARRIER, 0, 32'd5124);
    add_peak(next, 40, 2, PEAK);
    add_peak(next, 120, 9, PEAK / 2);
    $display("  13 candidates, 8 released and 5 dropped");
    sweep_release(warm, warm_next, job, next, 8, 5);

    // Seventeen peaks on every signature
    new_job(job, RELEASE_CARRIER, 0, 32'd5024);
    for (int k = 0; k < 17; k++) begin
      for (int sig = 0; sig < NUM_SIGS; sig++) begin
        add_peak(job, 4 + 11 * k, sig, PEAK + 100 * (NUM_SIGS * k + sig));
      end
    end
    $display("  272 candidates, 8 released and 264 dropped");
    sweep_release(warm, warm_next, job, next, 8, 264);
  endtask

  initial begin
    cycle         = 0;
    errors        = 0;
    next_slot_num = 1;
    rng           = 64'h9e37_79b9_7f4a_7c15;
    cand_ready    = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "noise_xi10";
    set_defaults();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("peak_%s: start", test_name);
    case (test_name)
      "noise_xi10":      test_noise(8'h10);
      "noise_xi15":      test_noise(8'h18);
      "level_rise":      test_level_rise();
      "exclusion_edge":  test_exclusion_edge();
      "segment":         test_segment();
      "collision":       test_collision();
      "sidelobe":        test_sidelobe();
      "overflow":        test_overflow();
      "owned":           test_owned();
      "quiet_renew":     test_quiet_renew();
      "renew_burst":     test_renew_burst();
      "renew_replace":   test_renew_replace();
      "renew_window":    test_renew_window();
      "edges":           test_edges();
      "plateau":         test_plateau();
      "interleave":      test_interleave();
      "restart":         test_restart();
      "near_prev":       test_near_prev();
      "near_live":       test_near_live();
      "near_off":        test_near_off();
      "near_restart":    test_near_restart();
      "near_drop":       test_near_drop();
      "restart_release": test_restart_release();
      "restart_drop":    test_restart_drop();
      default: begin
        errors++;
        $display("ERROR unknown test %s", test_name);
      end
    endcase
    if (errors != 0) begin
      $display("FAIL peak_%s: %0d errors at cycle %0d", test_name, errors, cycle);
      $fatal(1, "test failed");
    end
    $display("PASS peak_%s at cycle %0d", test_name, cycle);
    $finish;
  end

endmodule
