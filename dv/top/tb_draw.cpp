// Carrier configurations and random scenarios

#include "tb_draw.h"

#include <algorithm>
#include <cmath>

#include "tb_levels.h"

namespace tb {

nd::CarrierConfig fast_config(int r, int nmd) {
  nd::CarrierConfig c;
  c.enable = true;
  c.rate = 2;
  c.nw_code = 0;
  c.m_code = 1;
  c.r = r;
  c.nmd = nmd;
  c.agc_gain_init = kGainInit;
  c.window_offset = 0;
  c.xi_cpre = 0x80;
  c.xi_cuw = 0x80;
  c.xi_ver = 0x80;
  return c;
}

nd::CarrierConfig carrier_config(int rate, int nw_code, int m_code, int r, int nmd) {
  nd::CarrierConfig c = fast_config(r, nmd);
  c.rate = rate;
  c.nw_code = nw_code;
  c.m_code = m_code;
  return c;
}

double cycles_per_beat(uint32_t capacity, int rate) {
  return static_cast<double>(capacity) / (2 << rate);
}

// Half the draws have words of 16 segments or more and R 8 or more where that fits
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

bool admits(const std::vector<ScenarioCarrier>& carriers, uint32_t capacity) {
  std::vector<nd::CarrierConfig> set(nd::kNumCarriers);
  for (nd::CarrierConfig& c : set) c.enable = false;
  for (const ScenarioCarrier& k : carriers) set[k.number] = k.cfg;
  return nd::admission_check(set, static_cast<uint16_t>(capacity));
}

double span_slot(const Span& s, int slot) {
  return static_cast<double>(s.begin) + 2.0 * (s.cfg.window_offset + double(slot) * s.cfg.nw());
}

void place_terminals(Random& rnd, ScenarioCarrier& k, const Span& s, Note note) {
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
    if (note)
      note("carrier %d: sig %d in slot %d at h %.1f, %.1f dB (%.1f over the crossing, %.1f over "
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
        if (note) note("carrier %d: same signature %d chips later", k.number, chips);
      } else {
        do {
          u.sig = rnd.range(0, 15);
        } while (std::find(used.begin(), used.end(), u.sig) != used.end());
        used.push_back(u.sig);
        u.ec_n0_db = std::min(0.0, t.ec_n0_db + rnd.uniform(-2.0, 2.0));
        u.freq_hz = rnd.uniform(-0.8, 0.8) * edge;
        if (note) note("carrier %d: signature %d at the same timing", k.number, u.sig);
      }
      u.phase = rnd.uniform(0.0, 6.28);
      k.terminals.push_back(u);
    }
  }
}

Random scenario_random(uint64_t seed) { return Random(seed * 7919 + 17); }

BlockDraw draw_block(Random& rnd) {
  BlockDraw b;
  b.ring_size = 16u << rnd.below(3);
  b.coal_count = static_cast<uint32_t>(rnd.range(1, 4));
  b.coal_timer = rnd.chance(0.5);
  b.aw_ready_pct = static_cast<uint32_t>(rnd.range(30, 100));
  b.w_ready_pct = static_cast<uint32_t>(rnd.range(30, 100));
  b.latency = static_cast<uint32_t>(rnd.range(40, 1500));
  b.b_gap_pct = static_cast<uint32_t>(rnd.range(0, 50));
  return b;
}

uint32_t scenario_capacity(uint64_t seed, uint32_t full) { return seed % 2 ? full : full / 2; }

Scenario draw_scenario(Random& rnd, uint64_t seed, uint32_t capacity, Note note, bool pairs) {
  Scenario sc;
  sc.seed = seed;
  sc.capacity = capacity;

  // Carriers and their first configurations, short enough for the half before a code change
  sc.code_change = seed % 4 >= 2;
  sc.code_cycle = kStreamCycles * rnd.uniform(0.45, 0.6);
  double budget = sc.code_change ? kStreamCycles * 0.45 : kStreamCycles;
  std::vector<ScenarioCarrier>& carriers = sc.carriers;
  std::vector<int> numbers(nd::kNumCarriers);
  for (int c = 0; c < nd::kNumCarriers; ++c) numbers[c] = c;
  int active = rnd.range(4, 8);
  for (int n = 0; n < active; ++n) {
    int pick = static_cast<int>(rnd.below(numbers.size()));

    // With pairs the first carrier drawn is an even one, so that every scenario has a pair
    if (pairs && n == 0) pick = static_cast<int>(2 * rnd.below(numbers.size() / 2));
    ScenarioCarrier k;
    k.number = numbers[pick];
    numbers.erase(numbers.begin() + pick);
    k.cfg = draw_config(rnd, capacity, budget);

    // Take the odd neighbour of an even carrier as its secondary
    bool pair = false;
    if (pairs && k.number % 2 == 0) {
      auto odd = std::find(numbers.begin(), numbers.end(), k.number + 1);
      if (odd != numbers.end() && (n == 0 || rnd.chance(0.6))) {
        numbers.erase(odd);
        pair = true;
      }
    }
    k.cfg.pair = pair;
    carriers.push_back(k);
    for (int tries = 0; tries < 20 && !admits(carriers, capacity); ++tries) {
      carriers.back().cfg = draw_config(rnd, capacity, budget);
      carriers.back().cfg.pair = pair;
    }

    // A pair that no draw admits runs as a single carrier
    if (pair && !admits(carriers, capacity)) {
      carriers.back().cfg.pair = false;
      for (int tries = 0; tries < 20 && !admits(carriers, capacity); ++tries)
        carriers.back().cfg = draw_config(rnd, capacity, budget);
    }
    if (!admits(carriers, capacity)) carriers.pop_back();
  }
  for (size_t n = 0; n < carriers.size(); ++n) carriers[n].noise_only = n < 2 && rnd.chance(0.5);
  if (pairs) {
    for (ScenarioCarrier& k : carriers) {
      if (!k.cfg.pair) continue;
      k.noise_only = false;
      k.split.primary_share = rnd.uniform(0.25, 0.75);
      if (note)
        note("carriers %d and %d paired, %.2f of the power on the primary", k.number,
             k.number + 1, k.split.primary_share);
    }
  }
  for (ScenarioCarrier& k : carriers) {
    const nd::CarrierConfig& c = k.cfg;
    k.beats = static_cast<uint64_t>(kStreamCycles / cycles_per_beat(capacity, c.rate)) & ~1ull;
    if (note)
      note("carrier %d: %.2f Mcps, N_W %d, M %d, R %d, N_MD %d, offset %d, xi 0x%02x 0x%02x "
           "0x%02x%s",
           k.number, 1.28 * (1 << c.rate), c.nw(), c.m(), c.r, c.nmd, c.window_offset, c.xi_cpre,
           c.xi_ver, c.xi_cuw, k.noise_only ? ", noise only" : "");
  }

  // Plan a gateway code change, a reconfiguration and a disable with its re-enable
  std::vector<Action>& actions = sc.actions;
  for (ScenarioCarrier& k : carriers) {
    Span first;
    first.begin = 0;
    first.end = k.beats;
    first.cfg = k.cfg;
    k.spans.push_back(first);
    if (sc.code_change) {
      k.code_beat = static_cast<uint64_t>(sc.code_cycle / cycles_per_beat(capacity, k.cfg.rate));
      k.spans.back().end = k.code_beat;
      Span after = first;
      after.begin = k.code_beat;
      after.exact = false;
      k.spans.push_back(after);
    }
  }
  if (sc.code_change) {
    Action a;
    a.kind = Action::kGoldCode;
    a.carrier = carriers[0].number;
    a.beat = carriers[0].code_beat;
    actions.push_back(a);
    if (note) note("gateway code change near cycle %.0f", sc.code_cycle);
  }
  for (int kind = 0; kind < 2; ++kind) {
    ScenarioCarrier& k = carriers[rnd.below(carriers.size())];
    Span& s = k.spans.front();
    if (k.spans.size() > (sc.code_change ? 2u : 1u)) continue;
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
      if (note)
        note("carrier %d: reconfiguration at beat %llu, R %d, N_MD %d, offset %d, xi 0x%02x "
             "0x%02x",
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

      // A pair restarts after the primary's next beat, one instant later
      if (a.cfg.pair) next.exact = false;
      s.end = boundary;
      k.spans.insert(k.spans.begin() + 1, next);
      if (note)
        note("carrier %d: disabled at the slot boundary of beat %llu, enabled at beat %llu",
             k.number, static_cast<unsigned long long>(boundary),
             static_cast<unsigned long long>(on.beat));
      actions.push_back(a);
      actions.push_back(on);
    }
  }

  // Terminals in every span that stays configured long enough
  for (ScenarioCarrier& k : carriers) {
    if (k.noise_only) continue;
    for (const Span& s : k.spans) place_terminals(rnd, k, s, note);
  }
  return sc;
}

}  // namespace tb
