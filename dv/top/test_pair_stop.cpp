// Pair whose secondary stops

#include <cstdint>
#include <cstdio>
#include <vector>

#include "tb_pairs.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr int kPrimary = 2;
constexpr int kSecondary = 3;
constexpr int kPairIndex = kPrimary / 2;
constexpr uint32_t kCapacity = 56;  // 14 cycles a chip at 5.12 Mcps
constexpr uint32_t kLastSlot = 2;   // the last slot whose window both rings complete
// Stop the secondary 800 chips past S_3. The model completes a pair's job the 600 chips of its
// passes after the chip that makes it ready, counted on the later branch, so slot 2's job needs
// secondary chips up to S_3 + 696 in the model.
constexpr uint64_t kStopPast = 800;
constexpr uint32_t kPrimaryWords = 8;  // word periods the primary runs on after the stop
constexpr uint32_t kDroppedJob = 192;
constexpr uint64_t kServeEvery = 3000;

struct Counts {
  uint32_t dropped_hyps = 0;
  uint32_t overflows = 0;
  uint32_t secondary_dropped_hyps = 0;
  uint32_t secondary_overflows = 0;
  uint32_t noise = 0;
  bool noise_valid = false;
};

Counts read_counts(Env& env) {
  Counts n;
  n.dropped_hyps = env.read_carrier(kPrimary, reg::kDroppedHyps);
  n.overflows = env.read_carrier(kPrimary, reg::kOverflows);
  n.secondary_dropped_hyps = env.read_carrier(kSecondary, reg::kDroppedHyps);
  n.secondary_overflows = env.read_carrier(kSecondary, reg::kOverflows);
  n.noise = env.read_carrier(kPrimary, reg::kNoise);
  n.noise_valid = (env.read_carrier(kPrimary, reg::kCStatus) & reg::kCStatusNoiseValid) != 0;
  return n;
}

// Step until the primary has completed a chip count, serving the ring
void run_to_chip(Env& env, uint64_t chips) {
  const auto& primary = env.bench.axis.streams[kPrimary];
  uint64_t next_serve = env.bench.now() + kServeEvery;
  while (primary.next < 2 * chips + 1) {
    if (!primary.pending())
      fatal("primary stream ends before chip %llu", static_cast<unsigned long long>(chips));
    env.bench.step();
    if (env.bench.now() >= next_serve) {
      env.ring.service();
      next_serve = env.bench.now() + kServeEvery;
    }
  }
}

}  // namespace

// The secondary's beats stop once slot 2's window is in both rings, and the primary runs on for
// eight word periods. No later job of the pair is ever ready, so each is dropped at its
// deadline, one word period after the chip S_k + N_W + 95 that would have made it ready, and
// the chips are then needed by nothing.
TB_TEST(pair_second_stop, 800000) {
  setup_block(env, 16, 1);
  env.use_pairs();
  env.set_capacity(kCapacity);

  // Queue noise on both branches up to S_11 + 800, then cut the secondary at S_3 + 800
  std::vector<Lane> lanes(1);
  lanes[0].carrier = kPrimary;
  lanes[0].cfg = paired(fast_config(4, 1));
  const nd::CarrierConfig cfg = lanes[0].cfg;
  const uint64_t nw = static_cast<uint64_t>(cfg.nw());
  const uint64_t stop_chip = slot_start(cfg, kLastSlot + 1) + kStopPast;

  // Place a strong preamble in slot 5, after the stop, so that it reaches the primary alone. A
  // job run on the live primary and the stale secondary would find it, but no job of the pair
  // is ready, so it must give no context and no report.
  lanes[0].terminals.push_back(terminal_at(cfg, 5, 100, 6, -6.0, 500.0, 4, true));
  lanes[0].gains = {split_gains(0.8, 0.4, 1.1)};
  start_lanes(env, lanes, kLastSlot + 1 + kPrimaryWords, 17, static_cast<uint32_t>(kStopPast));
  env.placed.clear();
  auto& primary = env.bench.axis.streams[kPrimary];
  auto& secondary = env.bench.axis.streams[kSecondary];
  secondary.tdata.resize(2 * stop_chip + 1);
  const uint64_t end_chip = (primary.tdata.size() - 1) / 2;
  info("secondary stops at chip %llu (S_3 + %llu), primary at chip %llu, %llu cycles a chip",
       static_cast<unsigned long long>(stop_chip), static_cast<unsigned long long>(kStopPast),
       static_cast<unsigned long long>(end_chip),
       static_cast<unsigned long long>(env.chip_num() / env.chip_den(kPrimary)));

  // Slot 2's job is ready before the stop and completes
  run_to_chip(env, stop_chip + 1000);
  expect(!secondary.pending(), "secondary beats still queued after the stop");
  uint32_t model_jobs = 0;
  for (const nd::JobRecord& j : env.model.jobs) {
    if (j.carrier != kPrimary) continue;
    ++model_jobs;
    info("model job of slot %u: NOISE %u after it", j.slot, j.noise_after);
  }
  expect_eq(model_jobs, kLastSlot + 1, "model jobs of the pair, slots 0 to 2");
  const Counts settled = read_counts(env);
  info("after slot 2's job: NOISE %u valid %d (model %u valid %d), DROPPED_HYPS %u, OVERFLOWS %u",
       settled.noise, settled.noise_valid, env.model.noise(kPrimary),
       env.model.noise_valid(kPrimary), settled.dropped_hyps, settled.overflows);
  expect(settled.noise_valid && env.model.noise_valid(kPrimary), "pair noise estimate not valid");
  expect_eq(settled.noise, env.model.noise(kPrimary), "NOISE after slot 2's job");
  expect_eq(settled.dropped_hyps, 0, "DROPPED_HYPS after slot 2's job");
  expect_eq(settled.overflows, 0, "OVERFLOWS after slot 2's job");

  // Between two deadlines, every job from slot 3 whose deadline has passed is counted dropped
  uint32_t slot = kLastSlot + 1;
  auto deadline = [&](uint32_t k) { return slot_start(cfg, k) + 2 * nw + 96; };
  for (; deadline(slot) + nw / 2 <= end_chip; ++slot) {
    const uint64_t at = deadline(slot) + nw / 2;
    run_to_chip(env, at);
    const Counts n = read_counts(env);
    const uint32_t want = kDroppedJob * (slot - kLastSlot);
    info(
        "primary chip %llu, slot %u's deadline past: DROPPED_HYPS %u (expected %u), OVERFLOWS %u "
        "and %u, NOISE %u (after slot 2's job %u, model %u), reports %zu",
        static_cast<unsigned long long>(at), slot, n.dropped_hyps, want, n.overflows,
        n.secondary_overflows, n.noise, settled.noise, env.model.noise(kPrimary),
        env.ring.seen.size());
    expect_eq(n.dropped_hyps, want, "primary DROPPED_HYPS, 192 for each job past its deadline");
    expect_eq(n.overflows, 0, "primary OVERFLOWS");
    expect_eq(n.secondary_dropped_hyps, 0, "secondary DROPPED_HYPS");
    expect_eq(n.secondary_overflows, 0, "secondary OVERFLOWS");
    expect_eq(n.noise, settled.noise, "NOISE, which no job after slot 2's may change");
    expect_eq(n.noise, env.model.noise(kPrimary), "NOISE against the model");
  }

  // The end of the primary's stream lies between two deadlines
  env.drain(kServeEvery);
  env.run(20000, kServeEvery);
  uint32_t past = 0;
  for (uint32_t k = kLastSlot + 1; deadline(k) <= end_chip; ++k) ++past;
  expect(deadline(kLastSlot + past) + 200 < end_chip &&
             end_chip + 200 < deadline(kLastSlot + past + 1),
         "end of the primary's stream too near a deadline");
  const Counts last = read_counts(env);
  info(
      "primary stream ended at chip %llu: DROPPED_HYPS %u (expected %u for %u jobs), OVERFLOWS "
      "%u and %u, NOISE %u",
      static_cast<unsigned long long>(end_chip), last.dropped_hyps, kDroppedJob * past, past,
      last.overflows, last.secondary_overflows, last.noise);
  expect_eq(last.dropped_hyps, kDroppedJob * past, "primary DROPPED_HYPS at the end");
  expect_eq(last.overflows, 0, "primary OVERFLOWS at the end");
  expect_eq(last.secondary_overflows, 0, "secondary OVERFLOWS at the end");
  expect_eq(last.noise, settled.noise, "NOISE at the end");

  // Every primary beat after the one that follows the secondary's last fails the alternation
  // check
  const uint64_t last_secondary = secondary.taken.back();
  uint64_t after = 0;
  for (uint64_t cycle : primary.taken)
    if (cycle > last_secondary) ++after;
  const uint32_t order = read_pair_order(env, kPairIndex);
  const bool order_error = (env.bench.read(reg::kError) & reg::kErrorPairOrder) != 0;
  info("PAIR_ORDER%d %u (expected %llu, model %u), ERROR.PAIR_ORDER %d", kPairIndex, order,
       static_cast<unsigned long long>(after - 1), env.model.pair_order(kPairIndex), order_error);
  expect_eq(order, after - 1, "PAIR_ORDER after the secondary stopped");
  expect_eq(env.model.pair_order(kPairIndex), after - 1, "model PAIR_ORDER");
  expect(order_error, "ERROR.PAIR_ORDER not set");

  // No context was created, so nothing is reported or ended by the stop
  env.set_ctrl(false, true);
  env.run(8000, kServeEvery);
  env.ring.service();
  env.compare_reports();
  expect_eq(env.ring.seen.size(), 0, "reports of the pair");
  expect_eq(env.model.endings.size(), 0, "model endings");
  expect_eq(env.bench.read(reg::kReports), 0, "REPORTS");
  char what[64];
  for (int c : {kPrimary, kSecondary}) {
    const nd::CarrierCounters& m = env.model.counters(c);
    struct {
      uint16_t offset;
      const char* name;
      uint32_t want;
    } rows[] = {{reg::kDetects, "DETECTS", m.detects},
                {reg::kMdps, "MDPS", m.mdps},
                {reg::kRejects, "REJECTS", m.rejects},
                {reg::kDroppedCands, "DROPPED_CANDS", m.dropped_cands},
                {reg::kDiscards, "DISCARDS", m.discards}};
    for (const auto& row : rows) {
      snprintf(what, sizeof what, "carrier %d %s", c, row.name);
      expect_eq(env.read_carrier(c, row.offset), row.want, what);
    }
  }
  info("after CTRL.ENABLE is cleared: DROPPED_HYPS %u, OVERFLOWS %u",
       env.read_carrier(kPrimary, reg::kDroppedHyps), env.read_carrier(kPrimary, reg::kOverflows));
  check_pair_flags(env);
  env.check_pair_registers();
}
