// Verification under a full context table

#include <algorithm>
#include <cmath>
#include <vector>

#include "tb_counts.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr double kLevel = -6.0;
constexpr uint32_t kCapacity = 166;
// Carriers at 5.12 Mcps, N_W 1024 and M 256 that CAPACITY 166 admits
constexpr int kLoadCarriers = 9;
constexpr int kBurstsPerSlot = 3;

int live_contexts(const Env& env) {
  int live = 0;
  for (const nd::Context& x : env.model.contexts()) live += x.live ? 1 : 0;
  return live;
}

enum class Stress { kAligned, kCodeWrites, kCommit };

// Stretch of the streams between two restarts. The gateway code is written, or carrier 2
// committed, a number of chips before a slot boundary of carrier 2, and the first write
// comes where the known case of top_random_2 wrote its code.
struct Part {
  uint32_t last_burst_slot;
  uint32_t end_slot;
  uint32_t chips_before;  // 0 for a part that ends the streams
};

// With aligned window offsets every carrier's search job of a slot queues behind the others,
// so that the contexts of the last one start with the longest backlog of ready blocks. A
// gateway code write restarts every carrier and a commit restarts carrier 2, each with the
// table full and blocks waiting.
void run_verify_load(Env& env, Stress stress) {
  const bool aligned = stress == Stress::kAligned;
  setup_block(env, 64, 1);

  // Give carrier 2 the configuration of the known case, whose thresholds let noise create
  // contexts
  std::vector<Lane> lanes(kLoadCarriers);
  for (int c = 0; c < kLoadCarriers; ++c) {
    Lane& lane = lanes[c];
    lane.carrier = c;
    lane.cfg = fast_config(8, 3);
    lane.cfg.window_offset = static_cast<uint16_t>(aligned ? 796 : (113 * c) % 1024);
  }
  nd::CarrierConfig& known = lanes[2].cfg;
  known.r = 13;
  known.nmd = 2;
  known.window_offset = 796;
  known.xi_cpre = 0x52;
  known.xi_ver = 0x40;
  known.xi_cuw = 0x66;
  recommend_nearfar(lanes);
  expect(admitting_capacity(lanes, {kCapacity}) == kCapacity, "capacity %u refused", kCapacity);
  env.set_capacity(kCapacity);
  info("capacity %u, %d carriers at 5.12 Mcps, N_W 1024, M 256, %d bursts a slot on eight of "
       "them",
       kCapacity, kLoadCarriers, kBurstsPerSlot);

  std::vector<Part> parts = {{14, 17, 0}};
  if (stress == Stress::kCodeWrites)
    parts = {{12, 13, 14}, {5, 7, 150}, {5, 7, 600}, {2, 5, 0}};
  for (const Lane& lane : lanes)
    expect_eq(env.commit(lane.carrier, lane.cfg, lane.nearfar), 0, "lane commit");
  env.set_ctrl(true, true);
  env.bench.run(16);
  uint64_t start = env.bench.now();

  // Queue every part of every carrier. One-word bursts create contexts that end as missed
  // rejects after N_MD + 1 words, and a new signature and timing in every slot keeps each burst
  // off the cells of live contexts. Carrier 8 carries one whole preamble, ended before slot 12.
  std::vector<uint64_t> boundaries;
  uint64_t begin = 0;
  for (size_t p = 0; p < parts.size(); ++p) {
    const Part& part = parts[p];
    uint64_t chips = part.chips_before ? slot_start(known, part.end_slot) - part.chips_before
                                       : slot_start(known, part.end_slot) + 40;
    for (const Lane& lane : lanes) {
      const int c = lane.carrier;
      nd::ChannelConfig ch;
      ch.chip_rate = 5.12e6;
      ch.noise_rms = kNoiseRms;
      ch.gold_code = p % 2 ? kSecondGoldCode : env.glb.gold_code;
      ch.nw = lane.cfg.nw();
      ch.seed = (81 + 10 * p) * 1000 + static_cast<uint64_t>(c);
      nd::Channel channel(ch);
      std::vector<nd::Terminal> terminals;
      for (uint32_t slot = 1; slot <= part.last_burst_slot && c != 8; ++slot) {
        for (int n = 0; n < kBurstsPerSlot; ++n) {
          int sig = static_cast<int>((5 * slot + 7 * n + c + 3 * p) % 16);
          double h = 20 + 60 * n + (7 * slot + 3 * c) % 20;
          if (aligned) h = 2 * std::floor(h / 2);
          terminals.push_back(
              terminal_at(lane.cfg, slot, h, sig, kLevel, 200.0 * (n - 1), 1, false));
        }
      }
      if (c == 8 && p == 0)
        terminals.push_back(terminal_at(lane.cfg, 2, 90, 6, kLevel, 400.0, 8, true));
      for (const nd::Terminal& t : terminals) {
        channel.add(t);
        nd::Terminal in_stream = t;
        in_stream.start_half += static_cast<double>(begin);
        env.placed.push_back({c, in_stream});
      }
      env.bench.axis.append(c, to_tdata(channel.next(2 * chips)));
    }
    begin += 2 * chips;
    if (part.chips_before) boundaries.push_back(begin);
    info("part %zu: bursts in slots 1 to %u, %llu chips%s", p, part.last_burst_slot,
         static_cast<unsigned long long>(chips), part.chips_before ? ", then a restart" : "");
  }
  for (const Lane& lane : lanes)
    env.bench.axis.pace(lane.carrier, start + 3 * static_cast<uint64_t>(lane.carrier),
                        kCapacity, uint64_t{1} << lane.cfg.rate);
  std::vector<Truth> truth = {{8, 6, 2, 90, 400.0, 1}};

  // Commit carrier 2 in the variant that restarts it alone, 14 chips before its slot 13
  if (stress == Stress::kCommit) boundaries.push_back(2 * (slot_start(known, 13) - 14));

  // Stream, counting the model's live contexts as the load builds
  int most = 0;
  uint64_t full_cycles = 0;
  size_t written = 0;
  while (!env.bench.axis.idle()) {
    if (written == boundaries.size() ||
        env.bench.axis.streams[2].next + 200 < boundaries[written]) {
      env.run(2000, 3000);
      int live = live_contexts(env);
      most = std::max(most, live);
      full_cycles += live >= nd::kNumCtx ? 2000 : 0;
      continue;
    }
    while (env.bench.axis.streams[2].next < boundaries[written]) env.bench.step();
    int live = live_contexts(env);
    ++written;

    // Write the code or commit carrier 2 with the samples held, so that no beat meets the write
    env.bench.axis.hold = true;
    if (stress == Stress::kCodeWrites) {
      uint16_t code = written % 2 ? kSecondGoldCode : 1;
      info("gateway code 0x%x with %d contexts live", code, live);
      env.bench.write(reg::kGoldCode, code);
      env.glb.gold_code = code;
      env.model.set_global(env.glb);
    } else {
      nd::CarrierConfig next = known;
      next.r = 12;
      info("commit carrier 2 at R 12 with %d contexts live", live);
      expect_eq(env.commit(2, next), 0, "carrier 2 commit");
    }
    env.bench.axis.hold = false;

    // Poll DROPPED_HYPS after the restart, so that a lost block is placed in time
    uint64_t restart_cycle = env.bench.now();
    std::vector<uint32_t> before(kLoadCarriers);
    for (int c = 0; c < kLoadCarriers; ++c) before[c] = env.read_carrier(c, reg::kDroppedHyps);
    while (env.bench.now() < restart_cycle + 8000) {
      env.run(250, 3000);
      for (int c = 0; c < kLoadCarriers; ++c) {
        uint32_t value = env.read_carrier(c, reg::kDroppedHyps);
        if (value != before[c])
          info("carrier %d: DROPPED_HYPS %u to %u within %llu cycles of the restart", c,
               before[c], value, static_cast<unsigned long long>(env.bench.now() - restart_cycle));
        before[c] = value;
      }
    }
  }
  info("model: at most %d live contexts, all %d live for about %llu cycles", most, nd::kNumCtx,
       static_cast<unsigned long long>(full_cycles));
  run_lanes(env, lanes);

  // Expect no lost verification block, so DROPPED_HYPS equal to the model's on every carrier
  for (const Lane& lane : lanes) {
    int c = lane.carrier;
    const nd::CarrierCounters& m = env.model.counters(c);
    uint32_t dropped = env.read_carrier(c, reg::kDroppedHyps);
    info("carrier %d: REJECTS %u (model %u), DROPPED_CANDS %u (model %u), DROPPED_HYPS %u "
         "(model %u)",
         c, env.read_carrier(c, reg::kRejects), m.rejects,
         env.read_carrier(c, reg::kDroppedCands), m.dropped_cands, dropped, m.dropped_hyps);
    expect(dropped == m.dropped_hyps, "carrier %d: DROPPED_HYPS %u, model %u", c, dropped,
           m.dropped_hyps);
  }
  expect(most >= nd::kNumCtx, "only %d contexts live at once, the load does not fill the table",
         most);

  env.compare_reports();
  env.check_counters();
  check_counter_ranges(env);
  check_truth(env, truth);
}

}  // namespace

TB_TEST(verify_load, 4000000) { run_verify_load(env, Stress::kCodeWrites); }
TB_TEST(verify_load_aligned, 3000000) { run_verify_load(env, Stress::kAligned); }
TB_TEST(verify_load_commit, 3000000) { run_verify_load(env, Stress::kCommit); }
