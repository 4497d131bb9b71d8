// Tombstone replaced while the ownership scan holds a hit on the old one

#include <cstdlib>
#include <cstring>
#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint64_t kServeEvery = 3000;

// Old tombstone's hypothesis in the search of carrier 0 slot 6. Three before the end of a pass
// keeps the scan's read and decision of the hit on either side of the pass boundary, whichever
// of the two neighbours that follow it the scan waits for.
struct ScanShape {
  int x_h = 45;
  double late_level = -6.0;
};

void renew_scan(Env& env, const ScanShape& shape) {
  setup_block(env, 128, 1);
  int x_h = shape.x_h;
  const char* arg = Verilated::commandArgsPlusMatch("scan_h=");
  if (arg && *arg) x_h = static_cast<int>(strtol(arg + strlen("+scan_h="), nullptr, 0));
  int shift = 0;
  arg = Verilated::commandArgsPlusMatch("scan_shift=");
  if (arg && *arg) shift = static_cast<int>(strtol(arg + strlen("+scan_shift="), nullptr, 0));
  if (!expect(x_h >= 0 && x_h < 144, "hypothesis %d is not in passes 0 to 2", x_h)) return;
  const int pass = x_h / 48;

  // Eight carriers of N_W 4096 end 64 preambles within a word, carrier 0's four-word one at x_h first
  const int fill_carriers = 8;
  const int late = fill_carriers;
  const int x_sig = 5;
  const int e_sig = 12;
  const double level = -11.0;
  std::vector<Lane> lanes(static_cast<size_t>(fill_carriers + 1));
  int placed = 0;
  for (int c = 0; c < fill_carriers; ++c) {
    Lane& lane = lanes[static_cast<size_t>(c)];
    lane.carrier = c;
    lane.cfg = fast_config(4, 1);
    lane.cfg.nw_code = 2;
    lane.cfg.window_offset = static_cast<uint16_t>(250 * c);
    const int count = nd::kNumTombs / fill_carriers;

    // Carrier 0 keeps its other preambles after the four-word one, so that it ends first
    const int first = c == 0 ? x_h + 8 : 4 + (c % 5);
    const int step = (188 - first) / (c == 0 ? count - 1 : count);
    for (int k = c == 0 ? 1 : 0; k < count; ++k, ++placed) {
      int sig = (c + 3 * k + 1) % 16;
      if (c == 0 && sig == x_sig) sig = 15;
      double h = c == 0 ? first + step * (k - 1) : first + step * k;
      lane.terminals.push_back(
          terminal_at(lane.cfg, 1, h, sig, level, 300.0 * (k % 5), 4, true));
    }
  }
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, x_h, x_sig, level, -400.0, 4, true));
  ++placed;

  // One more word at that cell in slot 6 is found by the search of that slot. A longer preamble
  // would end as a running reject at word R and leave no tombstone.
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 6, x_h, x_sig, level, -400.0, 1, false));
  expect_eq(placed, nd::kNumTombs, "preambles that fill the tombstones");

  // Place the new tombstone in the middle of the pass after the one that reads the old
  // tombstone's hit, so that the hit is held until the next pass's statistics arrive. A pass
  // takes N_W + 25 cycles.
  const uint64_t chip_a = env.capacity >> lanes[0].cfg.rate;
  const uint64_t nw_a = static_cast<uint64_t>(lanes[0].cfg.nw());
  const uint64_t pass_cycles = nw_a + 25;
  const uint64_t job_start = 7 * nw_a + nd::kWindowChips;
  const uint64_t read_cycles = pass * pass_cycles + nw_a + 4 * static_cast<uint64_t>(x_h % 48);
  const uint64_t place_cycles = (pass + 1) * pass_cycles + pass_cycles / 2;
  const int64_t lead = static_cast<int64_t>(place_cycles / chip_a) + shift;

  // The late carrier ends a one-word preamble then, at 5.12 Mcps and h 186, so that the later
  // search of its position comes soon after the new tombstone's expiry
  Lane& b = lanes[static_cast<size_t>(late)];
  b.carrier = late;
  b.cfg = fast_config(4, 1);
  const double late_h = 186;
  const uint64_t chip_b = env.capacity >> b.cfg.rate;
  const uint64_t late_end = 3 * 1024 + static_cast<uint64_t>(late_h + 1) / 2;
  const int64_t delay = (static_cast<int64_t>(job_start) + lead) * static_cast<int64_t>(chip_a) -
                        static_cast<int64_t>(late_end * chip_b);
  if (!expect(delay > 0, "late carrier delay %lld cycles", static_cast<long long>(delay))) return;
  b.delay = static_cast<uint64_t>(delay);
  b.terminals.push_back(terminal_at(b.cfg, 1, late_h, e_sig, shape.late_level, 200.0, 1, true));

  // A second preamble at the same position in slot 4, after that tombstone has expired
  b.terminals.push_back(terminal_at(b.cfg, 4, late_h, e_sig, shape.late_level, -500.0, 1, true));

  // The model decides ownership at once, so give it carrier 0's search between the read of the
  // old tombstone's hit and the replacement
  const uint64_t model_cycles = read_cycles + (place_cycles - read_cycles) / 3;
  env.model.set_search_latency(0, static_cast<uint32_t>(model_cycles / chip_a + 1));
  info("search of carrier 0 slot 6 ready at its chip %llu; hit at h %d read about %llu cycles "
       "later in pass %d; new tombstone placed near chip %lld; model search after %llu chips",
       static_cast<unsigned long long>(job_start), x_h,
       static_cast<unsigned long long>(read_cycles), pass,
       static_cast<long long>(static_cast<int64_t>(job_start) + lead),
       static_cast<unsigned long long>(model_cycles / chip_a + 1));
  start_lanes(env, lanes, 8, 55);

  // Watch the model's tombstones for the placement that replaces the four-word preamble's
  const Replacement watch = watch_replacement(env, late, e_sig, x_sig, 200, kServeEvery);
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();

  // The scenario needs all 64 tombstones live, the four-word preamble's replaced after the hit
  expect(watch.seen, "model: the late carrier's first preamble left no tombstone");
  expect_eq(watch.live_before, nd::kNumTombs, "model: live tombstones before the replacement");
  expect(watch.replaced, "model: the four-word preamble's tombstone was not the one replaced");
  for (const nd::JobRecord& j : env.model.jobs)
    if (j.carrier == 0 && j.slot == 6) {
      info("model: carrier 0 slot 6 search at chip %llu, %zu tombstone hits, %zu released",
           static_cast<unsigned long long>(j.ready_chip), j.peaks.owner_hits.size(),
           j.peaks.released.size());
      expect(j.ready_chip < watch.placed_chip,
             "model: carrier 0 search not before the replacement");
    }
  expect_eq(env.read_carrier(0, reg::kRejects), env.model.counters(0).rejects,
            "carrier 0 REJECTS: the old tombstone owned the hit");

  // The new tombstone is not renewed, so the second preamble is found in slot 4 and reported
  expect_eq(env.model.counters(late).detects, 2, "model: DETECTS of the late carrier");
  expect_eq(env.read_carrier(late, reg::kDetects), 2, "late carrier DETECTS");
  bool first = false, second = false;
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    if (d.carrier != late || d.sig != e_sig) continue;
    info("late carrier report: %s", describe(s.words).c_str());
    if (d.slot == 1) first = true;
    if (d.slot == 4) second = true;
  }
  expect(first, "late carrier: no report of the preamble that placed the new tombstone");
  expect(second, "late carrier: no report from slot 4, so the new tombstone was renewed");
}

}  // namespace

TB_TEST(renew_scan, 4500000) {
  renew_scan(env, ScanShape());
}

TB_TEST(renew_scan_pass1, 4500000) {
  ScanShape shape;
  shape.x_h = 93;
  renew_scan(env, shape);
}
