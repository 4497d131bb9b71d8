// Frame ticks at random instants

#include <algorithm>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "tb_counts.h"
#include "tb_pairs.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

// What a tick meets on one carrier, by the slot timing before it
enum Kind {
  kBeforeFirst,   // no slot started since the restart
  kBeforeAgain,   // no slot started since a moved tick
  kAfterAligned,  // moved, after an aligned tick and before its slot 0
  kSameChip,      // at the chip count of the last tick, so aligned
  kAligned,       // new slot 0 where the next slot would have started
  kFirstChips,    // moved, filling chip 2 to 96 of a slot
  kMiddle,        // moved, mid-slot
  kLastChips,     // moved, filling one of the last 96 chips of a slot
  kBoundary,      // moved, filling chip 0 or 1 of a slot
  kKinds
};

const char* const kKindNames[kKinds] = {
    "before the first slot 0",     "again before a new slot 0", "moved after an aligned tick",
    "at the chip of the last tick", "aligned",                  "moved in the first 96 chips",
    "moved mid-slot",              "moved in the last 96 chips", "moved on a slot boundary"};

// Instants aimed at one carrier's slot timing, and a quiet stretch between groups of them
enum Plan {
  kPlanFirst,
  kPlanAligned,
  kPlanEarly,
  kPlanMiddle,
  kPlanLate,
  kPlanBoundary,
  kPlanRepeat,
  kPlanAlignedMoved,
  kPlanPair,
  kPlanQuiet,
  kPlans
};

const char* const kPlanNames[kPlans] = {
    "before slot 0", "aligned", "early", "mid-slot", "late", "boundary",
    "several before slot 0", "aligned, then moved", "on the pair", "quiet"};

struct Tick {
  int carrier = 0;
  uint64_t chip = 0;   // chips of the carrier completed at the tick
  bool mid = false;    // after the first sample of the chip being filled
  uint64_t delay = 1;  // cycles after the beat
  Plan plan = kPlanFirst;
};

// Slot timing of a carrier as the ticks leave it
struct Timing {
  uint64_t anchor = 0;
  bool from_tick = false;
  bool aligned = false;        // the anchor came from an aligned tick
  uint64_t last_tick = ~0ull;  // chip count at the last tick
  bool in_progress = false;    // a slot has started and no moved tick came after it
  uint32_t rule_drops = 0;
};

// Samples of one lane, made as the run goes so that terminals can follow the ticks
struct Source {
  std::unique_ptr<nd::Channel> single;
  std::unique_ptr<nd::DualChannel> dual;
  uint64_t lead = 0;  // beats ahead of the run's first sample
  std::vector<nd::Terminal> terminals;
};

constexpr int kPairPrimary = 6;
constexpr uint64_t kRunCycles = 700000;
constexpr uint64_t kQuietCycles = 100000;
constexpr size_t kQueueLow = 150;

}  // namespace

TB_TEST(tick_random, 1600000) {
  Random rnd(0x7a11c0 + env.seed);
  setup_block(env, 16, 1);
  env.use_pairs();

  // Carriers at two chip rates, two word lengths, every M and five window offsets. Every tick
  // anchors all carriers at once, and the offsets end their windows at different times so that
  // no search job waits for another. A job that waits past the model's 4,000-cycle margin
  // would leave a report with a noise field that the model does not flag.
  struct Pick {
    int carrier;
    int rate, nw_code, m_code, r;
    uint16_t offset;
    bool pair;
  } picks[] = {{0, 2, 0, 1, 4, 0, false},   {2, 1, 0, 0, 5, 263, false},
               {3, 1, 0, 2, 4, 545, false}, {5, 2, 1, 1, 4, 1654, false},
               {kPairPrimary, 2, 0, 1, 4, 333, true}};
  std::vector<Lane> lanes;
  for (const Pick& p : picks) {
    Lane lane;
    lane.carrier = p.carrier;
    lane.cfg = carrier_config(p.rate, p.nw_code, p.m_code, p.r, 1);
    lane.cfg.window_offset = p.offset;
    if (p.pair) lane.cfg = paired(lane.cfg);
    lanes.push_back(lane);
  }
  recommend_nearfar(lanes);
  const uint32_t capacity = 128;
  expect_eq(admitting_capacity(lanes, {capacity}), capacity, "admission at CAPACITY 128");
  env.set_capacity(capacity);

  // Commit and enable, then start each stream with a short queue
  for (Lane& lane : lanes)
    expect_eq(env.commit(lane.carrier, lane.cfg, lane.nearfar), 0, "lane commit");
  env.set_ctrl(true, true);
  env.bench.run(16);
  const uint64_t start = env.bench.now();
  Source sources[kCarriers];
  for (const Lane& lane : lanes) {
    const int c = lane.carrier;
    Source& src = sources[c];
    nd::ChannelConfig ch;
    ch.chip_rate = 1.28e6 * (1 << lane.cfg.rate);
    ch.noise_rms = kNoiseRms;
    ch.gold_code = env.glb.gold_code;
    ch.nw = lane.cfg.nw();
    ch.seed = 4000 + env.seed * 100 + static_cast<uint64_t>(c);
    const uint64_t first = start + 3 * static_cast<uint64_t>(c);
    if (lane.cfg.pair) {
      // The pair restarts after the primary's first beat, so both branches lead with one
      src.dual.reset(new nd::DualChannel(ch));
      src.lead = 1;
      env.bench.axis.append(c, {0});
      env.bench.axis.append(c + 1, {0});
      std::vector<nd::Iq> primary, secondary;
      src.dual->next(2 * kQueueLow, primary, secondary);
      env.bench.axis.order_pair(c / 2, true);
      env.stream(c, primary, first);
      env.stream(c + 1, secondary, first + 12);
    } else {
      src.single.reset(new nd::Channel(ch));
      env.stream(c, src.single->next(2 * kQueueLow), first);
    }
  }

  // Keep each queue short, and stop making samples at the end of the run
  bool making = true;
  auto top_up = [&] {
    if (!making) return;
    for (const Lane& lane : lanes) {
      const int c = lane.carrier;
      const auto& s = env.bench.axis.streams[c];
      if (s.tdata.size() - s.next >= kQueueLow) continue;
      Source& src = sources[c];
      if (src.dual) {
        std::vector<nd::Iq> primary, secondary;
        src.dual->next(kQueueLow, primary, secondary);
        env.bench.axis.append(c, to_tdata(primary));
        env.bench.axis.append(c + 1, to_tdata(secondary));
      } else {
        env.bench.axis.append(c, to_tdata(src.single->next(kQueueLow)));
      }
    }
  };

  // Place a terminal in the window of the first slot that its samples have not reached
  Timing timing[kCarriers];
  auto config = [&](int c) -> const nd::CarrierConfig& { return env.cfg[c]; };
  uint32_t terminals = 0;
  auto place = [&](const Lane& lane) {
    const int c = lane.carrier;
    const nd::CarrierConfig& k = config(c);
    Source& src = sources[c];
    const uint64_t made = src.dual ? src.dual->branch(0).position() : src.single->position();
    const double nw = k.nw();
    double slot_half = 2.0 * static_cast<double>(timing[c].anchor + k.window_offset);
    while (slot_half < static_cast<double>(made) + 16.0) slot_half += 2.0 * nw;
    nd::Terminal t;
    t.start_half = slot_half + rnd.range(6, 184) + rnd.uniform(0.0, 1.0);

    // At most three on the air at once, each with a signature of its own
    uint32_t busy = 0;
    int on_air = 0;
    for (const nd::Terminal& other : src.terminals) {
      if (other.start_half + 2.0 * nw * (other.words + 1) + 400.0 < t.start_half) continue;
      busy |= 1u << other.sig;
      ++on_air;
    }
    if (on_air >= 3) return;
    do {
      t.sig = static_cast<int>(rnd.below(16));
    } while (busy >> t.sig & 1);
    t.freq_hz = rnd.uniform(-2000.0, 2000.0);

    // Keep below the level that the harness expects to be reported, because it places the
    // windows by the restart and not by the ticks
    t.ec_n0_db = crossing_db(k, t.freq_hz) + rnd.uniform(5.0, 7.0);
    t.phase = rnd.uniform(0.0, 6.28);
    t.words = k.r;
    t.cuw = !rnd.chance(0.2);
    if (src.dual) src.dual->add(t, nd::PowerSplit());
    else src.single->add(t);
    nd::Terminal in_stream = t;
    in_stream.start_half += static_cast<double>(src.lead);
    env.placed.push_back({c, in_stream});
    src.terminals.push_back(t);
    ++terminals;
  };
  for (const Lane& lane : lanes) place(lane);

  // Groups of instants, each group shuffled, with a quiet stretch after the first tick and
  // between groups so that jobs complete and contexts start
  std::vector<std::vector<Plan>> groups = {
      {kPlanRepeat, kPlanAligned, kPlanEarly, kPlanBoundary},
      {kPlanAlignedMoved, kPlanPair, kPlanMiddle, kPlanLate},
      {kPlanAlignedMoved, kPlanRepeat, kPlanBoundary, kPlanPair}};
  std::vector<Plan> plans = {kPlanFirst};
  for (std::vector<Plan>& group : groups) {
    for (size_t i = group.size(); i > 1; --i) std::swap(group[i - 1], group[rnd.below(i)]);
    plans.push_back(kPlanQuiet);
    plans.insert(plans.end(), group.begin(), group.end());
  }

  // Next slot start of a carrier at or after a chip
  auto start_from = [&](int c, uint64_t chip) {
    const uint64_t nw = static_cast<uint64_t>(config(c).nw());
    uint64_t first = timing[c].anchor + config(c).window_offset;
    if (chip <= first) return first;
    return first + (chip - first + nw - 1) / nw * nw;
  };

  // Turn a plan into its ticks
  uint32_t repeats = 0;
  uint32_t boundaries = 0;
  auto plan_ticks = [&](Plan plan, std::deque<Tick>& out) {
    int c = lanes[rnd.below(lanes.size())].carrier;
    if (plan == kPlanFirst) c = 5;
    if (plan == kPlanPair) c = kPairPrimary;
    if (plan == kPlanRepeat || plan == kPlanAlignedMoved) {
      const int wide[] = {2, 3, 5, kPairPrimary};
      c = wide[rnd.below(4)];
    }
    const nd::CarrierConfig& k = config(c);
    const uint64_t nw = static_cast<uint64_t>(k.nw());
    const uint64_t offset = k.window_offset;
    const uint64_t least = env.model.chips(c) + 4 + rnd.below(nw / 8);
    const auto delay = [&] { return c == kPairPrimary ? 1 + rnd.below(8) : 1 + rnd.below(4); };
    Tick t;
    t.carrier = c;
    t.plan = plan;
    t.mid = rnd.chance(0.5);
    t.delay = delay();
    switch (plan) {
      case kPlanFirst:
        t.chip = static_cast<uint64_t>(rnd.range(200, static_cast<int>(offset) - 200));
        break;
      case kPlanAligned:
        t.chip = start_from(c, least + offset) - offset;
        break;
      case kPlanEarly:
        t.chip = start_from(c, least) + 2 + rnd.below(95);
        break;
      case kPlanMiddle:
        t.chip = start_from(c, least) + 200 + rnd.below(nw - 400);
        break;
      case kPlanLate:
        t.chip = start_from(c, least) + nw - 1 - rnd.below(96);
        break;
      case kPlanBoundary: {
        // The first one fills chip 1, which no offset here makes aligned
        const int64_t around[] = {-1, 0, 0, 1, 1, 95, 96};
        t.chip = start_from(c, least) + (boundaries++ ? around[rnd.below(7)] : 1);
        break;
      }
      case kPlanRepeat: {
        // A moved tick, then one to three more up to its slot 0, the first repeat once in the
        // same chip
        t.chip = least + rnd.below(nw / 4);
        t.mid = false;
        out.push_back(t);
        const uint64_t slot0 = t.chip + offset;
        const int more = rnd.range(repeats == 0 ? 2 : 1, 3);
        Tick next = t;
        for (int i = 0; i < more && next.chip < slot0; ++i) {
          next.mid = false;
          next.delay = delay();
          if (i == 0 && (repeats == 0 || rnd.chance(0.3))) next.mid = true;
          else if (next.chip + 4 < slot0) next.chip += 1 + rnd.below((slot0 - next.chip) / 2);
          else next.chip = slot0;
          out.push_back(next);
        }
        ++repeats;
        return;
      }
      case kPlanAlignedMoved: {
        // An aligned tick, then a moved one before its slot 0 or filling its first chip
        t.chip = start_from(c, least + offset) - offset;
        out.push_back(t);
        Tick moved = t;
        moved.chip = rnd.chance(0.25) ? t.chip + offset : t.chip + 1 + rnd.below(offset - 1);
        moved.mid = rnd.chance(0.5);
        moved.delay = delay();
        out.push_back(moved);
        return;
      }
      case kPlanPair: {
        const uint64_t s = start_from(c, least);
        const uint64_t where[] = {s + 2 + rnd.below(95), s + 200 + rnd.below(nw - 400), s,
                                  s + 1};
        t.chip = where[rnd.below(4)];
        break;
      }
      default:
        return;
    }
    out.push_back(t);
  };

  // Classify a tick on every running carrier, hand it to the model, then place terminals in
  // the new windows
  uint32_t kinds[kKinds] = {};
  uint32_t plan_count[kPlans] = {};
  uint32_t between_pair = 0;
  std::deque<Tick> queue;
  bool armed = false;
  uint32_t sent = 0;
  auto model_tick = env.bench.axis.on_tick;
  env.bench.axis.on_tick = [&](uint64_t cycle) {
    expect(armed && !queue.empty(), "frame tick at cycle %llu that the test did not plan",
           static_cast<unsigned long long>(cycle));
    const Tick t = queue.empty() ? Tick() : queue.front();
    const uint64_t chips = env.model.chips(t.carrier);
    expect(chips == t.chip, "tick aimed at carrier %d chip %llu came at chip %llu", t.carrier,
           static_cast<unsigned long long>(t.chip), static_cast<unsigned long long>(chips));
    ++sent;
    ++plan_count[t.plan];
    const auto& streams = env.bench.axis.streams;
    const bool between = streams[kPairPrimary].next == streams[kPairPrimary + 1].next + 1;
    if (between) ++between_pair;
    std::string line;
    for (const Lane& lane : lanes) {
      const int c = lane.carrier;
      const nd::CarrierConfig& k = config(c);
      const uint64_t nw = static_cast<uint64_t>(k.nw());
      const uint64_t off = k.window_offset;
      const uint64_t now = env.model.chips(c);
      Timing& tm = timing[c];
      const uint64_t first = tm.anchor + off;
      const bool started = now > first;
      if (started) tm.in_progress = true;
      // A slot starts once its first chip is in, so a tick filling chip 0 of a slot is still
      // in the slot before it
      Kind kind;
      bool aligned;
      uint64_t slot = 0, position = 0;
      if (!started) {
        aligned = now == tm.anchor;
        if (tm.from_tick && now == tm.last_tick) kind = kSameChip;
        else if (!tm.from_tick) kind = kBeforeFirst;
        else kind = tm.aligned && tm.in_progress ? kAfterAligned : kBeforeAgain;
      } else {
        slot = (now - first) / nw;
        position = (now - first) % nw;
        const uint64_t next = position == 0 ? now : first + (slot + 1) * nw;
        aligned = now + off == next;
        if (aligned) kind = kAligned;
        else if (position <= 1) kind = kBoundary;
        else if (position <= 96) kind = kFirstChips;
        else if (position >= nw - 96) kind = kLastChips;
        else kind = kMiddle;
      }
      ++kinds[kind];

      // A moved tick drops the job of the slot in progress, which an aligned tick leaves alone
      const bool drop = !aligned && tm.in_progress;
      if (drop) ++tm.rule_drops;
      char part[160];
      if (started)
        snprintf(part, sizeof part, " c%d %s (filling chip %llu of slot %llu)%s;", c,
                 kKindNames[kind], static_cast<unsigned long long>(position),
                 static_cast<unsigned long long>(slot), drop ? " drops" : "");
      else
        snprintf(part, sizeof part, " c%d %s%s;", c, kKindNames[kind], drop ? " drops" : "");
      line += part;
      if (!aligned) tm.in_progress = false;
      tm.aligned = aligned;
      tm.anchor = now;
      tm.from_tick = true;
      tm.last_tick = now;
    }
    info("tick %u (%s, carrier %d chip %llu%s%s):%s", sent, kPlanNames[t.plan], t.carrier,
         static_cast<unsigned long long>(t.chip), t.mid ? " mid-chip" : "",
         between ? ", between the pair's beats" : "", line.c_str());
    model_tick(cycle);
    if (!queue.empty()) queue.pop_front();
    armed = false;
    for (const Lane& lane : lanes)
      if (rnd.chance(0.75)) place(lane);
  };

  // Arm the next tick once the last has gone
  size_t next_plan = 0;
  uint64_t quiet_until = 0;
  auto arm = [&] {
    if (armed || env.bench.now() < quiet_until) return;
    while (queue.empty() && next_plan < plans.size()) {
      const Plan plan = plans[next_plan++];
      if (plan == kPlanQuiet) {
        quiet_until = env.bench.now() + kQuietCycles;
        return;
      }
      plan_ticks(plan, queue);
    }
    if (queue.empty()) return;
    const Tick& t = queue.front();
    const auto& s = env.bench.axis.streams[t.carrier];
    const size_t lead = static_cast<size_t>(sources[t.carrier].lead);
    const size_t beat = lead + static_cast<size_t>(2 * t.chip - 1 + (t.mid ? 1 : 0));
    expect(beat >= s.next, "tick planned in the past on carrier %d", t.carrier);
    env.bench.axis.tick_after(t.carrier, beat, t.delay);
    armed = true;
  };

  // Run until every plan has its ticks and the run is long enough
  uint64_t next_serve = env.bench.now() + 3000;
  auto step = [&] {
    env.bench.step();
    if (env.bench.now() >= next_serve) {
      env.ring.service();
      next_serve = env.bench.now() + 3000;
    }
  };
  while (armed || next_plan < plans.size() || env.bench.now() < start + kRunCycles) {
    arm();
    top_up();
    step();
    if (env.bench.now() > start + kRunCycles + 480000) break;
  }
  making = false;

  // Let the queues run out, extended to the model's last job, then the last words and reports
  stream_lanes(env, lanes, step);
  uint64_t tail = 0;
  for (const Lane& lane : lanes) tail = std::max(tail, word_cycles(env, lane.cfg));
  env.run(tail / 4 + 20000, 3000);
  env.set_ctrl(false, true);
  env.run(8000, 3000);
  env.ring.service();
  info("traffic done");

  // Ticks sent, and what they met
  expect(!armed && next_plan == plans.size(), "planned ticks not sent");
  expect_eq(env.bench.axis.ticks, sent, "frame ticks sent");
  info("%u frame ticks, %u terminals placed", sent, terminals);
  for (int p = 0; p < kPlanQuiet; ++p) info("  plan %s: %u ticks", kPlanNames[p], plan_count[p]);
  info("what the ticks met on the carriers:");
  for (int k = 0; k < kKinds; ++k) {
    info("  %s: %u", kKindNames[k], kinds[k]);
    expect(kinds[k] > 0, "no tick %s", kKindNames[k]);
  }
  info("  between the pair's beats: %u", between_pair);
  expect(between_pair > 0, "no tick between the pair's beats");

  // Every counter and report against the model, DROPPED_HYPS exactly
  for (const Lane& lane : lanes) {
    const int c = lane.carrier;
    const uint32_t seen = env.read_carrier(c, reg::kDroppedHyps);
    info("carrier %d: DROPPED_HYPS %u, model %u, %u jobs dropped by the tick rule", c, seen,
         env.model.counters(c).dropped_hyps, timing[c].rule_drops);
    expect_eq(seen, nd::kNumHyps * timing[c].rule_drops, "DROPPED_HYPS against the tick rule");
  }
  env.compare_reports();
  env.check_counters();
  check_counter_ranges(env);
  check_pair_flags(env);
}
