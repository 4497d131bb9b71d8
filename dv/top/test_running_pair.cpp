// Running reject with a second terminal at one cell

#include <cstdint>
#include <vector>

#include "tb_counts.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint32_t kFirstSlot = 1;
constexpr uint32_t kLongestLag = 4;
constexpr double kFirstLevel = -6.0;
constexpr double kSecondLevel = -3.0;

// Terminal A starts in slot 1 and terminal B of the same signature at the same hypothesis a few
// words later, 3 dB stronger. Their offsets differ by 1,250 Hz, one turn a word period, so that
// the cross terms of the two cancel in the DPDI sum of a word.
struct PairCase {
  int carrier;
  int lag;
  double h;
  int sig;
  double first_hz;
  double second_hz;
};

const PairCase kCases[] = {
    {0, 2, 40, 4, 500.0, -750.0},
    {1, 3, 97, 9, -1500.0, -250.0},
    {2, 4, 150, 13, 1000.0, -250.0},
};

// Print the model's word R and ending of every context of the carrier
void log_last_words(const Env& env, int carrier, int r) {
  for (const nd::WordRecord& w : env.model.words) {
    if (w.carrier != carrier || w.word != r) continue;
    info("model: carrier %d context %d word %d, Cpre %u (Th_Cpre %u), CUW %u (Th_CUW %u), "
         "ending %d reason %d",
         carrier, w.ctx, w.word, w.stats.cpre(), w.th_cpre, w.stats.cuw(), w.th_cuw,
         static_cast<int>(w.decision.ending), static_cast<int>(w.decision.reason));
  }
  for (const nd::EndingRecord& e : env.model.endings) {
    if (e.carrier != carrier) continue;
    info("model: carrier %d context %d sig %d slot %u pos %u ended %d (reason %d), PW %d MD %d",
         carrier, e.ctx, e.sig, e.context.slot, e.pos, static_cast<int>(e.ending),
         static_cast<int>(e.reason), e.context.pw, e.context.md);
  }
}

}  // namespace

// Expect two reports on each carrier. The requirements report each preamble, and the rule of
// doc/test_plan.rst, "Exactly once", expects both terminals because they start words apart, not
// within 3 chips. Controller rule 2 ends A's context as a running reject at its word R, where
// B's word passes Th_Cpre and beats A's CUW, so the specification gives one report, B's, from
// slot 9. That slot also names A's CUW, but one report goes to one terminal only.
TB_TEST(running_pair, 2500000) {
  setup_block(env, 16, 1);

  // Place each pair on its own carrier at the operating point
  std::vector<Lane> lanes;
  for (const PairCase& c : kCases) {
    Lane lane;
    lane.carrier = c.carrier;
    lane.cfg = operating_point();
    lane.cfg.agc_gain_init = kGainInit;
    lane.cfg.window_offset = static_cast<uint16_t>(300 * c.carrier);
    const int r = lane.cfg.r;
    lane.terminals.push_back(
        terminal_at(lane.cfg, kFirstSlot, c.h, c.sig, kFirstLevel, c.first_hz, r, true));
    lane.terminals.push_back(terminal_at(lane.cfg, kFirstSlot + c.lag, c.h, c.sig, kSecondLevel,
                                         c.second_hz, r, true));
    lanes.push_back(lane);
    info("carrier %d: sig %d at h %.0f, A at %.0f dB from slot %u, B at %.0f dB from slot %u",
         c.carrier, c.sig, c.h, kFirstLevel, kFirstSlot, kSecondLevel, kFirstSlot + c.lag);
  }
  recommend_nearfar(lanes);

  // Lower CAPACITY to shorten the fourteen word periods
  uint32_t capacity = admitting_capacity(lanes, {64, 96, 128, 166});
  expect(capacity != 0, "no capacity admits the carriers");
  env.set_capacity(capacity);
  info("capacity %u", capacity);

  // Stream until B's CUW on the carrier with the longest lag has ended
  const uint32_t slots = kFirstSlot + kLongestLag + static_cast<uint32_t>(lanes[0].cfg.r) + 1;
  start_lanes(env, lanes, slots, 61, 300);
  run_lanes(env, lanes);

  // Expect two reports at the cell of each pair, one for each terminal
  for (const PairCase& c : kCases) {
    const nd::CarrierConfig& cfg = env.cfg[c.carrier];
    const int nw = cfg.nw();
    const uint32_t cell =
        static_cast<uint32_t>(2 * slot_start(cfg, kFirstSlot) + static_cast<uint64_t>(c.h)) %
        static_cast<uint32_t>(2 * nw);
    int count = 0;
    for (const SeenReport& s : env.ring.seen) {
      Report d = decode(s.words);
      if (d.carrier != c.carrier) continue;
      info("carrier %d: report sig %d slot %u pos %u ending %d PW %d MD %d", d.carrier, d.sig,
           d.slot, d.pos, d.ending, d.pw, d.md);
      if (d.sig == c.sig && nd::pos_distance(d.pos, cell, nw) <= 2) ++count;
    }
    expect(count == 2, "carrier %d, B %d words after A: %d reports at the cell, two expected",
           c.carrier, c.lag, count);
    log_last_words(env, c.carrier, cfg.r);
  }

  env.compare_reports();
  env.check_counters();
  check_counter_ranges(env);
}
