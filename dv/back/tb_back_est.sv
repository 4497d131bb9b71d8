// Estimator testbench

module tb_back_est;
  import nd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned NORM_MSB = 30;
  localparam real HALF_TURN_LSB = 32768.0;
  // Allow 4 LSB of angle error. The rounded ATAN entries can add up to 3.36 LSB, and the last
  // rotation leaves up to 0.32 LSB.
  localparam real ANGLE_ERROR_LIMIT = 4.0;
  localparam int NUM_OCTAVES = 32;

  logic clk = 1'b0;
  logic rst_n;
  bit active;
  bit test_cordic;
  bit test_throughput;
  bit test_reset;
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
    active = test_cordic || test_throughput || test_reset;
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

  // Normalization shift as the algorithm specification gives it
  function automatic int reference_shift(longint x, longint y);
    int msb;
    msb = octave(x, y);
    if (msb < 0 || msb >= NORM_MSB) return 0;
    return NORM_MSB - msb;
  endfunction

  // Vectoring CORDIC on the normalized sum as the algorithm specification gives it
  function automatic int reference_freq(longint x_in, longint y_in);
    int atan_table[16] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0};
    longint x;
    longint y;
    longint phi;
    x = x_in <<< reference_shift(x_in, y_in);
    y = y_in <<< reference_shift(x_in, y_in);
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
    den = 2 * ontime - early - late;
    if (den <= 0) return 0;
    magnitude = (num < 0) ? -num : num;
    quotient  = (32 * magnitude) / den;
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
        (32'(e.ending) << 24);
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
    e.acc_dp_re = 32'(x);
    e.acc_dp_im = 32'(y);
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
  int accept_cycles[$];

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

  // Check the normalized sum at the CORDIC input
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

  task automatic add(longint x, longint y, longint early, longint ontime, longint late);
    ending_t e;
    e = random_ending(x, y, early, ontime, late);
    expected.push_back(reference_report(e, stimulus.size()));
    stimulus.push_back(e);
    scaled_x.push_back(x <<< reference_shift(x, y));
    scaled_y.push_back(y <<< reference_shift(x, y));
    stimulus_octave.push_back(octave(x, y));
    true_angle.push_back($atan2(real'(y), real'(x)) / $acos(-1.0) * HALF_TURN_LSB);
  endtask

  // Sum of a given magnitude and angle, rounded and clipped to 32 bits
  task automatic add_polar(real magnitude, real angle);
    real pi;
    longint x;
    longint y;
    pi = $acos(-1.0);
    x  = longint'($floor(magnitude * $cos(angle * pi) + 0.5));
    y  = longint'($floor(magnitude * $sin(angle * pi) + 0.5));
    if (x > 64'sd2147483647) x = 64'sd2147483647;
    if (y > 64'sd2147483647) y = 64'sd2147483647;
    if (x < -64'sd2147483648) x = -64'sd2147483648;
    if (y < -64'sd2147483648) y = -64'sd2147483648;
    add(x, y, 100, 200, 100);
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
    add(0, 0, 0, 0, 0);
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

    $display("tb_back_est: 3000 random endings");
    for (int n = 0; n < 3000; n++) begin
      longint x;
      longint y;
      longint ontime;
      int shift;
      shift = $urandom_range(0, 31);
      x = longint'($signed($urandom)) >>> shift;
      y = longint'($signed($urandom)) >>> $urandom_range(0, 31);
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
    for (int b = 0; b < 32; b++) begin
      add(-(64'sd1 <<< b), 0, 1, 2, 1);
      add(0, -(64'sd1 <<< b), 1, 2, 1);
      add((64'sd1 <<< b) - 1, 64'sd1 <<< (b / 2), 1, 2, 1);
    end
    ready_percent = 80;
    run_until_done(20000);

    $display("tb_back_est: angle error at magnitudes from 1 to 2^31, 125 sums an octave");
    for (int band = 0; band < 31; band++) begin
      for (int n = 0; n < 125; n++) begin
        add_polar(2.0 ** (real'(band) + random_unit()), 2.0 * random_unit() - 1.0);
      end
    end
    for (int n = 0; n < 125; n++) begin
      add_polar(2147483648.0, 2.0 * random_unit() - 1.0);
    end
    ready_percent = 90;
    run_until_done(100000);

    $display("tb_back_est: angles within 64 LSB of +-pi at every magnitude");
    for (int band = 0; band < 32; band++) begin
      for (int n = 0; n < 16; n++) begin
        real away;
        away = 64.0 * random_unit() / HALF_TURN_LSB;
        add_polar(2.0 ** (real'(band) + ((band < 31) ? random_unit() : 0.0)),
                  (n % 2 == 0) ? 1.0 - away : away - 1.0);
      end
      add(-(64'sd1 <<< band), (band % 2 == 0) ? 64'sd1 : -64'sd1, 1, 2, 1);
    end
    run_until_done(40000);
    report_accuracy();
  endtask

  // One ending every 8 cycles with no backpressure
  task automatic run_throughput();
    int span;
    int first_report;
    $display("tb_back_est: 64 endings offered back to back");
    ready_percent = 100;
    for (int n = 0; n < 64; n++) begin
      add(longint'($signed($urandom)), longint'($signed($urandom)), longint'($urandom),
          longint'($urandom), longint'($urandom));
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
      add(longint'($signed($urandom)), longint'($signed($urandom)), longint'($urandom),
          longint'($urandom), longint'($urandom));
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
      add(longint'($signed($urandom)), longint'($signed($urandom)), longint'($urandom),
          longint'($urandom), longint'($urandom));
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
      repeat (4) @(negedge clk);
      if (errors != 0) begin
        $fatal(1, "tb_back_est: %0d checks failed", errors);
      end
      $display("tb_back_est: PASS after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
