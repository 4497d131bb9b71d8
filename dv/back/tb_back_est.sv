// Estimator testbench

module tb_back_est;
  import nd_pkg::*;

  // Reference model
  import "DPI-C" function int est_model_freq(
    input longint x,
    input longint y
  );
  import "DPI-C" function int est_model_timing(
    input int h,
    input int unsigned early,
    input int unsigned ontime,
    input int unsigned late
  );
  import "DPI-C" function int unsigned est_model_word0(
    input int seq,
    input int carrier,
    input int sig,
    input int ending,
    input bit pair
  );

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned NORM_MSB = 30;
  localparam real HALF_TURN_LSB = 32768.0;
  // Allow 4 LSB of angle error. The rounded ATAN entries can add up to 3.36 LSB, and the last
  // rotation leaves up to 0.32 LSB.
  localparam real ANGLE_ERROR_LIMIT = 4.0;
  localparam int NUM_OCTAVES = 36;

  logic clk = 1'b0;
  logic rst_n;
  bit active;
  bit test_cordic;
  bit test_throughput;
  bit test_reset;
  bit test_wide;
  real wide_phi[14] = '{
      0.01,
      -0.01,
      0.05,
      -0.05,
      0.1,
      -0.1,
      0.14,
      -0.14,
      1.5,
      -1.5,
      1.65,
      -1.65,
      3.05,
      -3.05
  };
  int errors;
  int cycle;

  ending_t ending;
  logic ending_valid;
  logic ending_ready;
  logic [REPORT_W-1:0] report;
  logic report_valid;
  logic report_ready;

  nd_estimator u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ending      (ending),
      .i_ending_valid(ending_valid),
      .o_ending_ready(ending_ready),
      .o_report      (report),
      .o_report_valid(report_valid),
      .i_report_ready(report_ready)
  );

  initial begin
    test_cordic = $test$plusargs("back_est_cordic");
    test_throughput = $test$plusargs("back_est_throughput");
    test_reset = $test$plusargs("back_est_reset");
    test_wide = $test$plusargs("back_est_wide_sum");
    active = test_cordic || test_throughput || test_reset || test_wide;
    if (active) begin
      forever #5 clk = ~clk;
    end
  end

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("tb_back_est: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Octave of max(|x|, |y|), -1 for the zero vector
  function automatic int octave(longint x, longint y);
    longint magnitude;
    int msb;
    magnitude = ((x < 0) ? -x : x) | ((y < 0) ? -y : y);
    msb = -1;
    for (int b = 0; b < 63; b++) begin
      if (magnitude[b]) msb = b;
    end
    return msb;
  endfunction

  // Normalization as the algorithm specification gives it, a left shift up to bit 30 or an
  // arithmetic right shift down to it
  function automatic longint reference_scale(longint value, longint x, longint y);
    int msb;
    msb = octave(x, y);
    if (msb < 0) return value;
    if (msb <= NORM_MSB) return value <<< (NORM_MSB - msb);
    return value >>> (msb - NORM_MSB);
  endfunction

  // Vectoring CORDIC on the normalized sum as the algorithm specification gives it
  function automatic int reference_freq(longint x_in, longint y_in);
    int atan_table[16] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0};
    longint x;
    longint y;
    longint phi;
    if (x_in == 0 && y_in == 0) return 0;
    x = reference_scale(x_in, x_in, y_in);
    y = reference_scale(y_in, x_in, y_in);
    if (x < 0) begin
      phi = (y >= 0) ? 32768 : -32768;
      x   = -x;
      y   = -y;
    end else begin
      phi = 0;
    end
    for (int i = 0; i < 16; i++) begin
      longint x_shift;
      longint y_shift;
      x_shift = x >>> i;
      y_shift = y >>> i;
      if (y >= 0) begin
        x   = x + y_shift;
        y   = y - x_shift;
        phi = phi + atan_table[i];
      end else begin
        x   = x - y_shift;
        y   = y + x_shift;
        phi = phi - atan_table[i];
      end
    end
    return int'(phi) & 16'hffff;
  endfunction

  // Early-late interpolation as the algorithm specification gives it
  function automatic int reference_delta(longint early, longint ontime, longint late);
    longint num;
    longint den;
    longint magnitude;
    longint quotient;
    num = late - early;
    den = 2 * ontime + ((early > late) ? early : late) - 3 * ((early < late) ? early : late);
    if (den <= 0) return 0;
    magnitude = (num < 0) ? -num : num;
    quotient  = (32 * 3 * magnitude) / den;
    if (quotient > 32) quotient = 32;
    return (num < 0) ? -int'(quotient) : int'(quotient);
  endfunction

  // Report layout as the algorithm specification gives it
  function automatic logic [REPORT_W-1:0] reference_report(ending_t e, int seq);
    logic [7:0][31:0] words;
    int timing;
    timing = int'(e.h) * 64 + reference_delta(e.acc_early, e.acc_ontime, e.acc_late);
    words = '0;
    words[0] = 32'(seq & 16'hffff) | (32'(e.carrier) << 16) | (32'(e.sig) << 20) |
        (32'(e.ending) << 24) | (32'(e.pair) << 26);
    words[1] = 32'(e.slot_num) | (32'(timing & 16'hffff) << 16);
    words[2] = 32'(reference_freq(longint'(e.acc_dp_re), longint'(e.acc_dp_im))) |
        (32'(e.pw) << 16) | (32'(e.md) << 21) | (32'(e.m) << 26);
    words[3] = e.cpre;
    words[4] = e.cuw;
    words[5] = e.noise;
    words[6] = 32'(e.pos);
    return words;
  endfunction

  function automatic ending_t random_ending(longint x, longint y, longint early, longint ontime,
                                            longint late);
    ending_t e;
    e = '0;
    e.ctx = 6'($urandom);
    e.carrier = 4'($urandom);
    e.sig = 4'($urandom);
    e.ending = ($urandom_range(0, 1) == 0) ? END_PTI : END_MDP;

    // Mark about half the endings of even carriers as a pair's, without a draw of their own
    e.pair = e.ctx[0] && !e.carrier[0];
    e.m = seg_e'($urandom_range(0, 2));
    e.slot_num = 16'($urandom);
    e.h = 8'($urandom_range(0, 191));
    e.pos = 13'($urandom);
    e.pw = 5'($urandom_range(1, 16));
    e.md = 5'($urandom_range(0, 15));
    e.cpre = $urandom;
    e.cuw = $urandom;
    e.noise = $urandom;
    e.acc_early = 32'(early);
    e.acc_ontime = 32'(ontime);
    e.acc_late = 32'(late);
    e.acc_dp_re = ACC_DP_W'(x);
    e.acc_dp_im = ACC_DP_W'(y);
    return e;
  endfunction

  ending_t stimulus[$];
  logic [REPORT_W-1:0] expected[$];
  longint scaled_x[$];
  longint scaled_y[$];
  real true_angle[$];
  int stimulus_octave[$];
  real worst_error[NUM_OCTAVES];
  int measured[NUM_OCTAVES];
  int loads;
  int ready_percent;
  int accepted;
  int received;
  int hand_freq[int];
  int hand_delta[int];
  int accept_cycles[$];
  int pair_reports;

  // Compare the frequency of a report with the true angle of its sum, modulo a full turn
  function automatic void measure(int index, logic [15:0] freq);
    real error;
    int  band;
    band = stimulus_octave[index];
    if (band < 0) return;
    error = real'($signed(freq)) - true_angle[index];
    while (error > HALF_TURN_LSB) error -= 2.0 * HALF_TURN_LSB;
    while (error < -HALF_TURN_LSB) error += 2.0 * HALF_TURN_LSB;
    if (error < 0.0) error = -error;
    if (error > worst_error[band]) worst_error[band] = error;
    measured[band]++;
    check(error <= ANGLE_ERROR_LIMIT, $sformatf("report %0d angle off by %0.2f LSB", index, error));
  endfunction

  // Compare the frequency, timing and word 0 of a report with the reference model
  function automatic void check_model(int index, logic [REPORT_W-1:0] seen);
    ending_t e;
    int freq;
    int timing;
    int unsigned word0;
    e = stimulus[index];
    word0 = est_model_word0(index, int'(e.carrier), int'(e.sig), int'(e.ending), e.pair);
    check(seen[31:0] == word0, $sformatf("report %0d word 0 %h, model %h", index, seen[31:0], word0
          ));
    if (seen[26]) pair_reports++;
    freq   = est_model_freq(longint'(e.acc_dp_re), longint'(e.acc_dp_im));
    timing = est_model_timing(int'(e.h), e.acc_early, e.acc_ontime, e.acc_late);
    check(seen[64+:16] == 16'(freq) && seen[48+:16] == 16'(timing), $sformatf(
          "report %0d frequency %0d timing %0d, model %0d and %0d",
          index,
          $signed(
              seen[64+:16]
          ),
          $signed(
              seen[48+:16]
          ),
          16'(freq),
          16'(timing)
          ));
  endfunction

  // Check the normalized sum at the CORDIC input. A netlist has no u_cordic_first, so a gate
  // build (ND_GATE) checks the normalization only through the frequency of each report.
`ifndef ND_GATE
  always @(posedge clk) begin
    if (rst_n && u_dut.u_cordic_first.i_load) begin
      if (loads < scaled_x.size()) begin
        check(
            longint'(u_dut.u_cordic_first.i_x) == scaled_x[loads] &&
              longint'(u_dut.u_cordic_first.i_y) == scaled_y[loads],
            $sformatf(
            "ending %0d normalized to (%0d, %0d), expected (%0d, %0d)",
            loads,
            u_dut.u_cordic_first.i_x,
            u_dut.u_cordic_first.i_y,
            scaled_x[loads],
            scaled_y[loads]
            ));
      end else begin
        check(0, "CORDIC load without an ending");
      end
      loads++;
    end
  end
`endif

  // Drive endings and take reports once a cycle
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_back_est: watchdog expired after %0d cycles", cycle);
    end
    if (rst_n) begin
      ending_valid = (accepted < stimulus.size());
      if (ending_valid) ending = stimulus[accepted];
      report_ready = ($urandom_range(0, 99) < ready_percent);
      #1;
      if (ending_valid && ending_ready) begin
        accept_cycles.push_back(cycle);
        accepted++;
      end
      if (report_valid && report_ready) begin
        if (received < expected.size()) begin
          measure(received, report[64+:16]);
          check_model(received, report);
          if (hand_freq.exists(received)) begin
            check(report[64+:16] == 16'(hand_freq[received]), $sformatf(
                  "report %0d frequency %0d, worked out %0d",
                  received,
                  $signed(
                      report[64+:16]
                  ),
                  hand_freq[received]
                  ));
          end
          if (hand_delta.exists(received)) begin
            check(report[48+:16] == 16'(int'(stimulus[received].h) * 64 + hand_delta[received]),
                  $sformatf(
                  "report %0d timing %0d for h %0d, worked out delta %0d",
                  received,
                  $signed(
                      report[48+:16]
                  ),
                  stimulus[received].h,
                  hand_delta[received]
                  ));
          end
          if (report != expected[received]) begin
            errors++;
            $display("tb_back_est: FAIL report %0d\n  seen     %h\n  expected %h", received,
                     report, expected[received]);
          end
        end else begin
          check(0, "report without an ending");
        end
        received++;
      end
    end else begin
      ending_valid = 1'b0;
      report_ready = 1'b0;
    end
  end

  // Queue one ending with its expected report and reference values
  task automatic push_ending(ending_t e, longint x, longint y);
    expected.push_back(reference_report(e, stimulus.size()));
    stimulus.push_back(e);
    scaled_x.push_back(reference_scale(x, x, y));
    scaled_y.push_back(reference_scale(y, x, y));
    stimulus_octave.push_back(octave(x, y));
    true_angle.push_back($atan2(real'(y), real'(x)) / $acos(-1.0) * HALF_TURN_LSB);
  endtask

  task automatic add(longint x, longint y, longint early, longint ontime, longint late);
    push_ending(random_ending(x, y, early, ontime, late), x, y);
  endtask

  // Add one ending of a given carrier with the pair flag given
  task automatic add_flagged(int carrier, bit pair);
    ending_t e;
    longint  x;
    longint  y;
    x = random_part();
    y = random_part();
    e = random_ending(x, y, longint'($urandom), longint'($urandom), longint'($urandom));
    e.carrier = CARRIER_W'(carrier);
    e.pair = pair;
    push_ending(e, x, y);
  endtask

  // Clip to the 36-bit range of the on-time sum
  function automatic longint clip36(longint value);
    if (value > 64'sd34359738367) return 64'sd34359738367;
    if (value < -64'sd34359738368) return -64'sd34359738368;
    return value;
  endfunction

  // Sum of a given magnitude and angle, rounded and clipped to 36 bits
  task automatic add_polar(real magnitude, real angle);
    real pi;
    longint x;
    longint y;
    pi = $acos(-1.0);
    x  = clip36(longint'($floor(magnitude * $cos(angle * pi) + 0.5)));
    y  = clip36(longint'($floor(magnitude * $sin(angle * pi) + 0.5)));
    add(x, y, 100, 200, 100);
  endtask

  // Random 36-bit part, spread over every magnitude
  function automatic longint random_part();
    longint value;
    value = longint'({$urandom, $urandom}) >>> 28;
    return value >>> $urandom_range(0, 35);
  endfunction

  // Ending with a worked-out timing delta
  task automatic add_timing(longint early, longint ontime, longint late, int delta);
    hand_delta[stimulus.size()] = delta;
    add(64'sd2000000000, 64'sd2000000000, early, ontime, late);
  endtask

  function automatic real random_unit();
    return real'($urandom) / 4294967296.0;
  endfunction

  // Print the worst angle error of every octave of magnitude
  task automatic report_accuracy();
    real worst;
    worst = 0.0;
    for (int band = 0; band < NUM_OCTAVES; band++) begin
      if (measured[band] != 0) begin
        $display("tb_back_est: magnitude 2^%0d, %0d sums, worst angle error %0.2f LSB", band,
                 measured[band], worst_error[band]);
        if (worst_error[band] > worst) worst = worst_error[band];
      end
    end
    $display("tb_back_est: worst angle error %0.2f LSB of pi/32768, limit %0.2f", worst,
             ANGLE_ERROR_LIMIT);
    for (int band = 0; band < NUM_OCTAVES; band++) begin
      check(measured[band] != 0, $sformatf("no sum measured at magnitude 2^%0d", band));
    end
  endtask

  task automatic run_until_done(int limit);
    int start;
    start = cycle;
    while (received < stimulus.size() && cycle - start < limit) @(negedge clk);
    check(received == stimulus.size(), $sformatf("%0d of %0d reports", received, stimulus.size()));
  endtask

  // Directed angles and timing cases, then random ones, with report backpressure
  task automatic run_cordic();
    longint big;
    big = 64'sd2000000000;
    $display("tb_back_est: angles near 0");
    add(big, 0, 100, 200, 100);
    add(big, 1, 100, 200, 100);
    add(big, -1, 100, 200, 100);
    add(1, 0, 0, 0, 0);
    add(big, 12345, 0, 1, 0);
    $display("tb_back_est: angles near +-pi/2");
    add(0, big, 5, 10, 7);
    add(0, -big, 7, 10, 5);
    add(1, big, 1, 1, 1);
    add(-1, big, 1, 1, 1);
    add(-1, -big, 1, 1, 1);
    add(0, 1, 0, 0, 0);
    $display("tb_back_est: angles near +-pi, offsets near +-1/(2 M Tc)");
    add(-big, 0, 10, 20, 30);
    add(-big, 1, 10, 20, 30);
    add(-big, -1, 10, 20, 30);
    add(-big, 54321, 30, 20, 10);
    add(-big, -54321, 30, 20, 10);
    add(-64'sd2147483648, 0, 1, 2, 3);
    add(-64'sd2147483648, -64'sd2147483648, 1, 2, 3);
    add(64'sd2147483647, -64'sd2147483648, 1, 2, 3);
    add(-64'sd2147483648, 64'sd2147483647, 1, 2, 3);
    add(-1, 0, 0, 0, 0);
    add(-1, -1, 0, 0, 0);
    $display("tb_back_est: a zero on-time sum reports frequency 0");
    hand_freq[stimulus.size()] = 0;
    add(0, 0, 0, 0, 0);
    hand_freq[stimulus.size()] = 0;
    add(0, 0, 1000, 5000, 2000);
    hand_freq[stimulus.size()] = 0;
    add(0, 0, 64'd4294967295, 64'd4294967295, 64'd4294967295);

    $display("tb_back_est: timing rule on worked-out E, O and L");
    // Peak shape at f = 0, 1/4 and 1/2 of a half-chip, statistics in units of 2^-20
    add_timing(1, 4, 1, 0);
    add_timing(147456, 802816, 409600, 16);
    add_timing(409600, 802816, 147456, -16);
    add_timing(65536, 589824, 589824, 32);
    add_timing(589824, 589824, 65536, -32);
    // num 1000, den 9000, 96000 / 9000 = 10.67
    add_timing(1000, 5000, 2000, 10);
    add_timing(2000, 5000, 1000, -10);
    // den 10000 + 1001 - 3000 = 8001, 96 / 8001
    add_timing(1000, 5000, 1001, 0);
    // den -2000 and 0
    add_timing(1000, 0, 1000, 0);
    add_timing(0, 0, 0, 0);
    // 3 |num| = 300 above den 102
    add_timing(0, 1, 100, 32);
    // Full-scale statistics, 3 |num| = den = 3 (2^32 - 1)
    add_timing(0, 64'd4294967295, 64'd4294967295, 32);
    add_timing(64'd4294967295, 64'd4294967295, 0, -32);
    // den 3 (2^32 - 1) - 3 (2^32 - 2) = 3 = 3 |num|
    add_timing(64'd4294967295, 64'd4294967295, 64'd4294967294, -32);
    // den 2^33 - 1, 96 / den
    add_timing(1, 64'd4294967295, 0, 0);
    // den 2^33 - 2 + 2^31, 96 x 2^31 / den = 19.2
    add_timing(0, 64'd4294967295, 64'd2147483648, 19);
    add_timing(64'd2147483648, 64'd4294967295, 0, -19);

    $display("tb_back_est: timing cases");
    add(big, big, 64'd4294967295, 64'd4294967295, 0);
    add(big, big, 0, 64'd4294967295, 64'd4294967295);
    add(big, big, 64'd4294967295, 0, 64'd4294967295);
    add(big, big, 64'd4294967295, 64'd4294967295, 64'd4294967295);
    add(big, big, 100, 100, 99);
    add(big, big, 99, 100, 100);
    add(big, big, 1000, 1001, 1000);
    add(big, big, 0, 0, 1);
    add(big, big, 50, 100, 150);
    add(big, big, 150, 100, 50);
    add(big, big, 300, 1000, 700);
    add(big, big, 700, 1000, 300);
    ready_percent = 50;
    run_until_done(20000);

    $display("tb_back_est: reports of pairs and of single carriers");
    pair_reports = 0;
    add_flagged(6, 1'b1);
    add_flagged(6, 1'b0);
    add_flagged(14, 1'b1);
    add_flagged(15, 1'b0);
    run_until_done(5000);
    check(pair_reports == 2, $sformatf("%0d reports with the pair flag, 2 sent", pair_reports));

    $display("tb_back_est: 3000 random endings");
    for (int n = 0; n < 3000; n++) begin
      longint x;
      longint y;
      longint ontime;
      int shift;
      shift = $urandom_range(0, 31);
      x = random_part();
      y = random_part();
      ontime = longint'($urandom);
      if ($urandom_range(0, 1) == 0) begin
        longint early;
        longint late;
        early = ontime - longint'($urandom_range(0, 1000000));
        late  = ontime - longint'($urandom_range(0, 1000000));
        add(x, y, (early < 0) ? 0 : early, ontime, (late < 0) ? 0 : late);
      end else begin
        add(x, y, longint'($urandom), ontime, longint'($urandom));
      end
    end
    ready_percent = 70;
    run_until_done(100000);

    $display("tb_back_est: normalization edges");
    add(64'sd1073741824, 0, 1, 2, 1);
    add(64'sd1073741823, 0, 1, 2, 1);
    add(-64'sd1073741824, 0, 1, 2, 1);
    add(-64'sd1073741823, 5, 1, 2, 1);
    add(-64'sd536870912, 0, 1, 2, 1);
    add(-64'sd536870913, 0, 1, 2, 1);
    add(3, -64'sd536870912, 1, 2, 1);
    add(-2, -1, 1, 2, 1);
    add(-2, 1, 1, 2, 1);
    add(2, -2, 1, 2, 1);
    add(-64'sd2147483648, 1, 1, 2, 1);
    add(1, -64'sd2147483648, 1, 2, 1);
    add(64'sd2147483648, 0, 1, 2, 1);
    add(64'sd2147483649, -64'sd2147483649, 1, 2, 1);
    add(-64'sd4294967295, 64'sd3, 1, 2, 1);
    add(-64'sd4294967296, -64'sd4294967295, 1, 2, 1);
    add(64'sd34359738367, 64'sd34359738367, 1, 2, 1);
    add(-64'sd34359738368, 64'sd34359738367, 1, 2, 1);
    add(-64'sd34359738368, -64'sd34359738368, 1, 2, 1);
    add(64'sd34359738367, -64'sd31, 1, 2, 1);
    add(-64'sd17179869184, 64'sd1, 1, 2, 1);
    for (int b = 0; b < 36; b++) begin
      add(-(64'sd1 <<< b), 0, 1, 2, 1);
      add(0, -(64'sd1 <<< b), 1, 2, 1);
      add((64'sd1 <<< b) - 1, 64'sd1 <<< (b / 2), 1, 2, 1);
    end
    ready_percent = 80;
    run_until_done(20000);

    $display("tb_back_est: angle error at magnitudes from 1 to 2^35, 125 sums an octave");
    for (int band = 0; band < 35; band++) begin
      for (int n = 0; n < 125; n++) begin
        add_polar(2.0 ** (real'(band) + random_unit()), 2.0 * random_unit() - 1.0);
      end
    end
    for (int n = 0; n < 125; n++) begin
      add_polar(34359738367.0, 2.0 * random_unit() - 1.0);
    end
    ready_percent = 90;
    run_until_done(100000);

    $display("tb_back_est: angles within 64 LSB of +-pi at every magnitude");
    for (int band = 0; band < 36; band++) begin
      for (int n = 0; n < 16; n++) begin
        real away;
        away = 64.0 * random_unit() / HALF_TURN_LSB;
        add_polar(2.0 ** (real'(band) + ((band < 35) ? random_unit() : 0.0)),
                  (n % 2 == 0) ? 1.0 - away : away - 1.0);
      end
      add(-(64'sd1 <<< band), (band % 2 == 0) ? 64'sd1 : -64'sd1, 1, 2, 1);
    end
    run_until_done(40000);
    report_accuracy();
  endtask

  // On-time sum of a full-scale terminal at R 16, M 512 and N_W 4096. Every segment mantissa is
  // 127 e^(j l phi) at exponent 6, so each of the 7 DPDI terms of a word is near 2^26 and the
  // 16 words add to about 2^32.8. A 32-bit accumulator would clip a part at 2^31.
  task automatic add_full_scale(real phi);
    longint x;
    longint y;
    longint old_x;
    longint old_y;
    real old_error;
    x = 0;
    y = 0;
    old_x = 0;
    old_y = 0;
    for (int w = 1; w <= 16; w++) begin
      longint word_x;
      longint word_y;
      word_x = 0;
      word_y = 0;
      for (int l = 1; l < 8; l++) begin
        longint a;
        longint b;
        longint c;
        longint d;
        a = longint'($floor(127.0 * $cos(phi * real'(8 * w + l)) + 0.5));
        b = longint'($floor(127.0 * $sin(phi * real'(8 * w + l)) + 0.5));
        c = longint'($floor(127.0 * $cos(phi * real'(8 * w + l - 1)) + 0.5));
        d = longint'($floor(127.0 * $sin(phi * real'(8 * w + l - 1)) + 0.5));
        word_x += (a * c + b * d) <<< 12;
        word_y += (b * c - a * d) <<< 12;
      end
      x += word_x;
      y += word_y;
      old_x = clip32(old_x + word_x);
      old_y = clip32(old_y + word_y);
    end
    old_error = ($atan2(real'(old_y), real'(old_x)) - $atan2(real'(y), real'(x))) / $acos(-1.0) *
        HALF_TURN_LSB;
    $display("tb_back_est: phi %0.4f rad, sum (%0d, %0d), a 32-bit sum would be %0.1f LSB off",
             phi, x, y, old_error);
    add(x, y, 100, 200, 100);
  endtask

  function automatic longint clip32(longint value);
    if (value > 64'sd2147483647) return 64'sd2147483647;
    if (value < -64'sd2147483648) return -64'sd2147483648;
    return value;
  endfunction

  task automatic run_wide();
    real pi;
    pi = $acos(-1.0);
    $display("tb_back_est: full-scale terminal, one part past 2^31 and the other below");
    foreach (wide_phi[i]) add_full_scale(wide_phi[i]);
    $display("tb_back_est: both parts past 2^31, and the 36-bit extremes");
    for (int n = 0; n < 24; n++) add_full_scale(pi * (real'(n) + 0.5) / 12.0 - pi);
    add(-64'sd34359738368, -64'sd34359738368, 1, 2, 1);
    add(-64'sd34359738368, 64'sd34359738352, 1, 2, 1);
    add(64'sd34359738352, -64'sd2147483648, 1, 2, 1);
    ready_percent = 60;
    run_until_done(5000);
    for (int band = 0; band < NUM_OCTAVES; band++) begin
      if (measured[band] != 0) begin
        $display("tb_back_est: magnitude 2^%0d, %0d sums, worst angle error %0.2f LSB", band,
                 measured[band], worst_error[band]);
      end
    end
  endtask

  // One ending every 8 cycles with no backpressure
  task automatic run_throughput();
    int span;
    int first_report;
    $display("tb_back_est: 64 endings offered back to back");
    ready_percent = 100;
    for (int n = 0; n < 64; n++) begin
      add(random_part(), random_part(), longint'($urandom), longint'($urandom), longint'($urandom));
    end
    first_report = cycle;
    run_until_done(5000);
    span = accept_cycles[63] - accept_cycles[0];
    $display("tb_back_est: 64 endings accepted over %0d cycles, %0.2f cycles each", span,
             real'(span) / 63.0);
    for (int n = 8; n < 64; n++) begin
      check(accept_cycles[n] - accept_cycles[n-1] <= 8, $sformatf(
            "ending %0d accepted %0d cycles after the previous",
            n,
            accept_cycles[n] - accept_cycles[n-1]
            ));
    end
    $display("tb_back_est: last report %0d cycles after the first ending", cycle - first_report);
  endtask

  // Reset with endings in every stage, then check the sequence restarts
  task automatic run_reset();
    $display("tb_back_est: reset with endings in flight");
    ready_percent = 0;
    for (int n = 0; n < 10; n++) begin
      add(random_part(), random_part(), longint'($urandom), longint'($urandom), longint'($urandom));
    end
    repeat (40) @(negedge clk);
    check(accepted >= 3 && received == 0, "endings held in the pipeline");
    rst_n = 1'b0;
    ending_valid = 1'b0;
    repeat (2) begin
      @(negedge clk);
      #2;
      check(!ending_ready && !report_valid, "ready and valid low in reset");
    end
    stimulus.delete();
    expected.delete();
    scaled_x.delete();
    scaled_y.delete();
    true_angle.delete();
    stimulus_octave.delete();
    accepted = 0;
    received = 0;
    loads = 0;
    rst_n = 1'b1;
    $display("tb_back_est: eight endings after reset, sequence numbers from zero");
    ready_percent = 60;
    for (int n = 0; n < 8; n++) begin
      add(random_part(), random_part(), longint'($urandom), longint'($urandom), longint'($urandom));
    end
    run_until_done(2000);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    accepted = 0;
    received = 0;
    loads = 0;
    ready_percent = 100;
    ending_valid = 1'b0;
    ending = '0;
    report_ready = 1'b0;
    rst_n = 1'b0;
    if (active) begin
      void'($urandom(5));
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      if (test_cordic) run_cordic();
      if (test_throughput) run_throughput();
      if (test_reset) run_reset();
      if (test_wide) run_wide();
      repeat (4) @(negedge clk);
      if (errors != 0) begin
        $fatal(1, "tb_back_est: %0d checks failed", errors);
      end
      $display("tb_back_est: PASS after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
