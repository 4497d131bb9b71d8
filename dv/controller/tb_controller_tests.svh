// Multi-dwell controller test scenarios

// Per-test configuration before reset
task automatic configure_test();
  case (test_name)
    "reject": cfg[0].nmd = NMD_W'(1);
    "nmd0": cfg[0].nmd = NMD_W'(0);
    "cuw_md": begin
      cfg[0].nmd = NMD_W'(2);
      cfg[1].r   = R_W'(4);
      cfg[1].nmd = NMD_W'(1);
    end
    "all_busy": ready_percent = 30;
    "displace_race": cfg[0].nmd = NMD_W'(3);
    "random": begin
      ready_percent = 50;
      for (int c = 1; c < NUM_CARRIERS; c += 2) thr[c].ver = 32'd1600;
    end
    "ver_rule": thr[6].ver = 32'd1500;
    "dp_full": cfg[7].r = R_W'(16);
    "dup_order": begin
      sig_latency[5] = 60;
      sig_latency[6] = 60;
    end
    "sidelobe_write": begin
      sig_latency[5] = 160;
      sig_latency[6] = 30;
    end
    "nearfar_192": begin
      cfg[4].nearfar = 12'd410;
      cfg[5].nearfar = 12'd410;
    end
    "nearfar_new", "nearfar_old", "nearfar_first", "nearfar_off": begin
      if (test_name != "nearfar_off") begin
        for (int c = 3; c <= 7; c++) cfg[c].nearfar = 12'd410;
      end
      sig_latency[1] = (test_name == "nearfar_old") ? 30 : 120;
      sig_latency[2] = (test_name == "nearfar_old") ? 120 : 30;
      sig_latency[3] = 120;
      sig_latency[4] = 30;
      sig_latency[5] = 30;
      sig_latency[6] = 120;
    end
    "nearfar_miss": begin
      cfg[8].nearfar = 12'd51;
      cfg[8].nmd = NMD_W'(3);
    end
    "running": begin
      cfg[4].nearfar = 12'd410;
      sig_latency[3] = 30;
      sig_latency[4] = 120;
    end
    "live_cpre": begin
      cfg[2].nearfar = 12'd410;
      cfg[3].nmd = NMD_W'(0);
    end
    "nearfar_ending": begin
      for (int c = 3; c <= 9; c++) begin
        if (c != 7) cfg[c].nearfar = 12'd410;
      end
      thr[8].ver = 32'd200;
      sig_latency[1] = 120;
      sig_latency[2] = 30;
      sig_latency[3] = 30;
      sig_latency[4] = 120;
      sig_latency[5] = 60;
      sig_latency[6] = 30;
      sig_latency[7] = 120;
      sig_latency[8] = 30;
      sig_latency[9] = 120;
      sig_latency[10] = 30;
      sig_latency[11] = 120;
      sig_latency[12] = 40;
      sig_latency[13] = 41;
    end
    "weight_displace": begin
      for (int c = 0; c < 8; c += 2) pair_carriers(c);
    end
    "pair_restart": begin
      pair_carriers(0);
      pair_carriers(2);
    end
    "restart_cand": begin
      cfg[7].nmd = NMD_W'(0);
      pair_carriers(10);
    end
    "random_pair": begin
      ready_percent = 50;
      for (int c = 1; c < NUM_CARRIERS; c += 2) thr[c].ver = 32'd1600;
      for (int c = 0; c < 8; c += 2) pair_carriers(c);
    end
    "random_nearfar": begin
      ready_percent = 50;
      for (int c = 0; c < NUM_CARRIERS; c += 2) cfg[c].nearfar = 12'd1600;
      for (int c = 1; c < NUM_CARRIERS; c += 4) cfg[c].nearfar = 12'd400;
      for (int c = 1; c < NUM_CARRIERS; c += 2) thr[c].ver = 32'd1600;
    end
    default: ;
  endcase
endtask

// Pair a primary with its secondary, which takes the primary's configuration
task automatic pair_carriers(int primary);
  cfg[primary].pair = 1'b1;
  cfg[primary+1] = cfg[primary];
  thr[primary+1] = thr[primary];
endtask

// A paired secondary has no candidates of its own, so its share goes to the primary
function automatic int cand_carrier(int carrier);
  return (carrier % 2 == 1 && cfg[carrier].pair) ? carrier - 1 : carrier;
endfunction

// Compare two lists of context numbers
function automatic bit same_list(int seen[$], int planned[$]);
  if (seen.size() != planned.size()) return 1'b0;
  foreach (seen[i]) begin
    if (seen[i] != planned[i]) return 1'b0;
  end
  return 1'b1;
endfunction

// Restart a carrier into a configuration of its own
task automatic request_config(int carrier, carrier_cfg_t setting);
  restart_cfg.push_back(setting);
  restart_req.push_back(carrier);
endtask

// Release a candidate in the next cycle, from a given slot start
task automatic push_now(int carrier, int sig, int h, longint start_chip, string pattern,
                        bit direct = 0, int retire_delay = 10);
  push_cand(carrier, sig, h, 0, pattern, 3000, direct, retire_delay);
  cand_q[cand_q.size()-1].start_chip = start_chip;
  cand_q[cand_q.size()-1].send_chip  = 0;
endtask

// Set up the contexts of one allocation path. Rows 0 to 62 stay in their first word, and row 63
// ends (wait), becomes displaceable (displace) or stays (full). The owned path places the
// context that owns the candidate under test.
task automatic restart_fill(string path, int carrier, longint start_chip);
  longint now;
  bit ready;
  now = chip[0];
  if (path == "owned") begin
    push_now(carrier, 3, 40, start_chip, "PPPPPPPC");
  end else if (path != "free") begin
    for (int i = 0; i < NCTX - 1; i++) begin
      push_now(i / 8, i % 16, 10 + 20 * (i % 8), now, "PPPPPPPC");
    end
    if (path == "wait") push_now(7, 15, 150, now - 2 * nw_of(7), "M", 0, 16);
    else if (path == "displace") push_now(8, 0, 150, now - 2 * nw_of(8), "MPPPPPPC", 0, 16);
    else push_now(7, 15, 150, now, "PPPPPPPC");
  end

  // Wait for the last row to reach its state
  ready = 1'b0;
  for (int i = 0; i < 3000 && !ready; i++) begin
    @(posedge clk);
    if (path == "free") ready = 1'b1;
    else if (path == "owned") ready = m[0].live && exp_init_ctx.size() == 0;
    else if (path == "wait") ready = m[NCTX-1].killed;
    else if (path == "displace") ready = m[NCTX-1].live && m[NCTX-1].has_word;
    else ready = m[NCTX-1].live && exp_init_ctx.size() == 0;
  end
  if (!ready) fail($sformatf("%s path not set up", path));
endtask

// Present one candidate from a clean controller, in cycle 0, with a restart of a carrier in
// cycle offset, and check that a restart of its carrier from cycle 0 until it is accepted
// drops and counts it. The checks between edges wait half a cycle, after the edge's
// observation and before the next drive.
task automatic restart_point(string path, int carrier, int restart_carrier, bit with_restart,
                             int offset, output int accepted);
  longint start_chip;
  int drops_before;
  int alloc_before;
  int errors_before;
  int commits;
  int drops;
  int want_commits;
  int want_drops;
  bit during;
  string when;
  string verdict;
  controller_reset();
  rand_seed  = 11;
  ready_seed = 7;
  start_chip = chip[carrier] - chip[carrier] % nw_of(carrier);
  restart_fill(path, carrier, start_chip);
  drops_before = seen_drops;
  alloc_before = allocated;
  errors_before = errors;

  // Drive the candidate and the restart, and find the cycle of acceptance
  accepted = -1;
  @(posedge clk);
  #0.5;
  for (int j = (with_restart && offset < 0) ? offset : 0; j < 3000; j++) begin
    if (with_restart && j == offset) request_restart(restart_carrier, 1'b1);
    if (j == 0) push_now(carrier, 3, 40, start_chip, "PPPPPPPC", path == "owned");
    @(posedge clk);
    #0.5;
    if (j == 0 && !(cand_busy && cand.valid)) fail("candidate not presented in cycle 0");
    if (j >= 0 && accepted < 0 && !cand_busy) accepted = j;
    if (accepted >= 0 && j >= accepted + 4 && (!with_restart || j >= offset + 4)) break;
  end
  if (accepted < 0) fail($sformatf("%s candidate never accepted", path));

  // Expect a drop for a restart of its own carrier from presentation to acceptance
  during = with_restart && restart_carrier == carrier && offset >= 0 && offset <= accepted;
  want_commits = (path == "full" || path == "owned") ? 0 : 1;
  want_drops = (path == "full") ? 1 : 0;
  if (path == "owned" && with_restart && restart_carrier == carrier && offset < 0) begin
    want_commits = 1;
  end
  if (during) begin
    want_commits = 0;
    want_drops   = 1;
  end
  commits = allocated - alloc_before;
  drops   = seen_drops - drops_before;
  if (commits != want_commits || drops != want_drops) begin
    fail($sformatf(
         {
           "%s candidate of %0d, restart of %0d in cycle %0d, accepted in %0d: ",
           "%0d contexts %0d drops, expected %0d %0d"
         },
         path,
         carrier,
         restart_carrier,
         offset,
         accepted,
         commits,
         drops,
         want_commits,
         want_drops
         ));
  end
  if (exp_drops != seen_drops || exp_init_ctx.size() != 0) begin
    fail($sformatf(
         "%s point: model drops %0d, seen %0d, %0d contexts expected and not started",
         path,
         exp_drops,
         seen_drops,
         exp_init_ctx.size()
         ));
  end
  when = !with_restart ? "no restart" :
      $sformatf("restart of %0d in cycle %0d", restart_carrier, offset);
  verdict = (errors == errors_before) ? "passed" : "FAILED";
  $display("tb_controller: restart_cand: %s",
           $sformatf("%s candidate of %0d, %s, accepted in %0d: %0d contexts, %0d drops, %s", path,
                     carrier, when, accepted, commits, drops, verdict));
endtask

// Sweep a restart over every cycle from one before presentation to one after acceptance
task automatic restart_sweep(string path, int carrier, int restart_carrier);
  int baseline;
  int accepted;
  restart_point(path, carrier, restart_carrier, 1'b0, 0, baseline);
  for (int offset = -1; offset <= baseline + 1; offset++) begin
    restart_point(path, carrier, restart_carrier, 1'b1, offset, accepted);
  end
endtask

// Fill every tombstone from a clean controller, then restart carrier 9 a number of cycles from
// the decision of the CUW word that ends its context. A restart up to that cycle ends the
// context as a reject and leaves every tombstone of the other carriers in place. A later one
// follows a PTI ending, whose tombstone replaces the earliest placed.
task automatic restart_tomb_point(int offset);
  int pti_before;
  int reject_before;
  int reports_before;
  int started_before;
  int reconfigured_before;
  int ends_before;
  int errors_before;
  int want_pti;
  int want_reject;
  int want_contexts;
  bit reject;
  controller_reset(1'b1);
  rand_seed = 11;
  ready_seed = 7;
  pti_before = cnt_pti;
  reject_before = cnt_reject;
  reports_before = reports;
  started_before = started;
  reconfigured_before = reasons[int'(REASON_RECONFIGURED)];
  ends_before = seen_ends[9];
  errors_before = errors;
  word_restart_ending = 1'b0;
  word_restart_tombs = 0;

  // Place the tombstones, the context of carrier 9, and a probe of each tombstone
  for (int i = 0; i < NTOMB; i++) begin
    push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 1, "C");
  end
  push_cand(9, 0, 20, 2, "C", 3000, 0, 10, 0, 200);
  for (int i = 0; i < NTOMB; i++) begin
    push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 3, "C", 3000, 0, 10, 0, 300);
  end
  word_restart_offset  = offset;
  word_restart_carrier = 9;
  drain();

  // Check the point was reached, then its endings, reports and probes
  reject = offset <= 0;
  want_pti = reject ? NTOMB : NTOMB + 2;
  want_reject = reject ? 1 : 0;
  want_contexts = reject ? NTOMB + 1 : NTOMB + 2;
  if (word_restart_carrier >= 0) fail("carrier 9 was not restarted");
  if (word_restart_ending != (offset == 0)) begin
    fail($sformatf(
         "restart %0d cycles from the word decision met a word ending: %0d",
         offset,
         word_restart_ending
         ));
  end
  if (word_restart_tombs != NTOMB) begin
    fail($sformatf(
         "%0d tombstones valid at the restart, the case needs %0d", word_restart_tombs, NTOMB));
  end
  if (cnt_pti - pti_before != want_pti || cnt_reject - reject_before != want_reject ||
      reports - reports_before != want_pti ||
      reasons[int'(REASON_RECONFIGURED)] - reconfigured_before != want_reject ||
      seen_ends[9] - ends_before != 1 || started - started_before != want_contexts) begin
    fail($sformatf(
         {
           "restart %0d cycles from the word decision: PTI %0d reject %0d reports %0d ",
           "reconfigured %0d carrier 9 endings %0d contexts %0d, expected %0d %0d %0d %0d 1 %0d"
         },
         offset,
         cnt_pti - pti_before,
         cnt_reject - reject_before,
         reports - reports_before,
         reasons[int'(REASON_RECONFIGURED)] - reconfigured_before,
         seen_ends[9] - ends_before,
         started - started_before,
         want_pti,
         want_reject,
         want_pti,
         want_reject,
         want_contexts
         ));
  end
  if (cnt_pti != exp_pti || cnt_mdp != exp_mdp || cnt_reject != exp_reject ||
      seen_drops != exp_drops) begin
    fail($sformatf("restart %0d cycles from the word decision: counts differ from the model", offset
         ));
  end
  $display("tb_controller: restart_tomb: restart %0d cycles from the word decision, %0d %s, %s",
           offset, started - started_before, "contexts started",
           (errors == errors_before) ? "passed" : "FAILED");
endtask

// Stimulus of each test
task automatic run_test();
  case (test_name)
    "pti": begin
      push_cand(0, 3, 40, 1, "PPPPPPPC");
      drain();
      expect_counts(1, 0, 0, 0);
    end
    "mdp": begin
      push_cand(0, 3, 40, 1, "PSSLPPPM");
      drain();
      expect_counts(0, 1, 0, 0);
    end
    "reject": begin
      push_cand(0, 4, 17, 1, "PMM");
      drain();
      expect_counts(0, 0, 1, 0);
      expect_reason(REASON_MISSED, 1);
    end
    "nmd0": begin
      push_cand(0, 4, 17, 1, "M");
      drain();
      expect_counts(0, 0, 1, 0);
      expect_reason(REASON_MISSED, 1);
    end
    "cuw_md": begin
      push_cand(0, 9, 120, 1, "PMMPPPPC");
      push_cand(1, 9, 120, 1, "PMPC");
      drain();
      expect_counts(2, 0, 0, 0);
    end
    "late_find": begin
      push_cand(0, 11, 33, 2, "PPPPPPC");
      drain();
      expect_counts(1, 0, 0, 0);
    end
    "same_sig": begin
      push_cand(0, 6, 40, 1, "PPPPPPPC");
      push_cand(0, 6, 60, 1, "PPPPPPPC");
      push_cand(0, 6, 41, 1, "PPPPPPPC", 3000, 0, 10, 0, 200);
      drain();
      expect_counts(2, 0, 0, 0);
      if (suppressed != 1) fail("the candidate one half-chip away was not suppressed");
    end
    "collision": begin
      push_cand(2, 5, 80, 1, "PPPPPPPC");
      push_cand(2, 9, 80, 1, "PPPPPPPC");
      drain();
      expect_counts(2, 0, 0, 0);
      expect_reason(REASON_DUPLICATE, 0);
    end
    "sidelobe": begin
      push_cand(2, 5, 80, 1, "PPPPPPPC");
      push_cand(2, 6, 81, 1, "PPPPPPPC", 1100);
      drain();
      expect_counts(1, 0, 1, 0);
      expect_reason(REASON_DUPLICATE, 1);
    end
    "ver_rule": begin
      // Cpre statistics between Th_ver 700 and Th_Cpre 1000 pass rule 4
      push_cand(0, 3, 40, 1, "PPPPPPPC", 850);

      // Above Th_Cpre 1000 but not above Th_ver 1500 they are misses
      push_cand(6, 3, 40, 1, "PPPC", 1200);
      drain();
      expect_counts(1, 0, 1, 0);
      expect_reason(REASON_MISSED, 1);
      if (last_ending.carrier != 0 || last_ending.pw != PW_W'(8) || last_ending.cpre < 850 ||
          last_ending.cpre >= 950) begin
        fail($sformatf(
             "PTI ending of carrier %0d with pw %0d and Cpre level %0d",
             last_ending.carrier,
             last_ending.pw,
             last_ending.cpre
             ));
      end
    end
    "dp_full": begin
      // Sixteen full-scale on-time sums, 15 passing words and the PTI word
      push_cand(7, 2, 60, 1, "FFFFFFFFFFFFFFFX");
      drain();
      expect_counts(1, 0, 0, 0);
      if (last_ending.acc_dp_re != -36'sh8_0000_0000 || last_ending.acc_dp_im != 36'sh7_ffff_fff0)
      begin
        fail($sformatf(
             "on-time sum %0d %0d, expected -2^35 and 16 x (2^31 - 1)",
             last_ending.acc_dp_re,
             last_ending.acc_dp_im
             ));
      end
    end
    "dup_order": begin
      // Both second words end at one chip and reach the controller back to back. Context 0's
      // ends context 1 as a duplicate, so context 1's PTI word that follows is discarded.
      push_cand(2, 5, 80, 1, "PSPPPPPC");
      push_cand(2, 6, 81, 1, "PC");
      drain();
      expect_counts(1, 0, 1, 0);
      expect_reason(REASON_DUPLICATE, 1);
    end
    "sidelobe_write": begin
      // Raise SIDELOBE between the first and second word ends and restore it between the two
      // second word ends. Context 6 ends its words first and is checked against the value
      // context 5 scaled at its own first word end, so neither ends as a duplicate.
      push_cand(2, 5, 80, 1, "PPPPPPPC");
      push_cand(2, 6, 81, 1, "PPPPPPPC", 1700);
      wait_chip(2, 3 * 1024 + 500);
      glb.sidelobe = 8'hc0;
      $display("[%0d] tb: SIDELOBE 0xc0", cycle);
      wait_chip(2, 4 * 1024 + 95);
      glb.sidelobe = SIDELOBE;
      $display("[%0d] tb: SIDELOBE 0x%02h", cycle, SIDELOBE);
      drain();
      expect_counts(2, 0, 0, 0);
      expect_reason(REASON_DUPLICATE, 0);
    end
    "timeout": begin
      push_cand(3, 1, 10, 1, "PPPPPPPC");
      wait_chip(3, 4 * 1024 + 300);
      stopped[3] = 1'b1;
      $display("[%0d] tb: carrier 3 samples stop", cycle);
      drain(20000);
      expect_counts(0, 0, 1, 0);
      expect_reason(REASON_TIMEOUT, 1);
    end
    "tomb_race": begin
      push_cand(4, 2, 50, 1, "PPPPPPPC");
      push_cand(4, 2, 50, 8, "PPPPPPPC", 3000, 0, 10, 0, 1024 + 400);
      push_cand(4, 2, 51, 8, "PPPPPPPC", 3000, 1, 10, 0, 1024 + 420);
      push_cand(4, 2, 50, 12, "MM");
      drain();
      expect_counts(1, 0, 1, 0);
      if (suppressed != 2) fail("the late search results of the preamble were not suppressed");
    end
    "tomb_renew": begin
      push_cand(5, 7, 30, 1, "PPC");
      for (int k = 4; k <= 8; k++) push_cand(5, 7, 30, k, "PPPPPPPC", 3000, 0, 10, 0, 300);
      push_cand(5, 7, 30, 11, "MM", 3000, 0, 10, 0, 300);
      drain();
      expect_counts(1, 0, 1, 0);
      if (suppressed != 5) fail("candidates of the same preamble were not all suppressed");
    end
    "tomb_free": begin
      // Fill every tombstone, clear the eight of carrier 5, then place eight more
      for (int i = 0; i < NTOMB; i++) begin
        push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 1, "C");
      end
      for (int k = 0; k < 8; k++) push_cand(9, k, 20 + 20 * k, 2, "C", 3000, 0, 10, 0, 200);

      // Probe the tombstones of the other carriers, which must all still be in place
      for (int i = 0; i < NTOMB; i++) begin
        if (i / 8 != 5) push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 3, "C", 3000, 0, 10, 0, 300);
      end
      wait_chip(0, 3 * 1024 + 250);
      request_restart(5, 1'b1);
      drain();
      expect_counts(NTOMB + 8, 0, 0, 0);
      if (suppressed != NTOMB - 8) begin
        fail($sformatf("%0d probes suppressed, the case needs %0d", suppressed, NTOMB - 8));
      end
    end
    "restart_tomb": begin
      for (int offset = -2; offset <= 2; offset++) restart_tomb_point(offset);
    end
    "tomb_evict": begin
      // Fill every tombstone, then one more replaces the earliest placed
      for (int i = 0; i < NTOMB; i++) begin
        push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 1, "C");
      end
      push_cand(9, 0, 20, 2, "C", 3000, 0, 10, 0, 200);
      for (int i = 0; i < NTOMB; i++) begin
        push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 3, "C", 3000, 0, 10, 0, 300);
      end
      drain();
      expect_counts(NTOMB + 2, 0, 0, 0);
      if (suppressed != NTOMB - 1) begin
        fail($sformatf("%0d probes suppressed, the case needs %0d", suppressed, NTOMB - 1));
      end
    end
    "kill_dup": begin
      push_cand(6, 1, 70, 1, "PPPPPPPC");
      push_cand(6, 2, 70, 1, "PPPPPPPC", 1100, 0, 800, 1);
      push_cand(7, 3, 20, 2, "MM", 3000, 0, 10, 0, 300);
      push_cand(7, 3, 90, 3, "MM", 3000, 0, 10, 0, 300);
      drain();
      expect_counts(1, 0, 3, 0);
      expect_reason(REASON_DUPLICATE, 1);
      if (late_words != 1) fail("the late word was not sent");
    end
    "kill_timeout": begin
      push_cand(8, 1, 70, 1, "PPPPPPPC", 3000, 0, 3000, 1);
      wait_chip(8, 3 * 1024 + 300);
      stopped[8] = 1'b1;
      $display("[%0d] tb: carrier 8 samples stop", cycle);
      wait_cycles(9 * 1024);
      push_cand(9, 3, 20, 9, "MM", 3000, 0, 10, 0, 0);
      drain();
      expect_counts(0, 0, 2, 0);
      expect_reason(REASON_TIMEOUT, 1);
      if (late_words != 1) fail("the late word was not sent");
    end
    "kill_reconfig": begin
      push_cand(10, 1, 70, 1, "PPPPPPPC", 3000, 0, 800, 1);
      push_cand(12, 1, 70, 1, "PPPPPPPC", 3000, 0, 800, 1);
      wait_chip(10, 3 * 1024 + 500);
      request_restart(10, 1'b1);
      request_restart(12, 1'b0);
      wait_cycles(20);
      push_cand(11, 3, 20, 3, "MM", 3000, 0, 10, 0, 0);
      drain();
      expect_counts(0, 0, 3, 0);
      expect_reason(REASON_RECONFIGURED, 1);
      expect_reason(REASON_DISABLED, 1);
      if (late_words != 2) fail("the late words were not sent");
    end
    "all_busy": begin
      for (int i = 0; i < NCTX; i++) begin
        push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 1, "PPPPPPPC");
      end
      push_cand(9, 0, 100, 1, "PPPPPPPC");
      drain(60000);
      expect_counts(NCTX, 0, 0, 1);
    end
    "displace": begin
      // Fill every context, the last one missing its first word, then offer two more
      for (int i = 0; i < NCTX - 1; i++) begin
        push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 1, "PPPPPPPC");
      end
      push_cand(7, 15, 150, 1, "MPPPPPPC");
      push_cand(9, 0, 100, 1, "PPPPPPPC", 3000, 0, 10, 0, 1300);
      push_cand(9, 1, 120, 1, "PPPPPPPC", 3000, 0, 10, 0, 1300);
      drain(60000);
      expect_counts(NCTX, 0, 1, 1);
      expect_reason(REASON_DISPLACED, 1);
      if (displaced_q.size() != 1 || displaced_q[0] != NCTX - 1) begin
        fail("the context that missed its first word was not the one displaced");
      end
    end
    "displace_wait": begin
      // The last context ends while its number is still held, so the candidate waits for it
      // and the one after it finds every context taken
      for (int i = 0; i < NCTX - 1; i++) begin
        push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 1, "PPPPPPPC");
      end
      push_cand(7, 15, 150, 1, "MM", 3000, 0, 3000);
      push_cand(9, 0, 100, 1, "PPPPPPPC", 3000, 0, 10, 0, 2300);
      push_cand(9, 1, 120, 1, "PPPPPPPC", 3000, 0, 10, 0, 2300);
      drain(60000);
      expect_counts(NCTX, 0, 1, 1);
      expect_reason(REASON_DISPLACED, 0);
      expect_reason(REASON_MISSED, 1);
      if (allocated != NCTX + 1) fail("the candidate did not wait for the ended context");
    end
    "displace_guard": begin
      // Contexts 0 to 31 pass their first word and then miss, and 32 to 63 start a slot later
      for (int i = 0; i < NCTX / 2; i++) begin
        push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 1, "PMPPPPPC");
      end
      for (int i = NCTX / 2; i < NCTX; i++) begin
        push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 2,
                  (i == 40 || i == 50) ? "MPPPPPPC" : "PPPPPPPC");
      end

      // Offer one while the late contexts are in their first word, then three after it
      push_cand(9, 0, 100, 2, "PPPPPPPC", 3000, 0, 10, 0, 300);
      push_cand(9, 1, 120, 3, "PPPPPPPC", 3000, 0, 10, 0, 300);
      push_cand(9, 2, 140, 3, "PPPPPPPC", 3000, 0, 10, 0, 300);
      push_cand(9, 3, 160, 3, "PPPPPPPC", 3000, 0, 10, 0, 300);
      drain(60000);
      expect_counts(NCTX, 0, 2, 2);
      expect_reason(REASON_DISPLACED, 2);
      if (displaced_q.size() != 2 || displaced_q[0] != 40 || displaced_q[1] != 50) begin
        fail("contexts 40 and 50 were not displaced in that order");
      end
    end
    "displace_race": begin
      // Contexts 3 to 5 miss their first word. A candidate arrives with the second word of
      // context 3, which passes, and another with the third word of context 5, which misses.
      for (int i = 0; i < NCTX; i++) begin
        push_cand(
            i / 8, i % 16, 10 + 20 * (i % 8), 1,
            (i == 3) ? "MPPPPPPC" : (i == 4) ? "MMPPPPPC" : (i == 5) ? "MMMPPPPC" : "PPPPPPPC");
      end
      push_cand(9, 0, 100, 1, "PPPPPPPC");
      race_last(3, 2);
      push_cand(9, 1, 120, 1, "PPPPPPPC");
      race_last(5, 3);
      drain(60000);
      expect_counts(NCTX, 0, 2, 0);
      expect_reason(REASON_DISPLACED, 2);
      if (displaced_q.size() != 2 || displaced_q[0] != 4 || displaced_q[1] != 5) begin
        fail("contexts 4 and 5 were not displaced in that order");
      end
    end
    "displace_restart": begin
      // The candidate waits for an ended context, and its carrier restarts meanwhile
      for (int i = 0; i < NCTX - 1; i++) begin
        push_cand(i / 8, i % 16, 10 + 20 * (i % 8), 1, "PPPPPPPC");
      end
      push_cand(7, 15, 150, 1, "MM", 3000, 0, 3000);
      push_cand(9, 0, 100, 1, "PPPPPPPC", 3000, 0, 10, 0, 2300);
      push_cand(10, 1, 120, 6, "PPPPPPPC");
      wait_chip(9, 4 * 1024 + 800);
      if (!cand_busy || cand_cur.carrier != 9) fail("the candidate of carrier 9 is not waiting");
      request_restart(9, 1'b1);
      drain(60000);
      expect_counts(NCTX, 0, 1, 1);
      expect_reason(REASON_MISSED, 1);
      if (allocated != NCTX + 1) fail("the candidate after the restart did not take a context");
    end
    "reset": begin
      push_cand(0, 3, 40, 1, "PPPPPPPC");
      push_cand(1, 4, 40, 1, "PPPC");
      wait_chip(0, 5 * 1024 + 200);
      controller_reset();
      push_cand(2, 5, 60, 4, "PPPPPPPC", 3000, 0, 10, 0, -1024);
      drain();
      if (allocated != 3) fail("the candidate after reset did not start a context");
    end
    "nearfar_192": begin
      // The weak contexts sit 192 half-chips from the strong one on carrier 4, across the
      // position wrap, and 193 on carrier 5
      for (int c = 4; c <= 5; c++) begin
        push_cand(c, 2, 96 + c - 4, 1, "PPPPPPPC", 1500);
      end
      for (int c = 4; c <= 5; c++) begin
        push_cand(c, 1, 0, 1, "PPPPPPPC", 20000);
        shift_last(1024 - 48);
      end
      drain();
      expect_counts(3, 0, 1, 0);
      expect_reason(REASON_NEARFAR, 1);
    end
    "nearfar_new": begin
      // The weak context is created after the strong one passed its first word, and ends at
      // its own first word end
      push_cand(3, 1, 20, 1, "PPPPPPPC", 20000);
      push_cand(3, 2, 60, 2, "PPPPPPPC", 1500, 0, 10, 0, 100);

      // A near-far reject leaves no tombstone, so the same weak preamble takes a context again
      push_cand(3, 2, 60, 4, "PPPPPPPC", 1500);
      drain();
      expect_counts(1, 0, 2, 0);
      expect_reason(REASON_NEARFAR, 2);
      if (suppressed != 0) fail("a candidate at the rejected context's position was suppressed");
    end
    "nearfar_old": begin
      // The weak context passed its first word before the strong one was created, and ends at
      // the strong one's first word end
      push_cand(3, 2, 60, 1, "PPPPPPPC", 1500);
      push_cand(3, 1, 20, 2, "PPPPPPPC", 20000, 0, 10, 0, 100);
      drain();
      expect_counts(1, 0, 1, 0);
      expect_reason(REASON_NEARFAR, 1);
      if (late_words > 1) fail("more than one word of the weak context was discarded");
    end
    "nearfar_first", "nearfar_off": begin
      // On carrier 6 the weak context's first word end meets the strong one in its first
      // word, at the level of its search statistic. On carrier 7 the strong context's first
      // word end meets the weak one in its first word.
      push_cand(6, 3, 20, 1, "PPPPPPPC", 20000);
      push_cand(6, 4, 200, 1, "PPPPPPPC", 1500);
      push_cand(7, 5, 20, 1, "PPPPPPPC", 20000);
      push_cand(7, 6, 200, 1, "PPPPPPPC", 1500);
      if (test_name == "nearfar_off") begin
        // The scenarios of nearfar_new and nearfar_192 as well, all without the check
        push_cand(3, 1, 20, 1, "PPPPPPPC", 20000);
        push_cand(3, 2, 60, 2, "PPPPPPPC", 1500, 0, 10, 0, 100);
        push_cand(4, 2, 96, 1, "PPPPPPPC", 1500);
        push_cand(4, 1, 0, 1, "PPPPPPPC", 20000);
        shift_last(1024 - 48);
      end
      drain();
      if (test_name == "nearfar_off") begin
        expect_counts(8, 0, 0, 0);
        expect_reason(REASON_NEARFAR, 0);
      end else begin
        expect_counts(2, 0, 2, 0);
        expect_reason(REASON_NEARFAR, 2);
      end
    end
    "nearfar_miss": begin
      // A context 14 dB below a strong one misses word 3 with a Cpre statistic far below the
      // strong one's scaled level, keeps its passing level and ends in PTI
      push_cand(8, 1, 20, 1, "PPPPPPPC", 100000);
      push_cand(8, 9, 60, 1, "PPMPPPPC", 4000);
      drain();
      expect_counts(2, 0, 0, 0);
      expect_reason(REASON_NEARFAR, 0);
      if (reports != 2) fail("both contexts did not report");
    end
    "nearfar_ending": begin
      // Candidates are released in the order pushed, so those of later slots come last. On
      // carrier 3 a weak context's PTI word ends before the strong one's first word, and the
      // weak one ends near-far on its search statistic.
      push_cand(3, 1, 20, 1, "PPPPPPPC", 20000);
      push_cand(3, 2, 200, 1, "C", 1500);

      // On carrier 6 the weak context sits exactly at the strong one's near-far value, 1000,
      // and ends in PTI. Carrier 7 repeats carrier 3 with NEARFAR 0.
      push_cand(6, 7, 20, 1, "PPPPPPPC", 10000);
      push_cand(6, 8, 200, 1, "C", 1000);
      push_cand(7, 1, 20, 1, "PPPPPPPC", 20000);
      push_cand(7, 2, 200, 1, "C", 1500);

      // On carrier 8 the middle context's PTI word is turned by the strong context on one side.
      // The weak one on the other side, out of the strong one's reach, lives on to its own PTI.
      push_cand(8, 9, 20, 1, "PPPPPPPC", 100000);
      push_cand(8, 10, 200, 1, "C", 5000);
      push_cand(8, 11, 20, 1, "PPPPPPPC", 400);
      shift_last(180);

      // On carrier 4 the weak context's MDP word ends after the strong one (slot 8) is created
      // and before the strong one's first word ends. The word fails Cpre, because a last word
      // that passes it ends as a running reject with no near-far check.
      push_cand(4, 3, 20, 1, "PPPPPPPM", 1500);

      // On carrier 5 the weak context (slot 3) is created after the strong one has passed two
      // words, and its PTI word is its first word end
      push_cand(5, 5, 20, 1, "PPPPPPPC", 20000);

      // On carrier 9 the strong context's second word lowers its level one cycle ahead of the
      // weak context's PTI word, which is judged on the lowered value and ends in PTI
      push_cand(9, 12, 20, 1, "SPPPPPPC", 3000);
      push_cand(9, 13, 200, 2, "C", 1500);
      push_cand(5, 6, 200, 3, "C", 1500);
      push_cand(4, 4, 100, 8, "PPPPPPPC", 20000);
      drain();
      expect_counts(11, 0, 4, 0);
      expect_reason(REASON_NEARFAR, 4);
      if (turned != 4) fail($sformatf("%0d endings turned near-far, the case needs 4", turned));
    end
    "cuw_cpre": begin
      // Ordinary words whose CUW statistic passes Th_CUW but does not beat the Cpre statistic,
      // above it (U) and equal to it (E), pass rule 4 and the context goes on
      push_cand(0, 3, 40, 1, "PUPEPPPC");
      drain();
      expect_counts(1, 0, 0, 0);
      if (last_ending.pw != PW_W'(8) || last_ending.ending != END_PTI) begin
        fail($sformatf(
             "ending %s with pw %0d, expected PTI with pw 8",
             last_ending.ending.name(),
             last_ending.pw
             ));
      end
    end
    "running": begin
      // Last words that pass Th_Cpre without the CUW test end as running rejects, on carrier 0
      // with a plain word and on carrier 3 with a CUW statistic above Th_CUW but below the Cpre
      // statistic. A last word that fails Th_ver ends in MDP (carrier 1), and one that passes
      // both tests ends in PTI (carrier 2).
      push_cand(0, 3, 40, 1, "PPPPPPPP");
      push_cand(1, 3, 40, 1, "PPPPPPPM");
      push_cand(2, 3, 40, 1, "PPPPPPPB");
      push_cand(3, 3, 40, 1, "PPPPPPPU");

      // Words of 800 to 899 pass Th_ver (700) but not Th_Cpre (1000), so the last one ends in
      // MDP on carrier 5
      push_cand(5, 3, 40, 1, "PPPPPPPP", 800);

      // On carrier 4 the weak context's last word ends after the strong one is created and
      // before the strong one's first word ends, and is still a running reject
      push_cand(4, 3, 20, 1, "PPPPPPPP", 1500);
      push_cand(4, 4, 100, 8, "PPPPPPPC", 20000);

      // Probe each position after its ending. Only PTI and MDP endings leave a tombstone.
      for (int c = 0; c <= 3; c++) push_cand(c, 3, 40, 9, "PPPPPPPC", 3000, 0, 10, 0, 300);
      drain();
      expect_counts(4, 2, 3, 0);
      expect_reason(REASON_RUNNING, 3);
      expect_reason(REASON_NEARFAR, 0);
      if (turned != 0) fail($sformatf("%0d endings turned near-far, the case needs none", turned));
      if (suppressed != 2) fail($sformatf("%0d probes suppressed, the case needs 2", suppressed));
      if (reports != 6) fail($sformatf("%0d reports, the case needs 6", reports));
    end
    "live_cpre": begin
      // Create, pass, miss, end and restart contexts on several carriers, and follow the
      // largest live level of each
      push_cand(0, 1, 20, 1, "PPPPPPPC", 3000);
      push_cand(0, 2, 80, 1, "PLPPLPPC", 5000);
      push_cand(1, 3, 40, 1, "PMPMC", 4000);
      push_cand(2, 4, 60, 1, "PPPPPPPC", 30000);
      push_cand(2, 5, 90, 1, "PPPPPPPC", 2000, 0, 10, 0, 600);
      push_cand(3, 6, 10, 1, "M", 2500);
      push_cand(0, 7, 120, 2, "PPC", 9000);
      push_cand(1, 8, 140, 2, "PPPPPPPC", 7000, 0, 10, 0, 300);
      push_cand(5, 9, 30, 2, "PPPPPPPC", 6000);
      wait_chip(5, 4 * 1024 + 500);
      request_restart(5, 1'b1);
      drain();
      if (live_latency_count < 30) begin
        fail($sformatf("only %0d changes of the live level followed", live_latency_count));
      end
      if (live_latency_max > LIVE_BOUND) begin
        fail($sformatf("live level latency %0d cycles", live_latency_max));
      end
    end
    "weight_displace": begin
      // Rows 0 to 23 hold paired contexts of primaries 0, 2 and 4, and rows 24 to 39 single
      // contexts of carriers 8 and 9, so the live weight is 64 on 40 rows. Rows 5, 10, 25, 30,
      // 35 and 37 miss their first word and become displaceable.
      strict_rows = 1'b1;
      for (int i = 0; i < 40; i++) begin
        push_cand((i < 24) ? 2 * (i / 8) : 8 + (i - 24) / 8, i % 16, 10 + 20 * (i % 8), 1,
                  (i == 5 || i == 10 || i == 25 || i == 30 || i == 35 || i == 37) ? "MPPPPPPC" :
                  "PPPPPPPC");
      end

      // Offer a paired candidate while every context is in its first word
      push_cand(6, 3, 160, 1, "PPPPPPPC", 3000, 0, 10, 0, 600);

      // Then, after the first word, paired and single candidates
      push_cand(6, 4, 60, 1, "PPPPPPPC", 3000, 0, 10, 0, 1300);
      push_cand(10, 0, 100, 1, "PPPPPPPC", 3000, 0, 10, 0, 1300);
      push_cand(6, 0, 100, 1, "PPPPPPPC", 3000, 0, 10, 0, 1300);
      push_cand(6, 1, 120, 1, "PPPPPPPC", 3000, 0, 10, 0, 1300);
      push_cand(6, 2, 140, 1, "PPPPPPPC", 3000, 0, 10, 0, 1300);
      push_cand(10, 1, 120, 1, "PPPPPPPC", 3000, 0, 10, 0, 1300);
      drain(60000);

      // Expect paired 5 alone displaced for the first paired candidate, paired 10 for the
      // single one, 25 for a paired one at weight 63, 30 and 35 together for a paired one at
      // 64, nothing for the next, and 37 for the last single one
      expect_counts(39, 0, 6, 2);
      expect_reason(REASON_DISPLACED, 6);
      if (!same_list(displaced_q, '{5, 10, 25, 30, 35, 37})) begin
        fail($sformatf("displaced %p, planned 5, 10, 25, 30, 35 and 37", displaced_q));
      end
      if (alloc_rows.size() != 45 || !same_list(alloc_rows[40:44], '{5, 10, 25, 30, 35})) begin
        fail($sformatf("rows taken %p, planned 0 to 39, then 5, 10, 25, 30 and 35", alloc_rows));
      end
      if (weight_max != MAX_WEIGHT) fail("the live weight did not reach its limit");
    end
    "pair_restart": begin
      // Paired contexts of primaries 0 and 2 and single contexts of carrier 4
      for (int i = 0; i < 4; i++) push_cand(0, i, 20 + 30 * i, 1, "PPPPPPPC");
      for (int i = 0; i < 2; i++) push_cand(2, i, 20 + 30 * i, 1, "PPPPPPPC");
      for (int i = 0; i < 2; i++) push_cand(4, i, 20 + 30 * i, 1, "PPPPPPPC");
      wait_chip(0, 4 * 1024);

      // Restart the primary and then the secondary, keeping the pair
      request_restart(0, 1'b1);
      wait_cycles(60);
      for (int i = 0; i < NCTX; i++) begin
        if (m[i].live && m[i].carrier == 0) fail("a context of primary 0 outlived its restart");
      end
      request_restart(1, 1'b1);
      wait_cycles(60);

      // Unpair with a paired context live, then run a single context on the former primary
      push_cand(0, 7, 40, 1, "PPPPPPPC");
      wait_chip(0, 4 * 1024);
      begin
        carrier_cfg_t single;
        carrier_cfg_t disabled;
        single = cfg[0];
        single.pair = 1'b0;
        disabled = cfg[1];
        disabled.enable = 1'b0;
        disabled.pair = 1'b0;
        request_config(0, single);
        wait_cycles(60);
        request_config(1, disabled);
      end
      wait_cycles(60);
      push_cand(0, 8, 60, 1, "PPPPPPPC");
      drain(60000);
      expect_counts(5, 0, 5, 0);
      expect_reason(REASON_RECONFIGURED, 5);
      if (exp_ends[0] != 6 || exp_ends[1] != 0 || exp_ends[2] != 2 || exp_ends[4] != 2) begin
        fail("endings not counted on the primaries");
      end
      if (last_ending.pair || last_ending.carrier != 0) fail("the last report is not single");
    end
    "restart_cand": begin
      // Let the slot starts two words back lie after chip 0
      wait_chip(0, 3 * 1024);
      restart_sweep("free", 9, 9);
      restart_sweep("wait", 9, 9);
      restart_sweep("displace", 9, 9);
      restart_sweep("full", 9, 9);
      restart_sweep("owned", 9, 9);

      // Restart the primary of a pair, then its secondary alone
      restart_sweep("free", 10, 10);
      restart_sweep("free", 10, 11);
    end
    "random", "random_nearfar", "random_pair": begin
      for (int slot = 1; slot <= 5; slot++) begin
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          int n;
          n = rnd(5);
          for (int j = 0; j < n; j++) begin
            string pattern;
            pattern = "";
            for (int w = 0; w < 8; w++) begin
              int x;
              x = rnd(20);
              pattern = {pattern, (x < 12) ? "P" : (x < 15) ? "L" : (x < 18) ? "M" : "C"};
            end
            push_cand(cand_carrier(c), rnd(16), slot * 30 + j * 6, slot, pattern, 1500 + rnd(3000),
                      0, rnd(100), rnd(4) == 0, rnd(50));
          end
        end
      end

      // Overfill the contexts, so that weak ones are displaced and the rest is dropped
      for (int j = 0; j < NCTX + 8; j++) begin
        push_cand(cand_carrier(j % NUM_CARRIERS), rnd(16), 150 + (j / NUM_CARRIERS) * 8, 6,
                  "PPPPPPPC", 2000);
      end
      drain(80000);
      $display("tb_controller: %s: PTI %0d MDP %0d reject %0d drops %0d displaced %0d", test_name,
               exp_pti, exp_mdp, exp_reject, exp_drops, reasons[REASON_DISPLACED]);
      $display("tb_controller: %s: near-far %0d, %0d of them at an ending", test_name,
               reasons[REASON_NEARFAR], turned);
      if (exp_pti == 0 || exp_mdp == 0 || exp_reject == 0 || exp_drops == 0 ||
          reasons[REASON_DISPLACED] == 0) begin
        fail("random run did not reach every ending, a displacement and a drop");
      end
      if ((test_name == "random_nearfar") != (reasons[REASON_NEARFAR] != 0)) begin
        fail("near-far rejects do not match the setting of the test");
      end
    end
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
