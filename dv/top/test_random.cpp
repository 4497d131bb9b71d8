// Random scenarios on fixed seeds

#include <algorithm>
#include <cmath>
#include <map>
#include <random>
#include <vector>

#include "tb_counts.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint64_t kStreamCycles = 2000000;
constexpr uint16_t kSecondGoldCode = 0x0b5d;

// Configuration in force over a stretch of a carrier's stream, in beats
struct Span {
  uint64_t begin = 0;
  uint64_t end = 0;
  nd::CarrierConfig cfg;
  bool exact = true;  // begin known to the beat
};

// Carrier-level action at a beat of its stream
struct Action {
  enum Kind { kReconfig, kDisable, kEnable, kGoldCode } kind = kReconfig;
  int carrier = 0;
  uint64_t beat = 0;
  nd::CarrierConfig cfg;
  bool done = false;
};

struct Carrier {
  int number = 0;
  nd::CarrierConfig cfg;
  bool noise_only = false;
  uint64_t beats = 0;
  std::vector<Span> spans;
  std::vector<nd::Terminal> terminals;  // start_half in stream beats
  uint64_t code_beat = 0;               // first beat under the second gateway code
};

class Random {
 public:
  explicit Random(uint64_t seed) : rng_(seed) {}
  uint64_t below(uint64_t n) { return n ? rng_() % n : 0; }
  int range(int low, int high) { return low + static_cast<int>(below(high - low + 1)); }
  double uniform(double low, double high) {
    return low + (high - low) * std::uniform_real_distribution<double>(0.0, 1.0)(rng_);
  }
  bool chance(double p) { return uniform(0.0, 1.0) < p; }

 private:
  std::mt19937_64 rng_;
};

double cycles_per_beat(uint32_t capacity, int rate) {
  return static_cast<double>(capacity) / (2 << rate);
}

// Random legal configuration whose preamble fits the stream, half of them with words of 16
// segments or more and R 8 or more where that fits
nd::CarrierConfig draw_config(Random& rnd, uint32_t capacity, double cycles) {
  const nd::CarrierConfig op = operating_point();
  int wide_tries = rnd.chance(0.5) ? 40 : 0;
  for (;;) {
    bool wide = wide_tries > 0;
    int nw_code = wide ? rnd.range(1, 2) : rnd.range(0, 2);
    int m_code = wide ? rnd.range(0, nw_code - 1) : rnd.range(0, 2);
    nd::CarrierConfig c = carrier_config(rnd.range(0, 2), nw_code, m_code, 4, op.nmd);
    c.window_offset = static_cast<uint16_t>(rnd.below(c.nw()));
    c.xi_cpre = op.xi_cpre;
    c.xi_ver = op.xi_ver;
    c.xi_cuw = op.xi_cuw;

    // Shorter words take thresholds of their own, because the operating point's give them
    // many false reports
    if (c.nw() / c.m() < op.nw() / op.m()) {
      c.nmd = rnd.range(0, 3);
      c.xi_cpre = static_cast<uint8_t>(rnd.range(0x50, 0xa0));
      c.xi_ver = static_cast<uint8_t>(rnd.range(0x28, c.xi_cpre));
      c.xi_cuw = static_cast<uint8_t>(rnd.range(0x50, 0xa0));
    }
    double chip = 2 * cycles_per_beat(capacity, c.rate);
    int longest = static_cast<int>((cycles - c.window_offset * chip) / (c.nw() * chip)) - 3;
    if (wide) --wide_tries;

    // A wide carrier leaves room for a preamble from slot 2 and two words after it
    if (wide) longest -= 2;
    if (longest < (wide ? op.r : 4)) continue;
    c.r = rnd.range(wide ? op.r : 4, std::min(16, longest));
    return c;
  }
}

bool admits(const std::vector<Carrier>& carriers, uint32_t capacity) {
  std::vector<nd::CarrierConfig> set(kCarriers);
  for (nd::CarrierConfig& c : set) c.enable = false;
  for (const Carrier& k : carriers) set[k.number] = k.cfg;
  return nd::admission_check(set, static_cast<uint16_t>(capacity));
}

// Slot start of a span in stream beats
double span_slot(const Span& s, int slot) {
  return static_cast<double>(s.begin) + 2.0 * (s.cfg.window_offset + double(slot) * s.cfg.nw());
}

// Place terminals of complete preambles in a span, with collisions now and then
void place_terminals(Random& rnd, Carrier& k, const Span& s) {
  const nd::CarrierConfig& cfg = s.cfg;
  int nw = cfg.nw();
  double words_beats = 2.0 * nw * (cfg.r + 1);
  int last_slot = 0;
  while (span_slot(s, last_slot + 1) + words_beats + 4.0 * nw + 400 <= static_cast<double>(s.end))
    ++last_slot;
  if (last_slot < 1) return;
  int count = rnd.range(2, 5);
  double edge = 1.28e6 * (1 << cfg.rate) / (2.0 * cfg.m());
  std::vector<int> used;
  for (int n = 0; n < count; ++n) {
    nd::Terminal t;
    int slot = rnd.range(1, last_slot);
    double h;
    if (rnd.chance(0.2)) {
      static const double edges[] = {0, 0.5, 1, 190, 190.5, 191};
      h = edges[rnd.below(6)];
      if (!s.exact) h = h < 95 ? h + 3 : h - 3;
    } else {
      h = s.exact ? 0.5 * static_cast<double>(rnd.below(383)) : rnd.range(6, 370) * 0.5;
    }
    do {
      t.sig = rnd.range(0, 15);
    } while (std::find(used.begin(), used.end(), t.sig) != used.end());
    used.push_back(t.sig);
    t.start_half = span_slot(s, slot) + h;
    t.freq_hz = rnd.chance(0.25) ? (rnd.chance(0.5) ? 1 : -1) * rnd.uniform(0.9, 0.97) * edge
                                 : rnd.uniform(-0.9, 0.9) * edge;
    double crossing = crossing_db(cfg, t.freq_hz);
    double sure = sure_level(cfg, t.freq_hz);
    double margin = rnd.chance(0.25) ? rnd.uniform(-3.0, 7.0) : rnd.uniform(8.0, 17.0);
    t.ec_n0_db = std::min(0.0, crossing + margin);
    if (std::isfinite(sure) && rnd.chance(0.4)) t.ec_n0_db = sure;
    t.phase = rnd.uniform(0.0, 6.28);
    t.words = cfg.r;
    t.cuw = rnd.chance(0.85);
    k.terminals.push_back(t);
    info("carrier %d: sig %d in slot %d at h %.1f, %.1f dB (%.1f over the crossing, %.1f over "
         "a sure report), %.0f Hz, %s",
         k.number, t.sig, slot, h, t.ec_n0_db, t.ec_n0_db - crossing, t.ec_n0_db - sure,
         t.freq_hz, t.cuw ? "CUW" : "no CUW");

    // Same signature less than a segment apart, or another signature at the same timing
    if (n == 0 && rnd.chance(0.4)) {
      nd::Terminal u = t;
      if (rnd.chance(0.5) && h <= 180) {
        int chips = rnd.range(4, std::min(95, static_cast<int>((191 - h) / 2)));
        u.start_half += 2.0 * chips;
        u.freq_hz = rnd.uniform(-0.8, 0.8) * edge;
        info("carrier %d: same signature %d chips later", k.number, chips);
      } else {
        do {
          u.sig = rnd.range(0, 15);
        } while (std::find(used.begin(), used.end(), u.sig) != used.end());
        used.push_back(u.sig);
        u.ec_n0_db = std::min(0.0, t.ec_n0_db + rnd.uniform(-2.0, 2.0));
        u.freq_hz = rnd.uniform(-0.8, 0.8) * edge;
        info("carrier %d: signature %d at the same timing", k.number, u.sig);
      }
      u.phase = rnd.uniform(0.0, 6.28);
      k.terminals.push_back(u);
    }
  }
}

void run_random(Env& env, uint64_t seed) {
  Random rnd(seed * 7919 + 17);
  info("random scenario, seed %llu", static_cast<unsigned long long>(seed));

  // Ring, interrupt coalescing and AXI slave timing
  uint32_t ring_size = 16u << rnd.below(3);
  setup_block(env, ring_size, static_cast<uint32_t>(rnd.range(1, 4)));
  env.bench.write(reg::kCoalTimer, rnd.chance(0.5) ? 3000 : 0);
  env.bench.write(reg::kIntEnable, 0xf);
  AxiConfig& axi = env.bench.axi.cfg;
  axi.aw_ready_pct = static_cast<uint32_t>(rnd.range(30, 100));
  axi.w_ready_pct = static_cast<uint32_t>(rnd.range(30, 100));
  axi.latency = static_cast<uint32_t>(rnd.range(40, 1500));
  axi.b_gap_pct = static_cast<uint32_t>(rnd.range(0, 50));
  info("ring %u slots, AW ready %u%%, W ready %u%%, B latency %u, B gaps %u%%", ring_size,
       axi.aw_ready_pct, axi.w_ready_pct, axi.latency, axi.b_gap_pct);

  // Half the seeds run the chips twice as fast, so that slower carriers fit the budget
  uint32_t capacity = seed % 2 ? kCapacityReal : kCapacityReal / 2;
  env.set_capacity(capacity);
  info("capacity %u", capacity);

  // Carriers and their first configurations, short enough for the half before a code change
  bool code_change = seed % 4 >= 2;
  double code_cycle = kStreamCycles * rnd.uniform(0.45, 0.6);
  double budget = code_change ? kStreamCycles * 0.45 : kStreamCycles;
  std::vector<Carrier> carriers;
  std::vector<int> numbers(kCarriers);
  for (int c = 0; c < kCarriers; ++c) numbers[c] = c;
  int active = rnd.range(4, 8);
  for (int n = 0; n < active; ++n) {
    int pick = static_cast<int>(rnd.below(numbers.size()));
    Carrier k;
    k.number = numbers[pick];
    numbers.erase(numbers.begin() + pick);
    k.cfg = draw_config(rnd, capacity, budget);
    carriers.push_back(k);
    for (int tries = 0; tries < 20 && !admits(carriers, capacity); ++tries)
      carriers.back().cfg = draw_config(rnd, capacity, budget);
    if (!admits(carriers, capacity)) carriers.pop_back();
  }
  for (size_t n = 0; n < carriers.size(); ++n) carriers[n].noise_only = n < 2 && rnd.chance(0.5);
  for (Carrier& k : carriers) {
    const nd::CarrierConfig& c = k.cfg;
    k.beats = static_cast<uint64_t>(kStreamCycles / cycles_per_beat(capacity, c.rate)) & ~1ull;
    info("carrier %d: %.2f Mcps, N_W %d, M %d, R %d, N_MD %d, offset %d, xi 0x%02x 0x%02x "
         "0x%02x%s",
         k.number, 1.28 * (1 << c.rate), c.nw(), c.m(), c.r, c.nmd, c.window_offset, c.xi_cpre,
         c.xi_ver, c.xi_cuw, k.noise_only ? ", noise only" : "");
  }

  // Plan a gateway code change, a reconfiguration and a disable with its re-enable
  std::vector<Action> actions;
  for (Carrier& k : carriers) {
    Span first;
    first.begin = 0;
    first.end = k.beats;
    first.cfg = k.cfg;
    k.spans.push_back(first);
    if (code_change) {
      k.code_beat = static_cast<uint64_t>(code_cycle / cycles_per_beat(capacity, k.cfg.rate));
      k.spans.back().end = k.code_beat;
      Span after = first;
      after.begin = k.code_beat;
      after.exact = false;
      k.spans.push_back(after);
    }
  }
  if (code_change) {
    Action a;
    a.kind = Action::kGoldCode;
    a.carrier = carriers[0].number;
    a.beat = carriers[0].code_beat;
    actions.push_back(a);
    info("gateway code change near cycle %.0f", code_cycle);
  }
  for (int kind = 0; kind < 2; ++kind) {
    Carrier& k = carriers[rnd.below(carriers.size())];
    Span& s = k.spans.front();
    if (k.spans.size() > (code_change ? 2u : 1u)) continue;
    int nw = s.cfg.nw();
    int slot = 0;
    double at = rnd.uniform(0.15, 0.35) * static_cast<double>(s.end);
    while (span_slot(s, slot + 1) <= at) ++slot;
    uint64_t beat = static_cast<uint64_t>(span_slot(s, slot)) + nw;
    uint64_t boundary = static_cast<uint64_t>(span_slot(s, slot + 1));
    if (boundary + 4ull * nw >= s.end) continue;
    Action a;
    a.carrier = k.number;
    a.beat = beat;
    a.cfg = s.cfg;
    Span next = s;
    next.begin = boundary;
    if (kind == 0) {
      a.kind = Action::kReconfig;
      a.cfg.r = std::max(4, std::min(16, a.cfg.r + rnd.range(-3, 3)));
      a.cfg.nmd = rnd.range(0, 3);
      a.cfg.window_offset = static_cast<uint16_t>(rnd.below(nw));
      a.cfg.xi_cpre = static_cast<uint8_t>(rnd.range(0x50, 0xa0));
      a.cfg.xi_ver = static_cast<uint8_t>(rnd.range(0x20, 0x50));
      next.cfg = a.cfg;
      s.end = boundary;
      k.spans.insert(k.spans.begin() + 1, next);

      // Keep the new configuration past a gateway code change, which restarts the carrier
      for (size_t later = 2; later < k.spans.size(); ++later) k.spans[later].cfg = a.cfg;
      info("carrier %d: reconfiguration at beat %llu, R %d, N_MD %d, offset %d, xi 0x%02x 0x%02x",
           k.number, static_cast<unsigned long long>(beat), a.cfg.r, a.cfg.nmd,
           a.cfg.window_offset, a.cfg.xi_cpre, a.cfg.xi_ver);
      actions.push_back(a);
    } else {
      a.kind = Action::kDisable;
      a.cfg.enable = false;
      Action on = a;
      on.kind = Action::kEnable;
      on.cfg = s.cfg;
      on.beat = boundary + static_cast<uint64_t>(rnd.range(1, 3)) * nw + 2 * rnd.below(nw / 2);
      next.begin = on.beat;
      s.end = boundary;
      k.spans.insert(k.spans.begin() + 1, next);
      info("carrier %d: disabled at the slot boundary of beat %llu, enabled at beat %llu",
           k.number, static_cast<unsigned long long>(boundary),
           static_cast<unsigned long long>(on.beat));
      actions.push_back(a);
      actions.push_back(on);
    }
  }

  // Terminals in every span that stays configured long enough
  for (Carrier& k : carriers) {
    if (k.noise_only) continue;
    for (const Span& s : k.spans) place_terminals(rnd, k, s);
  }

  // Commit, enable and queue every carrier's samples, the second code after the change
  for (Carrier& k : carriers) {
    expect_eq(env.commit(k.number, k.cfg, recommended_nearfar(k.cfg)), 0, "carrier commit");
  }
  env.set_ctrl(true, true);
  env.bench.run(16);
  uint64_t start = env.bench.now();
  for (Carrier& k : carriers) {
    uint64_t split = code_change ? k.code_beat : k.beats;
    for (int part = 0; part < (code_change ? 2 : 1); ++part) {
      uint64_t begin = part ? split : 0;
      uint64_t end = part ? k.beats : split;
      nd::ChannelConfig ch;
      ch.chip_rate = 1.28e6 * (1 << k.cfg.rate);
      ch.noise_rms = kNoiseRms;
      ch.gold_code = part ? kSecondGoldCode : env.glb.gold_code;
      ch.nw = k.cfg.nw();
      ch.seed = seed * 1000 + static_cast<uint64_t>(k.number) * 10 + part;
      nd::Channel channel(ch);
      for (const nd::Terminal& t : k.terminals) {
        if (t.start_half < begin || t.start_half >= end) continue;
        nd::Terminal local = t;
        local.start_half -= static_cast<double>(begin);
        channel.add(local);
        env.placed.push_back({k.number, t});
      }
      env.bench.axis.append(k.number, to_tdata(channel.next(end - begin)));
    }
    env.bench.axis.pace(k.number, start + 3 * static_cast<uint64_t>(k.number), capacity,
                        uint64_t{1} << k.cfg.rate);
  }

  // Run the streams, acting at planned beats and reading counters now and then
  std::map<std::pair<int, uint16_t>, uint32_t> last_read;
  const uint16_t counters[] = {reg::kDetects,      reg::kMdps,     reg::kRejects,
                               reg::kDroppedHyps,  reg::kDroppedCands, reg::kDiscards,
                               reg::kOverflows};
  uint64_t next_serve = env.bench.now() + 3000;
  uint64_t next_read = env.bench.now() + 20000;

  // Extend a stream that would stop after a job's samples are in but before the model completes
  // that job. The block completes it in cycles and the model in chips, so without more chips
  // only the block would release its candidates.
  std::vector<bool> end_checked(carriers.size(), false);
  auto extend_end = [&](const Carrier& k) {
    const int c = k.number;
    const nd::Model::Restart& last = env.model.restarts[c].back();
    if (!last.running) return;
    const nd::CarrierConfig& cfg = env.model.config(c);
    const uint64_t nw = static_cast<uint64_t>(cfg.nw());
    const uint64_t chips = (env.bench.axis.streams[c].tdata.size() - last.beat) / 2;
    const uint64_t first_in = cfg.window_offset + nw + 96;
    if (chips < first_in) return;
    const uint64_t samples_in = first_in + (chips - first_in) / nw * nw;
    const uint64_t per_chip = std::max<uint64_t>(1, capacity >> cfg.rate);
    const uint64_t passes = cfg.m() == 128 ? 6 : 4;
    const uint64_t due = samples_in + (passes * (nw + 25) + per_chip - 1) / per_chip;
    if (chips >= due) return;
    nd::ChannelConfig ch;
    ch.chip_rate = 1.28e6 * (1 << cfg.rate);
    ch.noise_rms = kNoiseRms;
    ch.gold_code = env.glb.gold_code;
    ch.nw = cfg.nw();
    ch.seed = seed * 1000 + static_cast<uint64_t>(c) * 10 + 5;
    nd::Channel channel(ch);
    env.bench.axis.append(c, to_tdata(channel.next(2 * (due - chips))));
    info("carrier %d: stream extended by %llu chips of noise to chip %llu, where the model "
         "completes the job whose samples are in at chip %llu",
         c, static_cast<unsigned long long>(due - chips), static_cast<unsigned long long>(due),
         static_cast<unsigned long long>(samples_in));
  };

  while (!env.bench.axis.idle()) {
    env.bench.step();
    for (size_t n = 0; n < carriers.size(); ++n) {
      const int c = carriers[n].number;
      if (end_checked[n] || env.model.pending(c) || !env.bench.axis.streams[c].pending()) continue;
      bool settled = true;
      for (const Action& a : actions)
        if (!a.done && (a.carrier == c || a.kind == Action::kGoldCode)) settled = false;
      if (!settled) continue;
      end_checked[n] = true;
      extend_end(carriers[n]);
    }
    for (Action& a : actions) {
      if (a.done || env.bench.axis.streams[a.carrier].next < a.beat) continue;
      a.done = true;
      env.bench.axis.hold = true;
      switch (a.kind) {
        case Action::kGoldCode:
          info("gateway code 0x%x", kSecondGoldCode);
          env.bench.write(reg::kGoldCode, kSecondGoldCode);
          env.glb.gold_code = kSecondGoldCode;
          env.model.set_global(env.glb);
          break;
        default:
          expect_eq(env.commit(a.carrier, a.cfg, recommended_nearfar(a.cfg)), 0,
                    "commit at a planned beat");
          break;
      }
      env.bench.axis.hold = false;
    }
    if (env.bench.now() >= next_serve) {
      env.ring.service();
      next_serve = env.bench.now() + static_cast<uint64_t>(rnd.range(1000, 6000));
    }
    if (env.bench.now() >= next_read) {
      const Carrier& k = carriers[rnd.below(carriers.size())];
      uint16_t offset = counters[rnd.below(7)];
      uint32_t value = env.read_carrier(k.number, offset);
      uint32_t& last = last_read[{k.number, offset}];
      expect(value >= last, "carrier %d counter 0x%02x went from %u to %u", k.number, offset, last,
             value);
      last = value;
      next_read = env.bench.now() + static_cast<uint64_t>(rnd.range(5000, 40000));
    }
  }
  for (const Action& a : actions)
    expect(a.done, "planned action on carrier %d not taken", a.carrier);

  // Let the last reports out, then compare with the model
  std::vector<Lane> lanes;
  for (const Carrier& k : carriers) {
    Lane lane;
    lane.carrier = k.number;
    lane.cfg = env.cfg[k.number];
    lanes.push_back(lane);
  }
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();
  check_counter_ranges(env);
}

}  // namespace

// Each test keeps its scenario at the default seed, and another +seed draws new ones
TB_TEST(random_1, 4000000) { run_random(env, 1 + 4 * (env.seed - 1)); }
TB_TEST(random_2, 4000000) { run_random(env, 2 + 4 * (env.seed - 1)); }
TB_TEST(random_3, 4000000) { run_random(env, 3 + 4 * (env.seed - 1)); }
TB_TEST(random_4, 4000000) { run_random(env, 4 + 4 * (env.seed - 1)); }
