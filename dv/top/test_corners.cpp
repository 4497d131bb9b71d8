// Configuration corners end to end

#include <algorithm>
#include <cmath>
#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

// Half of the unambiguous frequency range, 1/(2 M Tc), in Hz
double freq_edge(const nd::CarrierConfig& cfg) {
  return 1.28e6 * (1 << cfg.rate) / (2.0 * cfg.m());
}

// Report of a carrier and signature, or null
const SeenReport* find_report(Env& env, int carrier, int sig) {
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    if (d.carrier == carrier && d.sig == sig) return &s;
  }
  return nullptr;
}

}  // namespace

TB_TEST(long_words, 4000000) {
  setup_block(env, 16, 1);
  const int r = 16;
  std::vector<Lane> lanes(4);
  struct Pick {
    int nw_code, m_code, nmd, sig;
    double h, freq;
    bool cuw;
  } picks[4] = {{2, 1, 0, 3, 40, 1200.0, true},
                {2, 2, 1, 9, 120.5, -600.0, false},
                {1, 0, 2, 14, 7, -9000.0, true},
                {1, 1, 3, 6, 188, 2500.0, false}};
  std::vector<Truth> truth;
  for (int c = 0; c < 4; ++c) {
    const Pick& p = picks[c];
    lanes[c].carrier = c;
    lanes[c].cfg = carrier_config(2, p.nw_code, p.m_code, r, p.nmd);
    lanes[c].cfg.window_offset = static_cast<uint16_t>(300 * c + 11);
    lanes[c].terminals.push_back(
        terminal_at(lanes[c].cfg, 1, p.h, p.sig, c == 2 ? -5.0 : -9.0, p.freq, r, p.cuw));
    truth.push_back({c, p.sig, 1, p.h, p.freq, p.cuw ? 1 : 2});
  }

  // Lower CAPACITY to the least that admits the carriers, so that R 16 at N_W 4096 fits the budget
  uint32_t capacity = admitting_capacity(lanes, {83, 96, 112, 128, 166});
  expect(capacity != 0, "no capacity admits the long-word carriers");
  info("capacity %u, %u cycles a chip at 5.12 Mcps", capacity, capacity / 4);
  env.set_capacity(capacity);
  start_lanes(env, lanes, r + 2, 31, 200);
  run_lanes(env, lanes);
  finish(env, truth);
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    int words = d.pw + d.md;
    if (d.ending == 1) expect_eq(words, r, "PW + MD of a PTI report at word R");
    if (d.ending == 2) expect_eq(words, r, "PW + MD of an MDP report");
  }
}

TB_TEST(nmd3_cuw, 1500000) {
  setup_block(env, 16, 1);
  const int r = 8;
  const double h = 66;
  std::vector<Lane> lanes(4);
  for (int c = 0; c < 4; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(r, c == 2 ? 2 : 3);
    lanes[c].cfg.window_offset = static_cast<uint16_t>(5 + 40 * c);
  }

  // Words 1 to 3, three missing words, then words 7 and 8 and the CUW
  for (int c = 0; c < 3; ++c) {
    const nd::CarrierConfig& cfg = lanes[c].cfg;
    lanes[c].terminals.push_back(terminal_at(cfg, 1, h, 12, -8.0, 700.0, 3, false));
    lanes[c].terminals.push_back(terminal_at(cfg, 7, h, 12, -8.0, 700.0, 2, c != 1));
  }

  // The three misses fall on words 5 to 7, just before the CUW at word R
  const nd::CarrierConfig& late = lanes[3].cfg;
  lanes[3].terminals.push_back(terminal_at(late, 1, h, 5, -8.0, -300.0, 4, false));
  lanes[3].terminals.push_back(terminal_at(late, 8, h, 5, -8.0, -300.0, 1, true));

  // N_MD 3 ends in PTI or MDP with MD 3, N_MD 2 rejects and finds word 7 as a new preamble
  std::vector<Truth> truth = {{0, 12, 1, h, 700.0, 1},
                              {1, 12, 1, h, 700.0, 2},
                              {2, 12, 1, h, 700.0, 0},
                              {2, 12, 7, h, 700.0, 1},
                              {3, 5, 1, h, -300.0, 1}};
  start_lanes(env, lanes, r + 3, 32);
  run_lanes(env, lanes);
  finish(env, truth);
  for (int c : {0, 1, 3}) {
    const SeenReport* s = find_report(env, c, c == 3 ? 5 : 12);
    if (!expect(s != nullptr, "carrier %d: no report", c)) continue;
    Report d = decode(s->words);
    expect_eq(d.md, 3, "MD of a report with MD equal to N_MD");
    expect_eq(d.pw, r - 3, "PW of a report with three missed words");
  }
  expect(env.read_carrier(2, reg::kRejects) >= 1,
         "carrier 2: third miss with N_MD 2 did not reject");
}

TB_TEST(rates, 3000000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(4);
  struct Pick {
    int rate, m_code, nmd, sig;
    double h, freq;
    bool cuw;
  } picks[4] = {{0, 1, 1, 2, 30, 900.0, true},
                {0, 0, 0, 11, 181, -1700.0, false},
                {1, 2, 2, 7, 95.5, -1100.0, true},
                {1, 0, 1, 0, 0, 3400.0, true}};
  std::vector<Truth> truth;
  for (int c = 0; c < 4; ++c) {
    const Pick& p = picks[c];
    lanes[c].carrier = 2 * c + 1;
    lanes[c].cfg = carrier_config(p.rate, 0, p.m_code, 4, p.nmd);
    lanes[c].cfg.window_offset = static_cast<uint16_t>(97 * c);
    lanes[c].terminals.push_back(
        terminal_at(lanes[c].cfg, 1, p.h, p.sig, -5.0, p.freq, 4, p.cuw));
    truth.push_back({lanes[c].carrier, p.sig, 1, p.h, p.freq, p.cuw ? 1 : 2});
    info("carrier %d at %.2f Mcps, M %d, terminal at %.0f Hz of a %.0f Hz range",
         lanes[c].carrier, 1.28 * (1 << p.rate), lanes[c].cfg.m(), p.freq,
         freq_edge(lanes[c].cfg));
  }
  start_lanes(env, lanes, 7, 33);
  run_lanes(env, lanes);
  finish(env, truth);
  Latency l = measure_latency(env, lanes, 4250);
  info("report latency at 1.28 and 2.56 Mcps: worst %llu cycles (%.2f us)",
       static_cast<unsigned long long>(l.worst), l.worst / 425.0);
}

TB_TEST(freq_edge, 3000000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes;
  std::vector<Truth> truth;
  for (int rate = 0; rate < 3; ++rate) {
    for (int m_code = 0; m_code < 3; ++m_code) {
      Lane lane;
      lane.carrier = 3 * rate + m_code;
      lane.cfg = carrier_config(rate, 0, m_code, 4, 1);
      lane.cfg.window_offset = static_cast<uint16_t>(50 * lane.carrier);

      // Offsets at 0.96 of the range, alternating in sign
      double sign = lane.carrier % 2 ? -1.0 : 1.0;
      double freq = sign * 0.96 * freq_edge(lane.cfg);
      int sig = (5 * lane.carrier + 1) % 16;
      double h = 20.0 + 17.0 * lane.carrier;
      lane.terminals.push_back(terminal_at(lane.cfg, 1, h, sig, 0.0, freq, 4, true));
      truth.push_back({lane.carrier, sig, 1, h, freq, 1});
      info("carrier %d: %.2f Mcps, M %d, offset %.0f Hz of %.0f Hz", lane.carrier,
           1.28 * (1 << rate), lane.cfg.m(), freq, freq_edge(lane.cfg));
      lanes.push_back(lane);
    }
  }
  start_lanes(env, lanes, 7, 34);
  run_lanes(env, lanes);
  finish(env, truth);

  // Frequency against the truth, as a fraction of the range
  for (const Truth& t : truth) {
    const SeenReport* s = find_report(env, t.carrier, t.sig);
    if (!s) continue;
    Report d = decode(s->words);
    double range = freq_edge(env.cfg[t.carrier]);
    double seen = d.freq / 32768.0;
    double want = t.freq_hz / range;
    double err = std::fabs(seen - want);
    err = std::min(err, 2.0 - err);
    info("carrier %d M %d: frequency %+.4f of the range, truth %+.4f, error %.4f (%.1f deg)",
         t.carrier, env.cfg[t.carrier].m(), seen, want, err, err * 180.0);
    expect(err <= 1600.0 / 32768.0, "carrier %d: frequency error %.4f of the range", t.carrier,
           err);
  }
}

TB_TEST(stop_in_job, 2000000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(1);
  lanes[0].carrier = 5;
  lanes[0].cfg = carrier_config(2, 2, 1, 4, 1);
  start_lanes(env, lanes, 1, 41, 200);

  // Clear CTRL.ENABLE in the second pass of the search job of slot 0
  size_t ready = 2 * (static_cast<size_t>(lanes[0].cfg.nw()) + nd::kWindowChips + 1);
  env.bench.wait_until([&] { return env.bench.axis.streams[5].taken.size() > ready; }, 600000,
                       "search job of slot 0 ready");
  env.run(6000, 3000);
  info("clear CTRL.ENABLE while the search job runs");
  env.set_ctrl(false, true);
  env.drain(3000);
  env.run(30000, 3000);
  expect_eq(env.read_carrier(5, reg::kCStatus) & reg::kCStatusActive, 0,
            "carrier 5 active after CTRL.ENABLE cleared");
  env.check_counters();

  // The block finds a preamble after it is enabled again
  info("enable again and send a preamble");
  lanes[0].cfg = fast_config(4, 1);
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 77, 13, -6.0, 400.0, 4, true));
  start_lanes(env, lanes, 7, 42);
  run_lanes(env, lanes);
  finish(env, {{5, 13, 1, 77, 400.0, 1}});
}

TB_TEST(code_in_job, 2000000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(1);
  lanes[0].carrier = 9;
  lanes[0].cfg = carrier_config(2, 2, 1, 4, 1);
  start_lanes(env, lanes, 1, 43, 200);

  // Write a new gateway code in the second pass of the search job of slot 0
  size_t ready = 2 * (static_cast<size_t>(lanes[0].cfg.nw()) + nd::kWindowChips + 1);
  env.bench.wait_until([&] { return env.bench.axis.streams[9].taken.size() > ready; }, 600000,
                       "search job of slot 0 ready");
  env.run(6000, 3000);
  info("write GOLD_CODE while the search job runs");
  env.set_gold_code(0x0b5d);
  env.drain(3000);
  env.run(30000, 3000);
  env.check_counters();

  // The restarted carrier finds a preamble of the new code
  info("send a preamble of the new code");
  env.set_ctrl(false, true);
  lanes[0].cfg = fast_config(4, 1);
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 140, 2, -6.0, -800.0, 4, true));
  start_lanes(env, lanes, 7, 44);
  run_lanes(env, lanes);
  finish(env, {{9, 2, 1, 140, -800.0, 1}});
}
