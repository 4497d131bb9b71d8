// Ring resize, tombstone eviction and displacement churn

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <cstring>
#include <utility>
#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint64_t kServeEvery = 3000;

// Ring pointers and the settings behind the COUNT level
struct RingState {
  uint32_t size = 16;
  uint32_t rd = 0;
  uint32_t wr = 0;
  uint32_t coal = 1;

  uint32_t unread() const { return (wr + size - rd) % size; }
  bool level() const { return coal != 0 && unread() >= coal; }
};

// Check o_irq in every cycle against the COUNT level of the registers in force a cycle earlier
class CountWatch {
 public:
  CountWatch(Env& env, const RingState& start) : env_(env) {
    history_.push_back({0, start});
    env_.bench.monitors.push_back([this] { check(); });
  }

  ~CountWatch() { env_.bench.monitors.pop_back(); }

  const RingState& state() const { return history_.back().second; }
  uint64_t mismatches() const { return mismatches_; }

  // Write one register, expecting PSLVERR exactly when the specification refuses the value
  void write(uint16_t addr, uint32_t value, const char* what) {
    RingState next = state();
    bool legal = true;
    if (addr == reg::kRingSize) {
      legal = !env_.dma_enable && env_.bench.axi.in_flight() == 0 && value >= 2 &&
              value > next.wr && value > next.rd;
      next.size = value;
    } else if (addr == reg::kRingRd) {
      legal = value < next.size;
      next.rd = value;
    } else if (addr == reg::kCoalCount) {
      next.coal = value & 0xffff;
    }
    bool before = state().level();
    ApbResponse r = env_.bench.access(true, addr, value);
    expect(r.slverr == !legal, "%s: PSLVERR %d, expected %d", what, r.slverr, !legal);
    if (legal && !r.slverr) history_.push_back({r.done_cycle, next});
    const RingState& now = state();

    // Let the level settle, then find the cycle in which o_irq took it
    uint64_t seen_at = 0;
    for (int i = 0; i < 6; ++i) {
      env_.bench.step();
      if (!seen_at && env_.dut->o_irq == now.level()) seen_at = env_.bench.now();
    }
    info("%s: %s, RING_SIZE %u RING_RD %u RING_WR %u COAL_COUNT %u, unread %u, COUNT %d -> %d",
         what, legal ? "accepted" : "refused", now.size, now.rd, now.wr, now.coal, now.unread(),
         before, now.level());
    if (before != now.level())
      info("  o_irq changed %lld cycles after the access cycle of the write",
           seen_at ? static_cast<long long>(seen_at - r.done_cycle) : -1ll);

    // Read back the registers and the status bit
    expect_eq(env_.bench.read(reg::kRingSize) & 0xffff, now.size, "RING_SIZE read back");
    expect_eq(env_.bench.read(reg::kRingRd) & 0xffff, now.rd, "RING_RD read back");
    expect_eq(env_.bench.read(reg::kRingWr) & 0xffff, now.wr, "RING_WR read back");
    expect_eq(env_.bench.read(reg::kIntStatus) & reg::kIntCount, now.level() ? reg::kIntCount : 0,
              "INT_STATUS.COUNT");
  }

 private:
  void check() {
    // o_irq in cycle t follows the registers written at the edge ending cycle t - 2 or before
    uint64_t t = env_.bench.now();
    const RingState* in_force = &history_.front().second;
    for (const auto& entry : history_)
      if (entry.first + 2 <= t) in_force = &entry.second;
    bool want = in_force->level();
    if (env_.dut->o_irq == want) return;
    if (++mismatches_ <= 8)
      error("cycle %llu: o_irq %d, COUNT level %d (unread %u, COAL_COUNT %u, RING_SIZE %u)",
            static_cast<unsigned long long>(t), env_.dut->o_irq, want, in_force->unread(),
            in_force->coal, in_force->size);
  }

  Env& env_;
  std::vector<std::pair<uint64_t, RingState>> history_;
  uint64_t mismatches_ = 0;
};

// Run until REPORTS reaches a count, without reading the ring
void wait_reports(Env& env, uint32_t count, uint64_t limit) {
  uint64_t end = env.bench.now() + limit;
  while (env.bench.read(reg::kReports) < count) {
    if (env.bench.now() >= end) fatal("REPORTS did not reach %u", count);
    env.bench.run(kServeEvery);
  }
  info("REPORTS %u, RING_WR %u", count, env.bench.read(reg::kRingWr));
}

}  // namespace

TB_TEST(ring_resize, 2500000) {
  setup_block(env, 4, 1);
  env.bench.write(reg::kIntEnable, reg::kIntCount);

  // Two carriers with a preamble in each of slots 1 to 3, so that reports come in pairs
  std::vector<Lane> lanes(2);
  for (int c = 0; c < 2; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(4, 1);
    lanes[c].cfg.window_offset = static_cast<uint16_t>(200 * c);
    for (int k = 0; k < 3; ++k)
      lanes[c].terminals.push_back(
          terminal_at(lanes[c].cfg, 1 + k, 30 + 50 * k + 7 * c, 1 + 4 * k + c, -8.0, 0.0, 4, true));
  }
  start_lanes(env, lanes, 9, 51);

  // Read two reports, then one of the next two, so that RING_WR wraps behind RING_RD
  wait_reports(env, 2, 900000);
  env.ring.service();
  expect_eq(env.ring.rd, 2, "RING_RD after the first pair");
  wait_reports(env, 4, 300000);
  env.ring.service(1);
  expect_eq(env.ring.rd, 3, "RING_RD after one report of the second pair");
  wait_reports(env, 6, 300000);

  // Stop the carriers and the DMA with three reports unread in slots 3, 0 and 1
  env.bench.wait_until([&] { return env.bench.axis.idle(); }, 400000, "samples sent");
  env.bench.run(20000);
  env.set_ctrl(false, true);
  env.bench.run(8000);
  env.set_ctrl(false, false);
  env.bench.wait_until([&] { return env.bench.axi.outstanding() == 0; }, 20000, "bursts answered");
  RingState start;
  start.size = 4;
  start.rd = env.bench.read(reg::kRingRd) & 0xffff;
  start.wr = env.bench.read(reg::kRingWr) & 0xffff;
  start.coal = 1;
  expect_eq(env.bench.read(reg::kReports), 6, "REPORTS before the resize");
  expect_eq(env.bench.read(reg::kReportDrops), 0, "REPORT_DROPS before the resize");
  expect_eq(start.rd, 3, "RING_RD before the resize");
  expect_eq(start.wr, 2, "RING_WR before the resize");
  info("pointers wrapped: RING_WR %u behind RING_RD %u, %u reports unread", start.wr, start.rd,
       start.unread());

  {
    CountWatch watch(env, start);
    env.bench.run(8);

    // Refused sizes leave the ring and the level alone
    watch.write(reg::kCoalCount, 4, "COAL_COUNT 4 with 3 unread");
    watch.write(reg::kRingSize, 3, "RING_SIZE 3, not above RING_RD");
    watch.write(reg::kRingSize, 1, "RING_SIZE 1, below 2");
    watch.write(reg::kRingSize, 0, "RING_SIZE 0");
    env.set_ctrl(false, true);
    watch.write(reg::kRingSize, 8, "RING_SIZE 8 with DMA_ENABLE set");
    env.set_ctrl(false, false);

    // Grow and shrink with RING_WR behind RING_RD; the unread count follows the new size
    watch.write(reg::kRingSize, 5, "RING_SIZE 5 with wrapped pointers");
    watch.write(reg::kRingSize, 4, "RING_SIZE 4 again");
    watch.write(reg::kRingSize, 16, "RING_SIZE 16 with wrapped pointers");
    watch.write(reg::kCoalCount, 15, "COAL_COUNT 15");
    watch.write(reg::kCoalCount, 16, "COAL_COUNT 16");
    watch.write(reg::kRingRd, 15, "RING_RD 15");
    watch.write(reg::kCoalCount, 7, "COAL_COUNT 7");
    watch.write(reg::kRingSize, 20, "RING_SIZE 20 with wrapped pointers");
    watch.write(reg::kRingSize, 16, "RING_SIZE 16 again");
    watch.write(reg::kRingRd, 20, "RING_RD 20, not below RING_SIZE");
    watch.write(reg::kRingSize, 15, "RING_SIZE 15, not above RING_RD");

    // Unwrapped and empty rings keep their count whatever the size
    watch.write(reg::kCoalCount, 1, "COAL_COUNT 1");
    watch.write(reg::kRingRd, 1, "RING_RD 1, one unread");
    watch.write(reg::kRingSize, 3, "RING_SIZE 3 with one unread");
    watch.write(reg::kRingRd, 2, "RING_RD 2, none unread");
    watch.write(reg::kRingSize, 9, "RING_SIZE 9 with none unread");
    watch.write(reg::kCoalCount, 0, "COAL_COUNT 0");

    // Put back the ring that holds the three unread reports
    watch.write(reg::kRingSize, 4, "RING_SIZE 4 restored");
    watch.write(reg::kRingRd, 3, "RING_RD 3 restored");
    watch.write(reg::kCoalCount, 3, "COAL_COUNT 3");
    env.bench.run(16);
    info("%llu cycles with o_irq against the COUNT level",
         static_cast<unsigned long long>(watch.mismatches()));
  }

  // Read the three reports, then grow the empty ring for the next preambles
  env.ring.service();
  expect_eq(env.ring.seen.size(), 6, "reports read from the wrapped ring");
  expect_eq(env.ring.rd, 2, "RING_RD after reading the wrapped ring");
  env.bench.write(reg::kRingSize, 6);
  env.ring.size = 6;
  env.bench.axi.set_ring(env.ring.base, 6);
  for (uint32_t i = 0; i < 6; ++i) env.bench.axi.poison(env.ring.addr(i));
  env.bench.write(reg::kCoalCount, 1);
  info("ring grown to 6 slots with RING_WR and RING_RD at 2");

  std::vector<Lane> next(2);
  for (int c = 0; c < 2; ++c) {
    next[c].carrier = c;
    next[c].cfg = fast_config(4, 1);
    next[c].cfg.window_offset = static_cast<uint16_t>(300 * c);
    for (int k = 0; k < 2; ++k)
      next[c].terminals.push_back(
          terminal_at(next[c].cfg, 1 + k, 60 + 40 * k + 9 * c, 9 + 2 * k + c, -8.0, 0.0, 4,
                      true));
  }
  start_lanes(env, next, 8, 52);
  run_lanes(env, next);
  env.compare_reports();
  env.check_counters();

  // The four new reports fill slots 2 to 5 of the grown ring
  if (expect(env.ring.seen.size() == 10, "%zu reports, 10 expected", env.ring.seen.size())) {
    for (size_t i = 6; i < 10; ++i)
      expect_eq(env.ring.seen[i].slot, static_cast<uint32_t>(i - 4),
                "slot of a report after the resize");
  }
  expect_eq(env.bench.read(reg::kRingWr), 0, "RING_WR after wrapping the grown ring");
}

TB_TEST(churn, 9000000) {
  setup_block(env, 128, 1);
  const uint8_t xi_cpre = 0x38;

  // Envelope carriers on noise, at a Cpre threshold that fills the contexts
  std::vector<Lane> lanes(kCarriers);
  for (int c = 0; c < kCarriers; ++c) {
    lanes[c].carrier = c;
    lanes[c].cfg = fast_config(8, 1);
    lanes[c].cfg.nw_code = 2;
    lanes[c].cfg.window_offset = static_cast<uint16_t>(37 * c);
    lanes[c].cfg.xi_cpre = xi_cpre;
    lanes[c].cfg.xi_ver = xi_cpre;
  }

  // Place each model search job where the block can finish it. The 16 jobs of a word queue in
  // window offset order and take four passes each, which the model's default latency ignores.
  const uint64_t chip_cycles = env.capacity >> lanes[0].cfg.rate;
  const uint64_t job_cycles = env.model.search_job_cycles(lanes[0].cfg);
  for (int c = 0; c < kCarriers; ++c) {
    uint64_t done = (c + 1) * job_cycles - 37 * c * chip_cycles;
    env.model.set_search_latency(c, static_cast<uint32_t>((done + chip_cycles - 1) / chip_cycles));
  }

  // Four preambles in slot 5, once the contexts are full, time the reports under churn
  for (int c = 0; c < kCarriers; c += 5)
    lanes[c].terminals.push_back(
        terminal_at(lanes[c].cfg, 5, 30 + 40 * (c / 5), c, -12.0, 500.0, 8, true));
  // Stream past the model's last job, so that the block and the model run the same jobs
  start_lanes(env, lanes, 14, 22, 2800);

  // Sample the counters once a word period while the noise runs
  const uint64_t word = word_cycles(env, lanes[0].cfg);
  auto totals = [&](uint16_t offset) {
    uint32_t sum = 0;
    for (int c = 0; c < kCarriers; ++c) sum += env.read_carrier(c, offset);
    return sum;
  };
  int most_live = 0;
  auto live_in_model = [&] {
    int live = 0;
    for (const nd::Context& x : env.model.contexts()) live += x.live ? 1 : 0;
    return live;
  };
  for (int period = 1; !env.bench.axis.idle(); ++period) {
    uint64_t end = env.bench.now() + word;
    while (env.bench.now() < end && !env.bench.axis.idle()) {
      env.run(kServeEvery, kServeEvery);
      most_live = std::max(most_live, live_in_model());
    }
    uint32_t model_rejects = 0, model_dropped = 0;
    for (int c = 0; c < kCarriers; ++c) {
      model_rejects += env.model.counters(c).rejects;
      model_dropped += env.model.counters(c).dropped_cands;
    }
    info("word period %d: REJECTS %u (model %u), DROPPED_CANDS %u (model %u), DROPPED_HYPS %u, "
         "OVERFLOWS %u, model live contexts %d",
         period, totals(reg::kRejects), model_rejects, totals(reg::kDroppedCands), model_dropped,
         totals(reg::kDroppedHyps), totals(reg::kOverflows), live_in_model());
  }

  // Let the last jobs finish, then stop, which ends every live context
  env.run(word / 4 + 20000, kServeEvery);
  env.set_ctrl(false, true);
  env.run(8000, kServeEvery);
  env.ring.service();
  info("traffic done");
  env.compare_reports();
  env.check_counters();

  // Figures of the block against the model's
  uint32_t rejects = totals(reg::kRejects);
  uint32_t dropped_cands = totals(reg::kDroppedCands);
  uint32_t endings = rejects + totals(reg::kDetects) + totals(reg::kMdps);
  uint32_t model_cands = 0, model_rejects = 0, model_dropped = 0;
  uint32_t displaced = 0, missed = 0, duplicate = 0, stopped = 0, timeout = 0;
  for (const nd::JobRecord& j : env.model.jobs)
    model_cands += static_cast<uint32_t>(j.peaks.released.size()) + j.peaks.dropped;
  for (int c = 0; c < kCarriers; ++c) {
    model_rejects += env.model.counters(c).rejects;
    model_dropped += env.model.counters(c).dropped_cands;
  }
  for (const nd::EndingRecord& e : env.model.endings) {
    if (e.reason == nd::Reason::kDisplaced) ++displaced;
    if (e.reason == nd::Reason::kMissed) ++missed;
    if (e.reason == nd::Reason::kDuplicate) ++duplicate;
    if (e.reason == nd::Reason::kDisabled) ++stopped;
    if (e.reason == nd::Reason::kTimeout) ++timeout;
  }
  info("block: %u endings (REJECTS %u), DROPPED_CANDS %u, endings + drops %u, %zu reports",
       endings, rejects, dropped_cands, endings + dropped_cands, env.ring.seen.size());
  info("model: %u candidates, %u rejects, %u dropped candidates; rejects by reason: displaced %u, "
       "missed %u, duplicate %u, timeout %u, disabled at the stop %u; at most %d live contexts",
       model_cands, model_rejects, model_dropped, displaced, missed, duplicate, timeout, stopped,
       most_live);
  expect(most_live == nd::kNumCtx, "the model never had all %d contexts live", nd::kNumCtx);
  expect(displaced > 0, "no displacement in the model");

  // No hypothesis or ring chip is lost, and no report is written or dropped
  for (int c = 0; c < kCarriers; ++c) {
    expect_eq(env.read_carrier(c, reg::kDroppedHyps), 0, "DROPPED_HYPS under churn");
    expect_eq(env.read_carrier(c, reg::kOverflows), 0, "OVERFLOWS under churn");
  }
  expect_eq(env.bench.read(reg::kReportDrops), 0, "REPORT_DROPS under churn");
  Latency l = measure_latency(env, lanes, 4250);
  info("report latency under churn: worst %llu cycles (%.2f us), mean %.0f cycles, %zu reports",
       static_cast<unsigned long long>(l.worst), l.worst / 425.0, l.mean, l.count);

  // Every candidate ended a context or was dropped, as many as the model has unless ownership
  // raced, because then the block can suppress other candidates
  uint32_t races = 0;
  for (int c = 0; c < kCarriers; ++c) races |= env.carrier_race(c) & nd::kRaceOwnership;
  if (races)
    info("ownership races in the model, candidates compared loosely: %u against %u",
         endings + dropped_cands, model_cands);
  else
    expect(endings + dropped_cands == model_cands,
           "endings %u and dropped candidates %u do not add up to the model's %u candidates",
           endings, dropped_cands, model_cands);

  // The contexts are all free again: a preamble after the churn gets one
  info("send a preamble after the churn");
  for (int c = 0; c < kCarriers; ++c) {
    nd::CarrierConfig off = lanes[c].cfg;
    off.enable = false;
    expect_eq(env.commit(c, off), 0, "commit that disables a carrier");
  }
  std::vector<Lane> after(1);
  after[0].carrier = 6;
  after[0].cfg = fast_config(4, 1);
  const uint64_t after_cycles = env.model.search_job_cycles(after[0].cfg);
  env.model.set_search_latency(
      6, static_cast<uint32_t>((after_cycles + chip_cycles - 1) / chip_cycles));
  after[0].terminals.push_back(terminal_at(after[0].cfg, 1, 90, 11, -8.0, 500.0, 4, true));
  start_lanes(env, after, 7, 53);
  run_lanes(env, after);
  env.compare_reports();
  env.check_counters();
  check_truth(env, {{6, 11, 1, 90, 500.0, 1}});
}

namespace {

// Carriers and timing of a tombstone replaced during a search job that met it
struct EvictShape {
  int carriers = 15;      // carriers that fill the tombstones, the late carrier after them
  int per_carrier = 4;    // preambles of each, the first four carriers one more
  int nw_code = 0;        // word length of the carriers that fill the tombstones
  int spacing = 55;       // window offset step between them, chips
  double level = -8.0;
  int late_rate = 2;      // chip rate of the late carrier, N_W 1024 and R 16
  double late_h = 20;     // hypothesis of the late carrier's preamble and of its later word
  int lead = 26;          // chips of carrier 0 from the search job's start to the replacement
};

void renew_evict(Env& env, const EvictShape& shape) {
  setup_block(env, 128, 1);
  int shift = 0;
  const char* arg = Verilated::commandArgsPlusMatch("evict_shift=");
  if (arg && *arg) shift = static_cast<int>(strtol(arg + strlen("+evict_shift="), nullptr, 0));
  const int late = shape.carriers;
  const int x_sig = 5;
  const double x_h = 4;
  const int e_sig = 12;

  // Sixty-four preambles end within a word and fill the tombstones
  std::vector<Lane> lanes(static_cast<size_t>(shape.carriers + 1));
  int placed = 0;
  for (int c = 0; c < shape.carriers; ++c) {
    Lane& lane = lanes[static_cast<size_t>(c)];
    lane.carrier = c;
    lane.cfg = fast_config(4, 1);
    lane.cfg.nw_code = shape.nw_code;
    lane.cfg.window_offset = static_cast<uint16_t>(shape.spacing * c);
    int count = shape.per_carrier + (c < nd::kNumTombs - shape.carriers * shape.per_carrier);
    int step = 184 / count;
    for (int k = 0; k < count; ++k, ++placed) {
      if (c == 0 && k == 0) continue;
      int sig = (c + 3 * k + 1) % 16;
      if (c == 0 && sig == x_sig) sig = 15;
      lane.terminals.push_back(terminal_at(lane.cfg, 1, x_h + step * k + (c % 5), sig,
                                           shape.level, 300.0 * (k % 5), 4, true));
    }
  }
  expect_eq(placed, nd::kNumTombs, "preambles that fill the tombstones");

  // The earliest ending is the PTI of a four-word preamble, and one more word at its cell in
  // slot 6 is found by the search of that slot after the tombstone is placed. A longer preamble
  // would end as a running reject at word R and leave no tombstone.
  lanes[0].terminals.push_back(
      terminal_at(lanes[0].cfg, 1, x_h, x_sig, shape.level, -400.0, 4, true));
  lanes[0].terminals.push_back(
      terminal_at(lanes[0].cfg, 6, x_h, x_sig, shape.level, -400.0, 1, false));

  // The late carrier ends a preamble at its first word while that search runs
  Lane& b = lanes[static_cast<size_t>(late)];
  b.carrier = late;
  b.cfg = carrier_config(shape.late_rate, 0, 1, 16, 0);
  const uint64_t chip_a = env.capacity >> lanes[0].cfg.rate;
  const uint64_t chip_b = env.capacity >> b.cfg.rate;
  const uint64_t nw_a = static_cast<uint64_t>(lanes[0].cfg.nw());
  const uint64_t job_start = 7 * nw_a + nd::kWindowChips;
  const uint64_t late_end = 3 * 1024 + static_cast<uint64_t>(shape.late_h + 1) / 2;
  const int64_t delay = static_cast<int64_t>((job_start + shape.lead) * chip_a) -
                        static_cast<int64_t>(late_end * chip_b) + shift * static_cast<int64_t>(chip_a);
  if (!expect(delay > 0, "late carrier delay %lld cycles", static_cast<long long>(delay))) return;
  b.delay = static_cast<uint64_t>(delay);
  b.terminals.push_back(
      terminal_at(b.cfg, 1, shape.late_h, e_sig, shape.level + 2.0, 200.0, 1, true));

  // A word at the same place in slot 4, soon after that tombstone expires
  b.terminals.push_back(
      terminal_at(b.cfg, 4, shape.late_h, e_sig, shape.level + 2.0, 200.0, 1, false));
  info("search of carrier 0 slot 6 starts near its chip %llu; carrier %d starts %lld cycles late, "
       "so its ending falls near carrier 0 chip %llu",
       static_cast<unsigned long long>(job_start), late, static_cast<long long>(delay),
       static_cast<unsigned long long>(job_start + shape.lead + shift));
  start_lanes(env, lanes, 8, 54);

  // Watch the model's tombstones for the placement that replaces the four-word preamble's
  const Replacement watch = watch_replacement(env, late, e_sig, x_sig, 500, kServeEvery);
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();

  // The scenario needs all 64 tombstones live and the earliest one replaced
  expect(watch.seen, "model: the late carrier's preamble left no tombstone");
  expect_eq(watch.live_before, nd::kNumTombs, "model: live tombstones before the replacement");
  expect(watch.replaced, "model: the four-word preamble's tombstone was not the one replaced");
  for (const nd::JobRecord& j : env.model.jobs)
    if (j.carrier == 0 && j.slot == 6)
      info("model: carrier 0 slot 6 search at chip %llu, %zu tombstone hits",
           static_cast<unsigned long long>(j.ready_chip), j.peaks.owner_hits.size());

  // Whether the search of slot 6 met the old tombstone is free; show which way it went
  uint32_t rejects_x = env.read_carrier(0, reg::kRejects);
  info("carrier 0 REJECTS %u (model %u): the word of slot 6 at its cell was %s", rejects_x,
       env.model.counters(0).rejects,
       rejects_x ? "given a context, so the replacement came first"
                 : "suppressed by the old tombstone");

  // The new tombstone was never hit, so it expires on time and the later word gets a context
  expect_eq(env.model.counters(late).rejects, 1, "model: REJECTS of the late carrier");
  expect_eq(env.read_carrier(late, reg::kRejects), 1,
            "late carrier REJECTS: the word after the new tombstone expired");
  expect_eq(env.read_carrier(late, reg::kDetects), 1, "late carrier DETECTS");
}

}  // namespace

// Chip-matched correlation gains about 1.7 dB, so the fill preambles sit that much lower to
// keep the sidelobe contexts beside them within the 64 contexts
TB_TEST(renew_evict, 2500000) {
  EvictShape shape;
  shape.level = -9.7;
  renew_evict(env, shape);
}

TB_TEST(renew_evict_long, 5000000) {
  EvictShape shape;
  shape.carriers = 8;
  shape.per_carrier = 8;
  shape.nw_code = 2;
  shape.spacing = 250;
  shape.level = -11.0;
  shape.late_rate = 1;
  shape.late_h = 144;
  shape.lead = 60;
  renew_evict(env, shape);
}
