// Strong preambles, near-far ratio and CUW rule

#include <cmath>
#include <functional>
#include <string>
#include <vector>

#include "tb_counts.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr double kPi = 3.14159265358979323846;

// Placed terminal of a carrier with a signature, in stream beats
const Placed* find_placed(const Env& env, int carrier, int sig) {
  for (const Placed& p : env.placed)
    if (p.carrier == carrier && p.terminal.sig == sig) return &p;
  return nullptr;
}

// A report or context belongs to a placed terminal with its carrier and signature and a pos
// within 2 half-chips of its first chip. The carriers of these tests restart at beat 0 and never
// again.
bool belongs(const Env& env, const Placed& p, int carrier, int sig, uint32_t pos) {
  if (p.carrier != carrier || p.terminal.sig != sig) return false;
  int nw = env.cfg[p.carrier].nw();
  uint32_t first = static_cast<uint32_t>(std::lround(p.terminal.start_half)) % (2 * nw);
  return nd::pos_distance(pos, first, nw) <= 2;
}

// Reports of a placed terminal
std::vector<Report> reports_of(const Env& env, const Placed& p) {
  std::vector<Report> list;
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    if (belongs(env, p, d.carrier, d.sig, d.pos)) list.push_back(d);
  }
  return list;
}

// Exactly one report from each placed terminal of the lanes, and none from anything else
void check_one_each(const Env& env, const std::vector<Lane>& lanes) {
  for (const Lane& lane : lanes) {
    size_t owned = 0;
    for (const Placed& p : env.placed) {
      if (p.carrier != lane.carrier) continue;
      std::vector<Report> list = reports_of(env, p);
      owned += list.size();
      expect(list.size() == 1, "carrier %d sig %d terminal at beat %.1f (%.1f dB): %zu reports",
             p.carrier, p.terminal.sig, p.terminal.start_half, p.terminal.ec_n0_db, list.size());
    }
    size_t total = 0;
    for (const SeenReport& s : env.ring.seen) total += decode(s.words).carrier == lane.carrier;
    info("carrier %d (NEARFAR %u): %zu reports, %zu of its terminals", lane.carrier,
         lane.nearfar, total, owned);
    for (const SeenReport& s : env.ring.seen) {
      Report d = decode(s.words);
      bool known = false;
      for (const Placed& p : env.placed) known = known || belongs(env, p, d.carrier, d.sig, d.pos);
      if (d.carrier == lane.carrier && !known)
        error("false report near a strong terminal: %s", describe(s.words).c_str());
    }
  }
}

// CFG3 holds the committed NEARFAR beside XI_VER
void check_cfg3(Env& env, const std::vector<Lane>& lanes) {
  for (const Lane& lane : lanes) {
    uint32_t want = env.cfg3_value(lane.carrier, lane.cfg);
    expect_eq(env.read_carrier(lane.carrier, reg::kCfg3), want, "CFG3 with NEARFAR");
  }
}

// Compare with the model, then the counters within the flagged races
void compare(Env& env) {
  env.compare_reports();
  env.check_counters();
  check_counter_ranges(env);
}

// Lower CAPACITY so that the N_W 4096 words of R 8 stay within a few minutes
void lower_capacity(Env& env, const std::vector<Lane>& lanes) {
  uint32_t capacity = admitting_capacity(lanes, {96, 112, 128, 166});
  expect(capacity != 0, "no capacity admits the carriers");
  info("capacity %u, %u cycles a chip at 5.12 Mcps", capacity, capacity / 4);
  env.set_capacity(capacity);
}

// Contexts of a lane's carrier that belong to no placed terminal: each must end as a reject by
// its first word end, so no sidelobe of a strong terminal is verified past one word
void check_sidelobe_contexts(const Env& env, const Lane& lane) {
  size_t count = 0;
  for (const nd::EndingRecord& e : env.model.endings) {
    if (e.carrier != lane.carrier) continue;
    bool placed = false;
    for (const Placed& p : env.placed) placed = placed || belongs(env, p, e.carrier, e.sig, e.pos);
    if (placed) continue;
    ++count;
    expect(e.ending == nd::Ending::kReject && e.context.words_done <= 1,
           "carrier %d: sidelobe context sig %d pos %u from slot %u ended %d reason %d after %d "
           "words",
           e.carrier, e.sig, e.pos, e.context.slot, static_cast<int>(e.ending),
           static_cast<int>(e.reason), e.context.words_done);
  }
  info("carrier %d: %zu model contexts of no terminal", lane.carrier, count);
}

// Where a scenario departs from the common run
struct Options {
  bool lower_capacity = true;
  uint32_t extra_chips = 300;
  std::function<void()> after_start;  // once the samples are queued
};

// Stream the lanes, then compare with the model and expect one report from each terminal
void run_scenario(Env& env, std::vector<Lane>& lanes, uint64_t seed,
                  const Options& options = Options()) {
  if (options.lower_capacity) lower_capacity(env, lanes);
  start_lanes(env, lanes, 10, seed, options.extra_chips);
  if (options.after_start) options.after_start();
  check_cfg3(env, lanes);
  run_lanes(env, lanes);
  compare(env);
  check_one_each(env, lanes);
}

// Reports of the first terminal of every lane
std::vector<Report> first_reports(const Env& env, const std::vector<Lane>& lanes) {
  std::vector<Report> list;
  for (const Lane& lane : lanes) {
    const Placed* p = find_placed(env, lane.carrier, lane.terminals[0].sig);
    for (const Report& d : reports_of(env, *p)) list.push_back(d);
  }
  return list;
}

// A carrier at the operating point with one terminal of eight words and its CUW from slot 1
Lane lane_alone(int carrier, double h, int sig, double level, double freq) {
  Lane lane;
  lane.carrier = carrier;
  lane.cfg = operating_point();
  lane.cfg.agc_gain_init = kGainInit;
  lane.terminals.push_back(terminal_at(lane.cfg, 1, h, sig, level, freq, 8, true));
  info("carrier %d: sig %d at %.0f dB starting at h %.1f of slot 1", carrier, sig, level, h);
  return lane;
}

// The first terminal of every lane ends in PTI at its CUW after eight words, in slot 1 unless
// a frame tick has renumbered the slots
void expect_pti_after_eight(const Env& env, const std::vector<Lane>& lanes, const char* what,
                            bool slot_one = true) {
  const std::string name(what);
  for (const Report& d : first_reports(env, lanes)) {
    expect_eq(d.ending, 1, ("ending of " + name).c_str());
    if (slot_one) expect_eq(d.slot, 1, ("slot of " + name).c_str());
    expect_eq(d.pw + d.md, 8, ("PW + MD of " + name).c_str());
  }
}

}  // namespace

TB_TEST(nearfar_edge, 2500000) {
  setup_block(env, 16, 1);

  // One terminal starts at half-chip 192, just past the window, so hypothesis 191 sees a quarter
  // of its peak; the other has its peak at hypothesis 191
  std::vector<Lane> lanes = {lane_alone(0, 192.0, 5, 0.0, 1200.0),
                             lane_alone(1, 191.0, 9, 0.0, -2500.0)};
  recommend_nearfar(lanes);
  run_scenario(env, lanes, 41);

  // The report names hypothesis 191 of slot 1, and the terminal ends in PTI at its CUW
  expect_pti_after_eight(env, lanes, "the terminal at the window edge");
}

TB_TEST(nearfar_weak, 2500000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes(1);
  Lane& lane = lanes[0];
  lane.carrier = 0;
  lane.cfg = operating_point();
  lane.cfg.agc_gain_init = kGainInit;
  lane.nearfar = 51;
  const int r = lane.cfg.r;
  const int blank = 5;
  const int strong_sig = 2;
  const int weak_sig = 11;

  // Terminal B, 14 dB below A and 121 half-chips after it, has word 5 blanked, so its context
  // misses that word with a Cpre statistic near the noise, below A's scaled level
  nd::Terminal a = terminal_at(lane.cfg, 1, 30, strong_sig, -6.0, 400.0, r, true);
  nd::Terminal b = terminal_at(lane.cfg, 1, 151, weak_sig, -20.0, -300.0, r, true);
  nd::Terminal before = b;
  before.words = blank;
  before.cuw = false;
  nd::Terminal after = b;
  double shift = 2.0 * lane.cfg.nw() * (blank + 1);
  after.words = r - blank - 1;
  after.start_half += shift;
  after.phase = b.phase + 2.0 * kPi * b.freq_hz * shift / (2.0 * 1.28e6 * (1 << lane.cfg.rate));
  lane.terminals = {a, before, after};
  info("sig %d at -6 dB at h 30, sig %d at -20 dB at h 151 with word %d blanked", strong_sig,
       weak_sig, blank);

  // Check B as the whole preamble that its two pieces stand for
  Options options;
  options.after_start = [&] {
    const Placed* placed_a = find_placed(env, lane.carrier, strong_sig);
    nd::Terminal whole = b;
    whole.start_half += placed_a->terminal.start_half - a.start_half;
    std::vector<Placed> kept;
    for (const Placed& p : env.placed)
      if (p.carrier != lane.carrier || p.terminal.sig != weak_sig) kept.push_back(p);
    kept.push_back({lane.carrier, whole});
    env.placed = kept;
  };
  run_scenario(env, lanes, 42, options);

  // B keeps its context through the missed word and ends in PTI at its CUW
  const Placed* weak = find_placed(env, lane.carrier, weak_sig);
  for (const Report& d : reports_of(env, *weak)) {
    info("weak terminal: %s slot %u PW %d MD %d Cpre level %u", d.ending == 1 ? "PTI" : "MDP",
         d.slot, d.pw, d.md, d.cpre);
    expect_eq(d.ending, 1, "ending of the weak terminal");
    expect(d.md >= 1, "weak terminal reported with MD %d, so its blanked word passed", d.md);
    expect_eq(d.slot + d.pw + d.md, 1 + r, "slot + PW + MD of the weak terminal");
  }
  const Placed* strong = find_placed(env, lane.carrier, strong_sig);
  for (const Report& d : reports_of(env, *strong)) expect_eq(d.ending, 1, "ending of terminal A");

  // Show the margin the rule keeps, from the model's words of B's context
  for (const nd::EndingRecord& e : env.model.endings) {
    if (e.carrier != lane.carrier || e.sig != weak_sig) continue;
    info("model: sig %d context from slot %u ends with reason %d, Cpre level %u", e.sig,
         e.context.slot, static_cast<int>(e.reason), e.context.cpre_level);
  }
}

TB_TEST(nearfar_carriers, 2500000) {
  setup_block(env, 16, 1);

  // A 4096/256 carrier and a 2048/128 carrier, whose sidelobes reach 1.6 % and need the larger
  // ratio, each with a terminal at 0 dB
  std::vector<Lane> lanes(2);
  lanes[0].carrier = 2;
  lanes[0].cfg = operating_point();
  lanes[1].carrier = 3;
  lanes[1].cfg = operating_point();
  lanes[1].cfg.nw_code = 1;
  lanes[1].cfg.m_code = 0;
  const double h[2] = {60.0, 100.0};
  const int sig[2] = {3, 12};
  const double freq[2] = {-800.0, 2000.0};
  for (int k = 0; k < 2; ++k) {
    lanes[k].cfg.agc_gain_init = kGainInit;
    lanes[k].terminals.push_back(terminal_at(lanes[k].cfg, 1, h[k], sig[k], 0.0, freq[k], 8, true));
  }
  recommend_nearfar(lanes);
  expect_eq(lanes[0].nearfar, 71, "recommended NEARFAR of N_W 4096 and M 256");
  expect_eq(lanes[1].nearfar, 127, "recommended NEARFAR of N_W 2048 and M 128");
  run_scenario(env, lanes, 43);
  for (const Report& d : first_reports(env, lanes)) expect_eq(d.ending, 1, "ending of a terminal");
}

TB_TEST(nearfar_cuw, 1500000) {
  setup_block(env, 16, 1);

  // Two-segment words, where an ordinary word of a strong terminal can pass Th_CUW on the CUW
  // code. These carriers and the channel seed gave a PTI before word R under the old rule.
  const int r = 6;
  const int carriers[4] = {3, 7, 8, 9};
  std::vector<Lane> lanes(4);
  for (int k = 0; k < 4; ++k) {
    Lane& lane = lanes[k];
    int c = carriers[k];
    lane.carrier = c;
    lane.cfg = carrier_config(2, 0, 2, r, 1);
    lane.cfg.xi_cpre = 0x80;
    lane.cfg.xi_ver = 0x50;
    lane.cfg.xi_cuw = 0x50;
    lane.terminals.push_back(terminal_at(lane.cfg, 1, 20 + 9 * c, c, 0.0, 0.0, r, true));
  }
  recommend_nearfar(lanes);
  Options options;
  options.lower_capacity = false;
  options.extra_chips = 200;
  run_scenario(env, lanes, 1, options);

  // Each ends in PTI at its real CUW, after word R
  for (const Report& d : first_reports(env, lanes)) {
    info("carrier %d sig %d: %s slot %u PW %d MD %d", d.carrier, d.sig,
         d.ending == 1 ? "PTI" : "MDP", d.slot, d.pw, d.md);
    expect_eq(d.ending, 1, "ending of a strong terminal on two-segment words");
    expect_eq(d.slot + d.pw + d.md, 1 + r, "slot + PW + MD, the word of the PTI");
  }
}

TB_TEST(nearfar_strong, 2500000) {
  setup_block(env, 16, 1);

  // One terminal at 0 dB and one at -1 dB, each alone on a carrier at the operating point
  std::vector<Lane> lanes = {lane_alone(4, 97.0, 6, 0.0, 700.0),
                             lane_alone(5, 40.5, 14, -1.0, -1800.0)};
  recommend_nearfar(lanes);
  run_scenario(env, lanes, 44);

  // One PTI at the CUW each, and every sidelobe context gone by its first word end
  expect_pti_after_eight(env, lanes, "a strong terminal");
  for (const Lane& lane : lanes) check_sidelobe_contexts(env, lane);
}

TB_TEST(nearfar_drop, 2500000) {
  setup_block(env, 16, 1);

  // A 0 dB terminal at h 100 of slot 1. A frame tick 1,200 chips into slot 3, after the job of
  // slot 2 has completed, anchors slot 0 40 chips before slot 4 would have started. The job of
  // slot 3 is dropped and clears Tprev, so the next job's reference is the context's level
  // alone, and the terminal lies at h 180 of the new window.
  std::vector<Lane> lanes(1);
  Lane& lane = lanes[0];
  lane.carrier = 0;
  lane.cfg = operating_point();
  lane.cfg.agc_gain_init = kGainInit;
  lane.cfg.window_offset = static_cast<uint16_t>(lane.cfg.nw() - 1240);
  lane.terminals.push_back(terminal_at(lane.cfg, 1, 100, 10, 0.0, 1500.0, 8, true));
  recommend_nearfar(lanes);
  uint64_t tick_chip = slot_start(lane.cfg, 3) + 1200;
  Options options;
  options.after_start = [&] {
    env.bench.axis.tick_after(lane.carrier, 2 * tick_chip, 20);
    info("frame tick near carrier %d chip %llu", lane.carrier,
         static_cast<unsigned long long>(tick_chip));
  };
  run_scenario(env, lanes, 45, options);
  expect_eq(env.bench.axis.ticks, 1, "frame ticks sent");

  // The tick dropped a job, and a later job took its reference from the live context alone
  uint32_t dropped = env.read_carrier(lane.carrier, reg::kDroppedHyps);
  expect(dropped >= nd::kNumHyps, "DROPPED_HYPS %u, below one dropped job", dropped);
  bool lmax_alone = false;
  for (const nd::JobRecord& j : env.model.jobs)
    if (j.carrier == lane.carrier && j.tprev == 0 && j.lmax > 0) {
      lmax_alone = true;
      info("model job slot %u: Tprev 0, Lmax %u, Th_search %u, Th_Cpre %u", j.slot, j.lmax,
           j.th_search, j.th_cpre);
    }
  expect(lmax_alone, "no model job with Tprev 0 and a live context");

  expect_pti_after_eight(env, lanes, "the terminal across the frame tick", false);
  check_sidelobe_contexts(env, lane);
}
