// Noise threshold testbench

module tb_noise;
  import nd_pkg::*;
  import nd_peak_pkg::*;

  // Noise estimator bench
  `include "noise_bench.svh"

  typedef int unsigned uint_t;
  typedef int unsigned grid_t[NUM_HYPS][NUM_SIGS];

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int SETTLE_CYCLES = 60;
  localparam int RANDOM_JOBS = 48;
  localparam longint unsigned STAT_MAX = 64'hffff_ffff;

  // Scoreboard
  string                      test_name;
  int                         errors;
  int                         cycle;
  longint unsigned            rng;
  thr_t                       exp_thr   [NUM_CARRIERS];
  logic            [XI_W-1:0] xi_used   [NUM_CARRIERS];
  grid_t                      grid;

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

  // Exponential statistic, the power of a complex Gaussian
  function automatic int unsigned draw_exp(real mean);
    real v;
    v = -mean * $ln((real'(draw() >> 8) + 1.0) / 16777217.0);
    if (v > 4.0e9) v = 4.0e9;
    return uint_t'($rtoi(v));
  endfunction

  // Threshold rule written out, min((N * XI) >> 4, 2^32 - 1)
  function automatic logic [STAT_W-1:0] scale_hand(logic [STAT_W-1:0] n, logic [XI_W-1:0] xi);
    longint unsigned product;
    product = (longint'(n) * longint'(xi)) >> 4;
    return (product > STAT_MAX) ? '1 : STAT_W'(product);
  endfunction

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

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
      exp_thr[c]     = '0;
      pm_noise_restart(c);
    end
    glb             = '0;
    glb.enable      = 1'b1;
    glb.exclusion   = 8'h30;
    glb.noise_shift = 3'd4;
    glb.noise_floor = 32'd1;
    job_evt         = '0;
    stat            = '0;
    job_end         = '0;
    job_abort       = '0;
  endtask

  // Drive one cycle
  task automatic cycle_idle();
    @(negedge clk);
    job_evt   = '0;
    stat      = '0;
    job_end   = '0;
    job_abort = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) restart[c] = 1'b0;
  endtask

  task automatic settle(int cycles);
    repeat (cycles) cycle_idle();
  endtask

  // Predict one job with the model
  task automatic predict(int c);
    for (int h = 0; h < NUM_HYPS; h++) begin
      for (int s = 0; s < NUM_SIGS; s++) pm_stat_set(h, s, grid[h][s]);
    end
    void'(pm_noise_update(
        c,
        int'(glb.exclusion),
        glb.noise_floor,
        int'(glb.noise_shift),
        int'(cfg[c].xi_cpre),
        int'(cfg[c].xi_cuw)
    ));
    exp_thr[c].valid = 1'b1;
    exp_thr[c].noise = pm_noise(c);
    exp_thr[c].cpre  = pm_scale(pm_noise(c), int'(cfg[c].xi_cpre));
    exp_thr[c].cuw   = pm_scale(pm_noise(c), int'(cfg[c].xi_cuw));
    exp_thr[c].ver   = pm_scale(pm_noise(c), int'(cfg[c].xi_ver));
    xi_used[c]       = cfg[c].xi_ver;
  endtask

  // Run one search job of the grid on carrier c
  task automatic run_job(int c, int slot);
    predict(c);
    cycle_idle();
    job_evt.valid   = 1'b1;
    job_evt.slot    = 1'(slot);
    job_evt.carrier = CARRIER_W'(c);
    job_evt.nw      = cfg[c].nw;
    settle(4);
    for (int h = 0; h < NUM_HYPS; h++) begin
      for (int g = 0; g < GROUPS; g++) begin
        cycle_idle();
        stat.valid = 1'b1;
        stat.slot  = 1'(slot);
        stat.h     = HYP_W'(h);
        stat.group = 2'(g);
        for (int i = 0; i < LANES; i++) stat.t[i] = grid[h][LANES*g+i];
      end
    end
    cycle_idle();
    job_end.valid = 1'b1;
    job_end.slot  = 1'(slot);
    settle(SETTLE_CYCLES);
  endtask

  function automatic void fill_const(int unsigned value);
    for (int h = 0; h < NUM_HYPS; h++) begin
      for (int s = 0; s < NUM_SIGS; s++) grid[h][s] = value;
    end
  endfunction

  function automatic void fill_exp(real mean);
    for (int h = 0; h < NUM_HYPS; h++) begin
      for (int s = 0; s < NUM_SIGS; s++) grid[h][s] = draw_exp(mean);
    end
  endfunction

  // Compare every carrier with the model and the written-out rule
  task automatic check_thr(string where);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (thr[c] !== exp_thr[c]) begin
        errors++;
        $display(
            "ERROR %s carrier %0d: seen valid %0d noise %0d cpre %0d cuw %0d ver %0d, expected valid %0d noise %0d cpre %0d cuw %0d ver %0d",
            where, c, thr[c].valid, thr[c].noise, thr[c].cpre, thr[c].cuw, thr[c].ver,
            exp_thr[c].valid, exp_thr[c].noise, exp_thr[c].cpre, exp_thr[c].cuw, exp_thr[c].ver);
      end
      if (thr[c].valid && thr[c].ver !== scale_hand(thr[c].noise, xi_used[c])) begin
        errors++;
        $display("ERROR %s carrier %0d: Th_ver %0d is not min((%0d * 0x%02h) >> 4, 2^32-1)", where,
                 c, thr[c].ver, thr[c].noise, xi_used[c]);
      end
    end
  endtask

  task automatic expect_value(string what, longint unsigned seen, longint unsigned expected);
    if (seen != expected) begin
      errors++;
      $display("ERROR %s: seen %0d, expected %0d", what, seen, expected);
    end else begin
      $display("  %s: %0d", what, seen);
    end
  endtask

  // Hand-worked thresholds, saturation and restart
  task automatic test_ver();
    $display("  constant statistic 1000 on carrier 0, XI_VER 0x2c");
    cfg[0].xi_ver = 8'h2c;
    fill_const(1000);
    run_job(0, 0);
    check_thr("constant");
    expect_value("carrier 0 noise", thr[0].noise, 1000);
    expect_value("carrier 0 Th_Cpre", thr[0].cpre, 3000);
    expect_value("carrier 0 Th_CUW", thr[0].cuw, 5000);
    expect_value("carrier 0 Th_ver", thr[0].ver, 2750);

    $display("  the same statistic on carrier 5 at the smallest XI_VER");
    cfg[5].xi_ver = 8'h01;
    run_job(5, 1);
    check_thr("smallest factor");
    expect_value("carrier 5 Th_ver", thr[5].ver, 62);

    $display("  XI_VER 0xff on a large estimate saturates Th_ver only");
    cfg[9].xi_ver  = 8'hff;
    cfg[9].xi_cpre = 8'h10;
    cfg[9].xi_cuw  = 8'h20;
    fill_const(300_000_000);
    run_job(9, 0);
    check_thr("saturation");
    expect_value("carrier 9 Th_ver", thr[9].ver, STAT_MAX);
    if (thr[9].cpre == STAT_MAX || thr[9].cuw == STAT_MAX) begin
      errors++;
      $display("ERROR carrier 9: Th_Cpre or Th_CUW saturated with factors 0x10 and 0x20");
    end

    $display("  a new XI_VER takes effect at the next estimate update");
    cfg[0].xi_ver = 8'h40;
    check_thr("before the update");
    fill_const(1000);
    run_job(0, 1);
    check_thr("after the update");
    expect_value("carrier 0 Th_ver", thr[0].ver, 4000);

    $display("  a restart clears the thresholds");
    cycle_idle();
    restart[9] = 1'b1;
    pm_noise_restart(9);
    exp_thr[9] = '0;
    settle(4);
    check_thr("restart");
    expect_value("carrier 9 Th_ver after restart", thr[9].ver, 0);
  endtask

  // Random factors and exponential noise on four carriers
  task automatic test_ver_random();
    real mean[4];
    mean = '{20_000.0, 1_000_000.0, 40_000_000.0, 600_000_000.0};
    for (int job = 0; job < RANDOM_JOBS; job++) begin
      int c;
      c = job % 4;
      cfg[c].xi_ver = 8'(draw_range(1, 255));
      cfg[c].xi_cpre = 8'(draw_range(1, 255));
      cfg[c].xi_cuw = 8'(draw_range(1, 255));
      fill_exp(mean[c]);
      run_job(c, job % 2);
      check_thr($sformatf("job %0d", job));
      if (job % 8 == 7) begin
        $display("  job %0d carrier %0d: noise %0d, XI_VER 0x%02h, Th_ver %0d, %0d errors", job, c,
                 thr[c].noise, cfg[c].xi_ver, thr[c].ver, errors);
      end
    end
  endtask

  initial begin
    cycle  = 0;
    errors = 0;
    rng    = 64'h2545_f491_4f6c_dd1d;
    if (!$value$plusargs("test=%s", test_name)) test_name = "noise_ver";
    set_defaults();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("peak_%s: start", test_name);
    case (test_name)
      "noise_ver":        test_ver();
      "noise_ver_random": test_ver_random();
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
