// Preamble that starts at the cell of an earlier context

#include <vector>

#include "tb_counts.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr double kLevel = -6.0;
constexpr uint32_t kCapacity = 166;
constexpr uint32_t kBurstSlot = 1;

// A one-word burst in slot 1 creates a context at a cell, and the preamble of the same
// signature starts at that cell in a later slot. With N_MD >= R - 1 the context reaches word R
// while the preamble runs, so it ends as a running reject, and the search of that word period
// finds the rest of the preamble.
struct LateCase {
  int carrier;
  uint32_t preamble_slot;
  double h;
  int sig;
  double freq_hz;
};

void log_endings(const Env& env, int carrier) {
  for (const nd::EndingRecord& e : env.model.endings) {
    if (e.carrier != carrier) continue;
    info("model: carrier %d context %d sig %d slot %u pos %u ended %d (reason %d) at chip %llu, "
         "PW %d MD %d",
         carrier, e.ctx, e.sig, e.context.slot, e.pos, static_cast<int>(e.ending),
         static_cast<int>(e.reason), static_cast<unsigned long long>(e.chip), e.context.pw,
         e.context.md);
  }
}

}  // namespace

TB_TEST(late_start, 2500000) {
  setup_block(env, 16, 1);

  // Place a burst and a later preamble on carrier 1 as in the known case (preamble from slot 3)
  // and on carrier 5 (from slot 2)
  const LateCase cases[] = {{1, 3, 69, 8, 300.0}, {5, 2, 121, 11, -600.0}};
  std::vector<Lane> lanes;
  std::vector<Truth> truth;
  for (const LateCase& c : cases) {
    Lane lane;
    lane.carrier = c.carrier;
    lane.cfg = carrier_config(2, 1, 0, 4, 3);
    lane.cfg.window_offset = static_cast<uint16_t>(224 + 300 * (c.carrier / 4));
    const int r = lane.cfg.r;
    lane.terminals.push_back(
        terminal_at(lane.cfg, kBurstSlot, c.h, c.sig, kLevel, c.freq_hz, 1, false));
    lane.terminals.push_back(
        terminal_at(lane.cfg, c.preamble_slot, c.h, c.sig, kLevel, c.freq_hz, r, true));
    lanes.push_back(lane);

    // Expect no report from slot 1, and one from slot 1 + R, whose search finds the preamble
    // again once the burst's context has ended
    truth.push_back({c.carrier, c.sig, kBurstSlot, c.h, c.freq_hz, 0});
    truth.push_back({c.carrier, c.sig, kBurstSlot + r, c.h, c.freq_hz, 1});
    info("carrier %d: N_W %d, M %d, R %d, N_MD %d, burst of sig %d at h %.0f of slot %u, "
         "preamble from slot %u, report expected in slot %u",
         c.carrier, lane.cfg.nw(), lane.cfg.m(), r, lane.cfg.nmd, c.sig, c.h, kBurstSlot,
         c.preamble_slot, kBurstSlot + r);
  }
  recommend_nearfar(lanes);
  expect(admitting_capacity(lanes, {kCapacity}) == kCapacity, "capacity %u refused", kCapacity);
  env.set_capacity(kCapacity);

  start_lanes(env, lanes, 10, 71);
  run_lanes(env, lanes);

  // Check one report of each preamble from a slot inside it, and the burst's context rejected
  for (const LateCase& c : cases) {
    const Lane* lane = nullptr;
    for (const Lane& l : lanes)
      if (l.carrier == c.carrier) lane = &l;
    const int r = lane->cfg.r;
    int count = 0;
    for (const SeenReport& s : env.ring.seen) {
      Report d = decode(s.words);
      if (d.carrier != c.carrier) continue;
      ++count;
      info("carrier %d: report sig %d slot %u pos %u ending %d PW %d MD %d", d.carrier, d.sig,
           d.slot, d.pos, d.ending, d.pw, d.md);
      expect(d.sig == c.sig && d.slot >= c.preamble_slot && d.slot < c.preamble_slot + r,
             "carrier %d: report of sig %d in slot %u, outside the preamble's slots %u to %u",
             c.carrier, d.sig, d.slot, c.preamble_slot, c.preamble_slot + r - 1);
    }
    expect(count == 1, "carrier %d: %d reports, one expected", c.carrier, count);
    uint32_t rejects = env.read_carrier(c.carrier, reg::kRejects);
    info("carrier %d: REJECTS %u, model %u", c.carrier, rejects,
         env.model.counters(c.carrier).rejects);
    expect(rejects >= 1, "carrier %d: REJECTS 0, the burst's context was not rejected",
           c.carrier);
    uint32_t detects = env.read_carrier(c.carrier, reg::kDetects);
    uint32_t mdps = env.read_carrier(c.carrier, reg::kMdps);
    expect(detects == 1 && mdps == 0, "carrier %d: DETECTS %u and MDPS %u, expected 1 and 0",
           c.carrier, detects, mdps);
    log_endings(env, c.carrier);
  }

  env.compare_reports();
  env.check_counters();
  check_counter_ranges(env);
  check_truth(env, truth);
}
