// Frame ticks that move the slot timing

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <functional>
#include <utility>
#include <vector>

#include "tb_pairs.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint32_t kCapacityTick = 40;  // 10 cycles a chip at 5.12 Mcps
constexpr uint32_t kJobHyps = 192;
constexpr uint64_t kCheckDelay = 300;  // cycles from a tick to the DROPPED_HYPS read after it

// A frame tick in the middle of a chip of the run, with DROPPED_HYPS of the carrier after it
struct Tick {
  uint64_t chip;
  uint32_t dropped;
};

// Send ticks in order, each one cycle after the carrier's beat of the first sample of its chip
class TickPlan {
 public:
  TickPlan(Env& env, int carrier, size_t lead_beats, std::vector<Tick> ticks)
      : env_(env), carrier_(carrier), lead_(lead_beats), ticks_(std::move(ticks)) {
    model_tick_ = env.bench.axis.on_tick;
    env.bench.axis.on_tick = [this](uint64_t cycle) { on_tick(cycle); };
    arm();
  }

  ~TickPlan() { env_.bench.axis.on_tick = model_tick_; }

  size_t sent() const { return sent_; }
  size_t size() const { return ticks_.size(); }

  // Read DROPPED_HYPS once the latest tick has settled
  void poll() {
    if (!checking_ || env_.bench.now() < check_at_) return;
    checking_ = false;
    const Tick& t = ticks_[sent_ - 1];
    uint32_t seen = env_.read_carrier(carrier_, reg::kDroppedHyps);
    uint32_t model = env_.model.counters(carrier_).dropped_hyps;
    info("after tick %zu: DROPPED_HYPS %u, model %u, rule %u", sent_, seen, model, t.dropped);
    expect_eq(seen, t.dropped, "DROPPED_HYPS after the tick against the rule");
    expect_eq(model, t.dropped, "model DROPPED_HYPS after the tick against the rule");
  }

 private:
  void arm() {
    if (sent_ == ticks_.size()) return;
    env_.bench.axis.tick_after(carrier_, lead_ + 2 * ticks_[sent_].chip, 1);
  }

  void on_tick(uint64_t cycle) {
    model_tick_(cycle);
    if (!expect(sent_ < ticks_.size(), "frame tick beyond the plan")) return;
    const Tick& t = ticks_[sent_];
    uint64_t chip = env_.model.chips(carrier_);
    info("frame tick %zu at carrier %d chip %llu, new slot 0 at chip %llu", sent_ + 1, carrier_,
         static_cast<unsigned long long>(chip),
         static_cast<unsigned long long>(chip + env_.cfg[carrier_].window_offset));
    expect_eq(chip, t.chip, "chip filled at the frame tick");

    // Check that a pair's tick falls between the two beats of one instant
    if (lead_ > 0)
      expect_eq(env_.bench.axis.streams[carrier_ + 1].next, lead_ + 2 * t.chip,
                "secondary beats taken before the tick");
    ++sent_;
    checking_ = true;
    check_at_ = cycle + kCheckDelay;
    arm();
  }

  Env& env_;
  int carrier_;
  size_t lead_;
  std::vector<Tick> ticks_;
  std::function<void(uint64_t)> model_tick_;
  size_t sent_ = 0;
  bool checking_ = false;
  uint64_t check_at_ = 0;
};

// One carrier or pair at 5.12 Mcps, N_W 1024, M 256, R 4, N_MD 1
Lane tick_lane(int carrier, uint16_t window_offset, bool pair) {
  Lane lane;
  lane.carrier = carrier;
  lane.cfg = fast_config(4, 1);
  lane.cfg.window_offset = window_offset;
  if (pair) {
    lane.cfg = paired(lane.cfg);
    lane.secondary_lag = 2;
  }
  return lane;
}

// Commit and enable the lane with samples to a last chip
void start_tick_lane(Env& env, Lane& lane, uint64_t last_chip, uint64_t seed) {
  const uint64_t nw = static_cast<uint64_t>(lane.cfg.nw());
  const uint64_t after = last_chip - lane.cfg.window_offset;
  std::vector<Lane> lanes{lane};
  start_lanes(env, lanes, static_cast<uint32_t>(after / nw), seed,
              static_cast<uint32_t>(after % nw));
}

// Stream to the end as run_lanes does, reading DROPPED_HYPS after each tick
void run_ticks(Env& env, const Lane& lane, TickPlan& plan) {
  constexpr uint64_t serve_every = 3000;
  std::vector<Lane> lanes{lane};

  // Stream, serving the ring
  uint64_t next_serve = env.bench.now() + serve_every;
  stream_lanes(env, lanes, [&] {
    env.bench.step();
    plan.poll();
    if (env.bench.now() >= next_serve) {
      env.ring.service();
      next_serve = env.bench.now() + serve_every;
    }
  });
  expect_eq(plan.sent(), plan.size(), "frame ticks sent");

  // Let the last words and reports finish, then stop
  env.run(word_cycles(env, lane.cfg) / 4 + 20000, serve_every);
  env.set_ctrl(false, true);
  env.run(8000, serve_every);
  env.ring.service();
  info("traffic done");
}

// The terminal's report under the timing of the last tick, then DROPPED_HYPS against the rule
void check_tick_run(Env& env, int carrier, const nd::Terminal& t, uint32_t slot,
                    uint64_t slot_chip, uint32_t dropped) {
  env.compare_reports();
  env.check_counters();

  const nd::CarrierConfig& cfg = env.cfg[carrier];
  const uint32_t mask = static_cast<uint32_t>(2 * cfg.nw() - 1);
  const double h = t.start_half - 2.0 * static_cast<double>(slot_chip);
  const uint32_t pos = static_cast<uint32_t>(std::llround(t.start_half)) & mask;
  expect_eq(env.ring.seen.size(), 1, "reports for one preamble after the ticks");
  const SeenReport* found = nullptr;
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    uint32_t dist = (d.pos - pos) & mask;
    dist = std::min(dist, mask + 1 - dist);
    info("report: carrier %d sig %d slot %u pos %u (terminal pos %u), ending %d, PW %d MD %d",
         d.carrier, d.sig, d.slot, d.pos, pos, d.ending, d.pw, d.md);
    if (d.carrier == carrier && d.sig == t.sig && dist <= 1) found = &s;
  }
  if (expect(found != nullptr, "carrier %d sig %d: no report at pos %u", carrier, t.sig, pos)) {
    Report d = decode(found->words);
    expect_eq(d.slot, slot, "report slot under the new timing");
    expect_eq(d.ending, 1, "report ending (PTI)");
    expect_eq(d.pw + d.md, cfg.r, "PW + MD of the report");
    expect_eq(d.m_code, cfg.m_code, "report M code");
    expect(std::fabs(d.timing - 64.0 * h) <= 24.0, "timing %d, terminal at h %.1f", d.timing, h);
    double freq = t.freq_hz / (1.28e6 * (1 << cfg.rate) / (2.0 * cfg.m())) * 32768.0;
    double err = std::fabs(d.freq - freq);
    err = std::min(err, 65536.0 - err);
    expect(err <= 1600.0, "frequency %d, terminal at %.0f", d.freq, freq);
  }

  uint32_t seen = env.read_carrier(carrier, reg::kDroppedHyps);
  info("carrier %d DROPPED_HYPS %u, model %u, rule %u", carrier, seen,
       env.model.counters(carrier).dropped_hyps, dropped);
  expect_eq(seen, dropped, "DROPPED_HYPS against the rule");
  expect_eq(env.model.counters(carrier).dropped_hyps, dropped,
            "model DROPPED_HYPS against the rule");
}

// Two moved ticks, the second before the slot 0 that the first anchored, on a carrier or a pair
void moved_twice(Env& env, bool pair) {
  setup_block(env, 16, 1);
  if (pair) env.use_pairs();
  env.set_capacity(kCapacityTick);
  const int carrier = 0;
  const uint64_t w = 200;
  const uint64_t nw = 1024;
  Lane lane = tick_lane(carrier, static_cast<uint16_t>(w), pair);

  // Tick 1 in slot 1, 500 chips in, moves slot 0 off slot 2
  const uint64_t first = w + nw + 500;

  // Tick 2 100 chips later, before the slot 0 of tick 1
  const uint64_t second = first + 100;
  const uint64_t slot1 = second + w + nw;
  nd::Terminal t = terminal_at_chip(slot1, 100, 6, -8.0, 800.0, 4, true);
  lane.terminals.push_back(t);
  start_tick_lane(env, lane, slot1 + 8 * nw + 40, 20);
  info("slot 1 of the run at chip %llu, ticks at chips %llu and %llu, terminal at chip %llu",
       static_cast<unsigned long long>(w + nw), static_cast<unsigned long long>(first),
       static_cast<unsigned long long>(second), static_cast<unsigned long long>(slot1));

  TickPlan plan(env, carrier, pair ? 1 : 0, {{first, kJobHyps}, {second, kJobHyps}});
  run_ticks(env, lane, plan);
  check_tick_run(env, carrier, t, 1, slot1, kJobHyps);
  if (pair) {
    check_pair_flags(env);
    expect_eq(env.read_carrier(carrier + 1, reg::kDroppedHyps), 0, "secondary DROPPED_HYPS");
  }
}

}  // namespace

TB_TEST(tick_moved_twice, 600000) { moved_twice(env, false); }

TB_TEST(pair_tick_twice, 600000) { moved_twice(env, true); }

TB_TEST(tick_aligned_moved, 600000) {
  setup_block(env, 16, 1);
  env.set_capacity(kCapacityTick);
  const uint64_t w = 260;
  const uint64_t nw = 1024;
  Lane lane = tick_lane(0, static_cast<uint16_t>(w), false);

  // Aligned tick in slot 1, its slot 0 at the start of slot 2
  const uint64_t aligned = w + 2 * nw - w;

  // Moved tick 150 chips later, still in slot 1
  const uint64_t moved = aligned + 150;
  const uint64_t slot1 = moved + w + nw;
  nd::Terminal t = terminal_at_chip(slot1, 57, 11, -8.0, -1200.0, 4, true);
  lane.terminals.push_back(t);
  start_tick_lane(env, lane, slot1 + 8 * nw + 40, 21);
  info("ticks at chips %llu (aligned) and %llu (moved), terminal slot at chip %llu",
       static_cast<unsigned long long>(aligned), static_cast<unsigned long long>(moved),
       static_cast<unsigned long long>(slot1));

  TickPlan plan(env, 0, 0, {{aligned, 0}, {moved, kJobHyps}});
  run_ticks(env, lane, plan);
  check_tick_run(env, 0, t, 1, slot1, kJobHyps);
}

TB_TEST(tick_moved_many, 600000) {
  setup_block(env, 16, 1);
  env.set_capacity(kCapacityTick);
  const uint64_t w = 170;
  const uint64_t nw = 1024;
  Lane lane = tick_lane(0, static_cast<uint16_t>(w), false);

  // Tick before the first slot 0, which then starts at chip 230
  const uint64_t early = 60;

  // Moved tick 400 chips into slot 1, then three more, each before the last one's slot 0
  const uint64_t moved = early + w + nw + 400;
  const std::vector<uint64_t> more = {moved + 36, moved + 86, moved + 146};
  const uint64_t slot1 = more.back() + w + nw;
  nd::Terminal t = terminal_at_chip(slot1, 140, 3, -8.0, 2100.0, 4, true);
  lane.terminals.push_back(t);
  start_tick_lane(env, lane, slot1 + 8 * nw + 40, 22);
  info("ticks at chips %llu (before slot 0), %llu (moved), %llu, %llu and %llu, terminal slot at "
       "chip %llu",
       static_cast<unsigned long long>(early), static_cast<unsigned long long>(moved),
       static_cast<unsigned long long>(more[0]), static_cast<unsigned long long>(more[1]),
       static_cast<unsigned long long>(more[2]), static_cast<unsigned long long>(slot1));

  std::vector<Tick> ticks = {{early, 0}, {moved, kJobHyps}};
  for (uint64_t chip : more) ticks.push_back({chip, kJobHyps});
  TickPlan plan(env, 0, 0, ticks);
  run_ticks(env, lane, plan);
  check_tick_run(env, 0, t, 1, slot1, kJobHyps);
}
