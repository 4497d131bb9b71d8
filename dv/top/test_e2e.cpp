// End-to-end preamble tests

#include <algorithm>
#include <cmath>
#include <functional>
#include <vector>

#include "tb_counts.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint64_t kLatencyLimit = 4250;  // 10 us at 425 MHz

}  // namespace

TB_TEST(single, 1500000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(1);
  lanes[0].carrier = 0;
  lanes[0].cfg = fast_config(4, 1);
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 2, 37, 5, -8.0, 1500.0, 4, true));
  start_lanes(env, lanes, 8, 11);
  run_lanes(env, lanes);
  finish(env, {{0, 5, 2, 37, 1500.0, 1}});
}

TB_TEST(timings, 1500000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(6);
  struct Pick {
    int sig;
    double h, freq;
    int m_code;
  } picks[6] = {{0, 0, 0.0, 1},     {15, 191, -2500.0, 1}, {9, 100, 3000.0, 0},
                {3, 64, -1000.0, 2}, {12, 1, 4000.0, 1},   {6, 150, 9700.0, 1}};
  std::vector<Truth> truth;
  for (int c = 0; c < 6; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(4, 1);
    lanes[c].cfg.m_code = picks[c].m_code;
    lanes[c].cfg.window_offset = static_cast<uint16_t>(17 * c);
    lanes[c].terminals.push_back(
        terminal_at(lanes[c].cfg, 1, picks[c].h, picks[c].sig, -8.0, picks[c].freq, 4, true));
    truth.push_back({c, picks[c].sig, 1, picks[c].h, picks[c].freq, 1});
  }
  start_lanes(env, lanes, 7, 12);
  run_lanes(env, lanes);
  finish(env, truth);
}

TB_TEST(noise_only, 1500000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(3);
  for (int c = 0; c < 3; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(4, 1);
  }
  lanes[0].cfg.xi_cpre = 0x10;  // 1.0
  lanes[0].cfg.xi_cuw = 0x10;
  lanes[1].cfg.xi_cpre = 0x18;  // 1.5
  lanes[1].cfg.xi_cuw = 0x18;
  lanes[2].cfg.xi_cpre = 0x30;  // 3.0
  lanes[2].cfg.xi_cuw = 0x30;
  start_lanes(env, lanes, 10, 13);

  // Read the estimates while the carriers still run
  run_lanes(env, lanes, [&] {
    for (const Lane& lane : lanes) {
      int c = lane.carrier;
      expect(env.read_carrier(c, reg::kCStatus) & reg::kCStatusNoiseValid,
             "carrier %d: NOISE_VALID clear", c);
      expect_eq(env.read_carrier(c, reg::kNoise), env.model.noise(c), "NOISE against the model");
      info("carrier %d: noise estimate %u", c, env.model.noise(c));
    }
  });
  int extra = env.compare_reports();
  env.check_counters();

  // False reports per carrier within the interval of the model's rate
  for (const Lane& lane : lanes) {
    int c = lane.carrier;
    uint64_t jobs = 0, predicted = 0, seen = 0;
    for (const nd::JobRecord& j : env.model.jobs)
      if (j.carrier == c && j.estimate_valid) ++jobs;
    for (const nd::ReportRecord& r : env.model.reports)
      if (r.fields.carrier == c) ++predicted;
    for (const SeenReport& s : env.ring.seen)
      if (decode(s.words).carrier == c) ++seen;
    uint64_t trials = jobs * nd::kStatsPerJob;
    double low = 0, high = 0;
    nd::binomial_interval(predicted, trials, low, high);
    double rate = trials ? static_cast<double>(seen) / static_cast<double>(trials) : 0.0;
    info("carrier %d xi 0x%02x: %llu false reports seen, %llu predicted, %llu jobs, rate %.3g in "
         "[%.3g, %.3g]",
         c, lane.cfg.xi_cpre, static_cast<unsigned long long>(seen),
         static_cast<unsigned long long>(predicted), static_cast<unsigned long long>(jobs), rate,
         low, high);
    expect(rate >= low && rate <= high,
           "carrier %d: false-report rate outside the model's interval", c);
  }
  info("%d reports beyond the model's prediction", extra);
}

TB_TEST(endings, 1500000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(3);
  for (int c = 0; c < 3; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(6, 1);
  }
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 50, 7, -8.0, 500.0, 6, true));
  lanes[1].terminals.push_back(terminal_at(lanes[1].cfg, 1, 51, 7, -8.0, 500.0, 6, false));
  lanes[2].terminals.push_back(terminal_at(lanes[2].cfg, 1, 52, 7, -8.0, 500.0, 2, false));
  start_lanes(env, lanes, 9, 14);
  run_lanes(env, lanes);
  finish(env, {{0, 7, 1, 50, 500.0, 1}, {1, 7, 1, 51, 500.0, 2}, {2, 7, 1, 52, 500.0, 0}});
  expect(env.read_carrier(2, reg::kRejects) >= 1, "carrier 2: no reject for a short preamble");
}

TB_TEST(nmd0, 1500000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(5);
  std::vector<Truth> truth;
  const int r = 4;
  for (int c = 0; c < 5; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(r, c < 2 || c == 4 ? 0 : 1);
  }
  const double h = 80;

  // N_MD 0, every word present, CUW present or missing
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, h, 2, -8.0, 0.0, r, true));
  lanes[1].terminals.push_back(terminal_at(lanes[1].cfg, 1, h, 2, -8.0, 0.0, r, false));
  truth.push_back({0, 2, 1, h, 0.0, 1});
  truth.push_back({1, 2, 1, h, 0.0, 2});

  // N_MD 1 with word 3 missing, so MD equals N_MD before the CUW
  for (int c = 2; c < 5; ++c) {
    const nd::CarrierConfig& cfg = lanes[c].cfg;
    lanes[c].terminals.push_back(terminal_at(cfg, 1, h, 2, -8.0, 0.0, 2, false));
    lanes[c].terminals.push_back(terminal_at(cfg, 4, h, 2, -8.0, 0.0, 1, c != 3));
  }
  truth.push_back({2, 2, 1, h, 0.0, 1});
  truth.push_back({3, 2, 1, h, 0.0, 2});

  // N_MD 0 with the same gap rejects, and the search then finds word 4 as a new preamble
  truth.push_back({4, 2, 1, h, 0.0, 0});
  truth.push_back({4, 2, 4, h, 0.0, 1});
  start_lanes(env, lanes, 7, 15);
  run_lanes(env, lanes);
  finish(env, truth);
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    if (d.carrier == 2 || d.carrier == 3)
      expect_eq(d.md, 1, "MD of a report after one missed word");
    if (d.carrier < 2 || d.carrier == 4) expect_eq(d.md, 0, "MD of a report with no missed word");
  }
  expect(env.read_carrier(4, reg::kRejects) >= 1, "carrier 4: N_MD 0 gap did not reject");
}

TB_TEST(quarter_mdp, 1500000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(2);
  for (int c = 0; c < 2; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(4, 1);
  }
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 120.5, 11, -6.0, -700.0, 4, false));
  lanes[1].terminals.push_back(terminal_at(lanes[1].cfg, 1, 33.5, 4, -6.0, 900.0, 4, true));
  start_lanes(env, lanes, 7, 16);
  run_lanes(env, lanes);
  finish(env, {{0, 11, 1, 120.5, -700.0, 2}, {1, 4, 1, 33.5, 900.0, 1}});
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    // The timing names the leading edge of the first chip
    double want = d.carrier == 0 ? 120.5 * 64 : 33.5 * 64;
    expect(std::fabs(d.timing - want) <= 16.0, "carrier %d: quarter-chip timing %d, truth %.0f",
           d.carrier, d.timing, want);
  }
}

TB_TEST(ring_full, 1500000) {
  setup_block(env, 2, 1);
  env.bench.write(reg::kIntEnable, reg::kIntDrop);
  std::vector<Lane> lanes(4);
  for (int c = 0; c < 4; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(4, 1);
    lanes[c].terminals.push_back(terminal_at(lanes[c].cfg, 1, 20 + 30 * c, c, -8.0, 0.0, 4, true));
  }
  start_lanes(env, lanes, 7, 17);

  // Keep software away until every report is assembled
  env.bench.wait_until([&] { return env.bench.axis.idle(); }, 1400000, "samples sent");
  env.bench.run(20000);
  uint32_t drops = env.bench.read(reg::kReportDrops);
  uint32_t int_status = env.bench.read(reg::kIntStatus);
  info("REPORT_DROPS %u, INT_STATUS 0x%x, RING_WR %u", drops, int_status,
       env.bench.read(reg::kRingWr));
  expect_eq(drops, 3, "REPORT_DROPS with a ring of 2 and four reports");
  expect(int_status & reg::kIntDrop, "INT_STATUS.DROP not set");
  expect(env.dut->o_irq == 1, "irq low with DROP enabled");
  expect_eq(env.bench.read(reg::kRingWr), 1, "RING_WR with a full ring");
  env.bench.write(reg::kIntStatus, reg::kIntDrop);
  expect_eq(env.bench.read(reg::kIntStatus) & reg::kIntDrop, 0, "DROP after write one to clear");
  env.ring.service();
  expect_eq(env.ring.seen.size(), 1, "reports in the ring");
  env.check_counters();
  for (const SeenReport& s : env.ring.seen) {
    bool known = false;
    for (const nd::ReportRecord& m : env.model.reports)
      known = known || (((m.words[0] ^ s.words[0]) & 0xffff0000u) == 0 &&
                        std::equal(m.words.begin() + 1, m.words.end(), s.words.begin() + 1));
    expect(known, "kept report not predicted: %s", describe(s.words).c_str());
  }
}

TB_TEST(axi_error, 1500000) {
  setup_block(env, 16, 1);
  env.bench.axi.cfg.aw_ready_pct = 60;
  env.bench.axi.cfg.w_ready_pct = 60;
  env.bench.axi.error_ordinals.insert(1);
  env.bench.write(reg::kIntEnable, reg::kIntError);
  std::vector<Lane> lanes(4);
  for (int c = 0; c < 4; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(4, 1);
    lanes[c].terminals.push_back(terminal_at(lanes[c].cfg, 1, 60, 8 + c, -8.0, 0.0, 4, true));
  }
  start_lanes(env, lanes, 7, 18);

  // Wait for the error, then look at the ring without clearing it
  env.bench.wait_until([&] { return env.bench.axi.bursts.size() >= 2; }, 1400000,
                       "second report burst");
  env.bench.run(2000);
  uint32_t error_bits = env.bench.read(reg::kError);
  uint32_t status = env.bench.read(reg::kStatus);
  expect(error_bits & reg::kErrorAxi, "ERROR.AXI not set after SLVERR");
  expect(status & reg::kStatusDmaHalted, "STATUS.DMA_HALTED not set after SLVERR");
  expect(env.dut->o_irq == 1, "irq low with ERROR enabled");
  uint64_t most = env.bench.axi.max_outstanding_seen;
  info("%llu bursts outstanding at most", static_cast<unsigned long long>(most));
  expect(most >= 2, "the failed write was never one of several outstanding");
  env.ring.service();
  expect_eq(env.ring.rd, 1, "RING_WR held at the failed report");
  env.bench.run(5000);
  env.ring.service();
  expect_eq(env.ring.rd, 1, "RING_WR moved while halted");

  info("clear ERROR.AXI and let the DMA issue again");
  env.bench.write(reg::kError, reg::kErrorAxi);
  env.bench.wait_until(
      [&] { return (env.bench.read(reg::kStatus) & reg::kStatusDmaHalted) == 0; }, 200,
      "STATUS.DMA_HALTED clear after ERROR.AXI is cleared");
  info("DMA running again");
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();
  expect_eq(env.ring.seen.size(), 4, "reports after recovery");
}

TB_TEST(coalesce, 2000000) {
  setup_block(env, 16, 2);
  const uint32_t timer = 5000;
  env.bench.write(reg::kCoalTimer, timer);
  env.bench.write(reg::kIntEnable, reg::kIntCount | reg::kIntTimer);
  std::vector<Lane> lanes(3);
  for (int c = 0; c < 3; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(4, 1);
  }
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 40, 1, -8.0, 0.0, 4, true));
  lanes[1].terminals.push_back(terminal_at(lanes[1].cfg, 3, 40, 2, -8.0, 0.0, 4, true));
  lanes[2].terminals.push_back(terminal_at(lanes[2].cfg, 3, 44, 3, -8.0, 0.0, 4, true));
  start_lanes(env, lanes, 9, 19);

  // Raise the interrupt by the timer with one unread report
  env.bench.wait_until([&] { return env.bench.axi.bursts.size() >= 1; }, 1400000, "first report");
  uint64_t first = env.bench.axi.bursts[0].b_cycle;
  env.bench.run(timer - 40);
  expect(env.dut->o_irq == 0, "irq before the coalescing timer with one unread report");
  expect_eq(env.bench.read(reg::kIntStatus) & (reg::kIntCount | reg::kIntTimer), 0,
            "INT_STATUS before the timer");
  env.bench.wait_until([&] { return env.dut->o_irq == 1; }, 80, "irq from the coalescing timer");
  info("timer interrupt %llu cycles after the BRESP",
       static_cast<unsigned long long>(env.bench.now() - first));
  expect_eq(env.bench.read(reg::kIntStatus) & reg::kIntTimer, reg::kIntTimer, "INT_STATUS.TIMER");

  // Reading the report restarts the timer and drops the interrupt
  env.ring.service();
  env.bench.run(4);
  expect(env.dut->o_irq == 0, "irq after the ring was emptied");

  // Raise it by the count with two unread reports
  env.bench.wait_until([&] { return env.bench.axi.bursts.size() >= 2; }, 1400000, "second report");
  uint64_t second = env.bench.axi.bursts[1].b_cycle;
  env.bench.run(8);
  bool two = env.bench.axi.bursts.size() >= 3;
  if (!two) {
    expect(env.dut->o_irq == 0, "irq with one unread report and COAL_COUNT 2");
    env.bench.wait_until([&] { return env.bench.axi.bursts.size() >= 3; }, timer - 100,
                         "third report inside the timer");
    env.bench.run(8);
  }
  expect(env.dut->o_irq == 1, "irq low with two unread reports and COAL_COUNT 2");
  expect(env.bench.read(reg::kIntStatus) & reg::kIntCount, "INT_STATUS.COUNT clear");
  info("count interrupt, second report at %llu", static_cast<unsigned long long>(second));
  env.ring.service();
  env.bench.run(4);
  expect(env.dut->o_irq == 0, "irq after the ring was emptied");
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();
}

TB_TEST(frame_tick, 1500000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(2);
  for (int c = 0; c < 2; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(6, 1);
  }
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 100, 6, -8.0, 800.0, 6, true));
  start_lanes(env, lanes, 9, 20);

  // Tick in the middle of chip S_3 + 300, while the context verifies word 2
  uint64_t tick_chip = slot_start(lanes[0].cfg, 3) + 300;
  env.bench.axis.tick_after(0, 2 * tick_chip, 20);
  info("frame tick at carrier 0 chip %llu", static_cast<unsigned long long>(tick_chip));
  run_lanes(env, lanes);
  expect_eq(env.bench.axis.ticks, 1, "frame ticks sent");
  env.compare_reports();
  env.check_counters();
  expect_eq(env.ring.seen.size(), 1, "reports for one preamble across a frame tick");
}

TB_TEST(latency, 2000000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(4);
  for (int c = 0; c < 4; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(4, 1);
    lanes[c].terminals.push_back(
        terminal_at(lanes[c].cfg, 1, 10 + 45 * c, 4 * c, -8.0, 0.0, 4, c != 3));
  }
  start_lanes(env, lanes, 7, 21);
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();
  Latency l = measure_latency(env, lanes, kLatencyLimit);
  expect_eq(l.count, 4, "reports measured");
  info("report latency: worst %llu cycles (%.2f us), mean %.0f cycles, %zu reports",
       static_cast<unsigned long long>(l.worst), l.worst / 425.0, l.mean, l.count);
}

TB_TEST(envelope, 8000000) {
  setup_block(env, 128, 1);
  std::vector<Lane> lanes(kCarriers);
  std::vector<Truth> truth;
  for (int c = 0; c < kCarriers; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = operating_point();
    lanes[c].cfg.agc_gain_init = kGainInit;
    lanes[c].cfg.window_offset = static_cast<uint16_t>(37 * c);

    // Two terminals at the level of a sure report, two strong enough for the truth check
    for (int k = 0; k < 4; ++k) {
      int sig = (c + 5 * k) % 16;
      double h = 8 + 45 * k + (c % 3);
      double freq = 700.0 * k - 1000.0;
      double level = k % 2 ? -12.0 : sure_level(lanes[c].cfg, freq);
      lanes[c].terminals.push_back(terminal_at(lanes[c].cfg, 1, h, sig, level, freq, 8, true));
      if (k % 2) truth.push_back({c, sig, 1, h, freq, 1});
    }
  }
  info("terminals at %.2f dB and -12 dB", sure_level(lanes[0].cfg, -1000.0));
  recommend_nearfar(lanes);
  start_lanes(env, lanes, 11, 22);
  run_lanes(env, lanes);
  finish(env, truth);
  check_counter_ranges(env);
  uint32_t dropped_hyps = 0, overflows = 0, dropped_cands = 0;
  for (int c = 0; c < kCarriers; ++c) {
    dropped_hyps += env.read_carrier(c, reg::kDroppedHyps);
    overflows += env.read_carrier(c, reg::kOverflows);
    dropped_cands += env.read_carrier(c, reg::kDroppedCands);
  }
  expect_eq(dropped_hyps, 0, "DROPPED_HYPS at the envelope");
  expect_eq(overflows, 0, "OVERFLOWS at the envelope");
  Latency l = measure_latency(env, lanes, kLatencyLimit);
  info("envelope: %zu reports, %u dropped hypotheses, %u overflows, %u dropped candidates",
       env.ring.seen.size(), dropped_hyps, overflows, dropped_cands);
  info("envelope latency: worst %llu cycles (%.2f us), mean %.0f cycles, %zu reports",
       static_cast<unsigned long long>(l.worst), l.worst / 425.0, l.mean, l.count);
}

TB_TEST(late_find, 2000000) {
  setup_block(env, 16, 1);
  const int r = 6;
  std::vector<Lane> lanes(3);
  std::vector<Truth> truth;
  for (int c = 0; c < 3; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(r, 1);

    // Cut the preamble at the restart so that slot 1 holds word R - c
    int found = r - c;
    nd::Terminal t = terminal_at(lanes[c].cfg, 1, 30 + 50 * c, 3 + c, -8.0, 0.0, r, true);
    t.start_half -= 2.0 * lanes[c].cfg.nw() * (found - 1);
    lanes[c].terminals.push_back(t);
    truth.push_back({c, 3 + c, 1, 30.0 + 50 * c, 0.0, 1});
    info("carrier %d: preamble first searched at word %d of %d", c, found, r);
  }
  start_lanes(env, lanes, 6, 23);
  run_lanes(env, lanes);
  finish(env, truth);
  Latency l = measure_latency(env, lanes, kLatencyLimit);
  info("late-find latency: worst %llu cycles (%.2f us), %zu reports",
       static_cast<unsigned long long>(l.worst), l.worst / 425.0, l.count);
}

TB_TEST(collision, 1500000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(2);
  for (int c = 0; c < 2; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(4, 1);
  }

  // Same signature 55 chips apart, and two signatures at one timing
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 40, 9, -8.0, 300.0, 4, true));
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 150, 9, -8.0, -400.0, 4, true));
  lanes[1].terminals.push_back(terminal_at(lanes[1].cfg, 1, 90, 1, -8.0, 200.0, 4, true));
  lanes[1].terminals.push_back(terminal_at(lanes[1].cfg, 1, 90, 14, -8.0, -600.0, 4, true));
  start_lanes(env, lanes, 7, 24);
  run_lanes(env, lanes);
  finish(env, {{0, 9, 1, 40, 300.0, 1},
               {0, 9, 1, 150, -400.0, 1},
               {1, 1, 1, 90, 200.0, 1},
               {1, 14, 1, 90, -600.0, 1}});
}

TB_TEST(reconfig, 2000000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(2);
  for (int c = 0; c < 2; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(6, 1);
    lanes[c].terminals.push_back(terminal_at(lanes[c].cfg, 1, 70, 10, -8.0, 0.0, 6, true));
  }
  start_lanes(env, lanes, 10, 25);

  // Commit carrier 0 in the middle of slot 3, while its context verifies
  uint64_t mid = slot_start(lanes[0].cfg, 3) + 500;
  env.bench.wait_until([&] { return env.bench.axis.streams[0].next >= 2 * mid; }, 800000,
                       "slot 3 of carrier 0");
  nd::CarrierConfig next = lanes[0].cfg;
  next.r = 5;
  expect_eq(env.commit(0, next), 0, "commit over a live context");
  expect(env.read_carrier(0, reg::kCStatus) & reg::kCStatusPending, "commit not pending");
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();

  // The restart ends the live context, and slot 1 after the restart finds word 5 anew
  check_truth(env, {{0, 10, 1, 70, 0.0, 1}, {1, 10, 1, 70, 0.0, 1}});
  expect(env.model.counters(0).rejects >= 1, "model: no reject for the reconfigured context");
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    if (d.carrier == 0) expect(d.pw + d.md <= 2, "carrier 0 report from before the restart");
  }
  expect_eq(env.read_carrier(0, reg::kActiveCfg0), next.cfg0(), "ACTIVE_CFG0 after the boundary");
}

TB_TEST(reset_traffic, 2000000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(1);
  lanes[0].carrier = 0;
  lanes[0].cfg = fast_config(4, 1);
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 60, 2, -8.0, 0.0, 4, true));
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 6, 20, 7, -8.0, 0.0, 4, true));
  start_lanes(env, lanes, 12, 26);

  // Reset while the first report's write waits for its response
  env.bench.axi.cfg.latency = 2000;
  env.bench.wait_until([&] { return env.bench.axi.outstanding() > 0; }, 900000,
                       "first report burst");
  env.bench.run(100);
  info("reset with a report burst outstanding");
  env.bench.reset(5);
  env.bench.axi.cfg.latency = 425;
  size_t resume = env.bench.axis.streams[0].next;
  env.bench.axis.stop(0);
  expect_eq(env.bench.axi.bursts.size(), 0, "responses before the reset");
  env.bench.run(4100);
  expect_eq(env.bench.read(reg::kRingWr), 0, "RING_WR after reset");
  expect_eq(env.bench.read(reg::kReports), 0, "REPORTS after reset");

  info("run again from reset");
  env.reset_model();
  env.ring.seen.clear();
  env.set_capacity(env.capacity);
  env.ring.setup(env.ring.base, 16);
  lanes[0].terminals.clear();
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 20, 7, -8.0, 0.0, 4, true));
  start_lanes(env, lanes, 7, 27);
  run_lanes(env, lanes);
  finish(env, {{0, 7, 1, 20, 0.0, 1}});
  for (const SeenReport& s : env.ring.seen)
    expect_eq(decode(s.words).seq, 0, "sequence after reset");
  info("resumed %zu beats into the first stream", resume);
}

TB_TEST(burst64, 1500000) {
  // Chip-matched correlation gains about 1.7 dB, so the terminals sit that much below the
  // -8 dB of the first build, which keeps their sidelobe contexts within the 64 contexts
  const double kLevel = -9.7;
  setup_block(env, 128, 1);
  std::vector<Lane> lanes(kCarriers);
  for (int c = 0; c < kCarriers; ++c) {
    lanes[c].carrier = c;
    // Words of four segments take thresholds of their own, because the operating point's
    // fill the 64 contexts with noise there
    lanes[c].cfg = fast_config(4, 1);
    for (int k = 0; k < 4; ++k) {
      int sig = (c + 5 * k) % 16;
      double h = 8 + 45 * k + (c % 3);
      lanes[c].terminals.push_back(terminal_at(lanes[c].cfg, 1, h, sig, kLevel, 0.0, 4, true));
    }
  }
  info("terminals at %.1f dB, %.2f dB over the expected level", kLevel,
       kLevel - expected_level(lanes[0].cfg, 0.0));
  recommend_nearfar(lanes);
  start_lanes(env, lanes, 7, 28);
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();
  check_counter_ranges(env);

  // False alarms that missed a word are displaced, so every terminal gets a context
  uint32_t dropped = 0;
  for (int c = 0; c < kCarriers; ++c) dropped += env.read_carrier(c, reg::kDroppedCands);
  info("64 terminals: %zu reports, %u candidates without a context", env.ring.seen.size(), dropped);
  expect(env.ring.seen.size() == 64, "only %zu reports from 64 terminals", env.ring.seen.size());
  Latency l = measure_latency(env, lanes, kLatencyLimit);
  info("64 endings: worst latency %llu cycles (%.2f us), mean %.0f cycles",
       static_cast<unsigned long long>(l.worst), l.worst / 425.0, l.mean);
}
