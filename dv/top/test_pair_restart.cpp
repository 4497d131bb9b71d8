// Restarts, pairing and unpairing of paired carriers

#include <algorithm>
#include <cmath>
#include <functional>
#include <vector>

#include "tb_counts.h"
#include "tb_pairs.h"
#include "tb_tests.h"

using namespace tb;

namespace {

// Run in short steps, serving the ring and topping up the noise, until a condition holds
bool run_until(Env& env, PairNoise* noise, const std::function<bool()>& done, uint64_t limit,
               const char* what) {
  uint64_t end = env.bench.now() + limit;
  while (!done()) {
    if (env.bench.now() >= end) {
      error("%s: not seen within %llu cycles", what, static_cast<unsigned long long>(limit));
      return false;
    }
    env.run(200, 3000);
    if (noise) noise->top_up(4000, 20000);
  }
  return true;
}

// Chips from a carrier's chip count to its next slot start, as the model counts them
uint64_t to_boundary(const Env& env, int c) {
  const nd::CarrierConfig& cfg = env.model.config(c);
  const uint64_t now = env.model.chips(c);
  const uint64_t offset = cfg.window_offset;
  const uint64_t nw = static_cast<uint64_t>(cfg.nw());
  if (now < offset) return offset - now;
  uint64_t left = nw - (now - offset) % nw;
  return left == 0 ? nw : left;
}

uint32_t admitted_capacity(const nd::CarrierConfig& pair_cfg, const std::vector<uint32_t>& list) {
  std::vector<Lane> lanes(1);
  lanes[0].carrier = 0;
  lanes[0].cfg = pair_cfg;
  uint32_t capacity = admitting_capacity(lanes, list);
  expect(capacity != 0, "no capacity in the list admits the pair");
  return capacity ? capacity : kCapacityReal;
}

enum class Cause { kBoundary, kCommit, kEnable, kCode };

const char* cause_name(Cause c) {
  switch (c) {
    case Cause::kBoundary: return "commit at the slot boundary";
    case Cause::kCommit: return "commit of a disabled primary that pairs";
    case Cause::kEnable: return "CTRL.ENABLE";
    default: return "GOLD_CODE write";
  }
}

// Restart pair 0 by one cause at every cycle offset of a beat period. Each run waits for the
// first search job after the restart and compares the pair's noise estimate with the model,
// which reads the samples of both branches, so a branch that restarts one sample early or late
// changes it.
void sweep(Env& env, Cause cause, uint32_t capacity, uint64_t seed) {
  nd::CarrierConfig single = fast_config(4, 1);
  nd::CarrierConfig pair = paired(single);
  nd::CarrierConfig off = single;
  off.enable = false;
  env.set_capacity(capacity);
  const double beat = cycles_per_beat(capacity, pair.rate);
  // The cause's edge can fall on any cycle of the beat, and the secondary's beat on any cycle
  // between the primary's beat of its instant and the next one
  const int offsets = cause == Cause::kBoundary ? static_cast<int>(std::ceil(beat)) - 1
                                                : static_cast<int>(std::floor(beat));
  const uint64_t half_beat = static_cast<uint64_t>(beat / 2);
  const uint64_t word = word_cycles(env, pair);
  info("sweep of %s: %d offsets, %.1f cycles a beat, capacity %u", cause_name(cause), offsets,
       beat, capacity);

  // Start the pair with CTRL.ENABLE clear, so that it restarts at once
  expect_eq(env.commit(0, pair), 0, "pairing commit");
  env.set_ctrl(true, true);
  // Even out the branches' queues left by an earlier sweep, then queue noise
  auto& axis = env.bench.axis;
  while (axis.streams[1].tdata.size() < axis.streams[0].tdata.size())
    axis.append(1, {0});
  while (axis.streams[0].tdata.size() < axis.streams[1].tdata.size())
    axis.append(0, {0});
  PairNoise noise(env, 0, pair, seed);
  noise.queue(40000);
  axis.order_pair(0, true);
  uint64_t start = env.bench.now() + 16;
  axis.pace(0, start, capacity, uint64_t{1} << pair.rate);
  axis.pace(1, start + half_beat, capacity, uint64_t{1} << pair.rate);

  // Let the restart from CTRL.ENABLE take its beat first
  const size_t enabled = env.model.restarts[0].size();
  run_until(env, &noise, [&] { return env.model.restarts[0].size() > enabled; }, 4000,
            "restart of the pair by CTRL.ENABLE");
  env.run(2000, 3000);
  std::vector<int64_t> edges;

  uint16_t code = env.glb.gold_code;
  int bad = 0;
  for (int o = 0; o < offsets; ++o) {
    // Prepare the cause
    switch (cause) {
      case Cause::kBoundary: {
        // Move the secondary's beat to o + 1 cycles after the primary's, up to the primary's
        // next beat
        env.bench.wait_until([&] { return axis.streams[0].next == axis.streams[1].next; }, 4000,
                             "a whole instant");
        auto& primary = axis.streams[0];
        uint64_t due = std::max(primary.due(primary.next), env.bench.now() + 1);
        axis.pace(0, due, capacity, uint64_t{1} << pair.rate);
        axis.pace(1, due + static_cast<uint64_t>(o) + 1, capacity, uint64_t{1} << pair.rate);
        break;
      }
      case Cause::kCommit:
        env.set_ctrl(false, true);
        expect_eq(env.commit(0, off), 0, "disabling commit with CTRL.ENABLE clear");
        env.set_ctrl(true, true);
        env.stage_commit(0, pair);
        break;
      case Cause::kEnable:
        env.set_ctrl(false, true);
        break;
      case Cause::kCode:
        break;
    }
    const size_t restarts_primary = env.model.restarts[0].size();
    const size_t restarts_secondary = env.model.restarts[1].size();

    // Align to a primary beat, then place the cause's write o cycles later
    const size_t taken = axis.streams[0].taken.size();
    env.bench.wait_until([&] { return axis.streams[0].taken.size() > taken; }, 4000,
                         "a primary beat");
    const uint64_t beat_cycle = axis.streams[0].taken.back();
    while (env.bench.now() < beat_cycle + 1 + static_cast<uint64_t>(o)) env.bench.step();
    switch (cause) {
      case Cause::kBoundary:
        expect_eq(env.commit(0, pair), 0, "commit of the running pair");
        break;
      case Cause::kCommit:
        expect_eq(env.commit_staged(0, pair), 0, "commit of a disabled primary that pairs");
        break;
      case Cause::kEnable:
        env.set_ctrl(true, true);
        break;
      case Cause::kCode:
        code = code == kSecondGoldCode ? 1 : kSecondGoldCode;
        env.set_gold_code(code);
        break;
    }
    const uint64_t edge = env.edge_cycle;

    // Wait for both restarts, then for the first job in the model and the block
    bool ok = run_until(env, &noise,
                        [&] {
                          return env.model.restarts[0].size() > restarts_primary &&
                                 env.model.restarts[1].size() > restarts_secondary;
                        },
                        2 * word, "restart of both branches in the model");
    ok = ok && run_until(env, &noise, [&] { return env.model.noise_valid(0); }, 3 * word,
                         "first job of the restarted pair in the model");
    ok = ok && run_until(env, &noise,
                         [&] {
                           return env.read_carrier(0, reg::kCStatus) & reg::kCStatusNoiseValid;
                         },
                         word, "first job of the restarted pair in the block");
    if (!ok) {
      ++bad;
      continue;
    }

    // The model's restart beats: one instant on both branches, the first primary beat at or
    // after the edge, or the beat that completes the chip before a slot start
    const auto& primary_restart = env.model.restarts[0][restarts_primary];
    const auto& secondary_restart = env.model.restarts[1][restarts_secondary];
    const uint64_t primary_beat = env.beat_base[0] + primary_restart.beat - 1;
    const uint64_t secondary_beat = env.beat_base[1] + secondary_restart.beat - 1;
    expect_eq(secondary_beat, primary_beat, "model: restart beats of the two branches");
    const auto& times = axis.streams[0].taken;
    size_t first = static_cast<size_t>(std::lower_bound(times.begin(), times.end(), edge) -
                                       times.begin());
    int64_t offset_seen =
        first > 0 ? static_cast<int64_t>(edge) - static_cast<int64_t>(times[first - 1]) : -1;
    if (cause == Cause::kBoundary) {
      const uint64_t previous = env.model.restarts[0][restarts_primary - 1].beat;
      const uint64_t since = primary_restart.beat - previous;
      expect_eq(since % (2 * pair.nw()), 2 * pair.window_offset % (2 * pair.nw()),
                "model: restart beat against the slot boundary");
      offset_seen = static_cast<int64_t>(env.beat_cycle(1, secondary_beat)) -
                    static_cast<int64_t>(env.beat_cycle(0, primary_beat));
    } else {
      expect(primary_beat == first,
             "model: restart beat %llu, the first primary beat at or after the edge at %llu is "
             "%zu at %llu",
             static_cast<unsigned long long>(primary_beat), static_cast<unsigned long long>(edge),
             first, static_cast<unsigned long long>(first < times.size() ? times[first] : 0));
    }
    if (std::find(edges.begin(), edges.end(), offset_seen) == edges.end())
      edges.push_back(offset_seen);

    // Compare the pair's state with the model
    int before = Log::get().errors;
    check_pair_noise(env, 0, "restarted pair");
    expect_eq(read_pair_order(env, 0), env.model.pair_order(0), "PAIR_ORDER0");
    expect_eq(env.read_carrier(1, reg::kActiveCfg0), env.model.config(1).cfg0(),
              "secondary ACTIVE_CFG0");
    info("offset %d: %s %lld cycles %s, restart beat %llu, %s", o,
         cause == Cause::kBoundary ? "secondary beat" : "edge",
         static_cast<long long>(offset_seen),
         cause == Cause::kBoundary ? "after the primary's" : "after the last primary beat",
         static_cast<unsigned long long>(primary_beat),
         Log::get().errors == before ? "matches the model" : "differs");
    if (Log::get().errors != before) ++bad;
  }
  info("sweep of %s: %d of %d offsets differ from the model, %zu distinct offsets placed",
       cause_name(cause), bad, offsets, edges.size());
  expect(edges.size() == static_cast<size_t>(offsets), "%zu of %d offsets of the beat placed",
         edges.size(), offsets);

  // Stop and check the counters
  axis.stop(0);
  axis.stop(1);
  env.run(4000, 3000);
  env.set_ctrl(false, true);
  env.run(2000, 3000);
  env.compare_reports();
  env.check_counters();
}

void sweep_test(Env& env, Cause cause, uint32_t capacity) {
  setup_block(env, 16, 1);
  env.use_pairs();
  Log::get().error_limit = 500;
  sweep(env, cause, capacity, env.seed * 1000 + 300 + static_cast<uint64_t>(cause));
}

}  // namespace

// Every cause at every cycle of an 8-cycle beat period
TB_TEST(pair_sweep, 4000000) {
  setup_block(env, 16, 1);
  env.use_pairs();
  Log::get().error_limit = 500;
  const uint32_t capacity = admitted_capacity(paired(fast_config(4, 1)), {64, 96, 128});
  for (Cause cause : {Cause::kBoundary, Cause::kCommit, Cause::kEnable, Cause::kCode}) {
    sweep(env, cause, capacity, env.seed * 1000 + 300 + static_cast<uint64_t>(cause));
    setup_block(env, 16, 1);
    env.use_pairs();
  }
}

// One cause at each of the 41 cycles of a beat at 5.12 Mcps and 425 MHz
TB_TEST(pair_sweep_boundary, 10000000) { sweep_test(env, Cause::kBoundary, kCapacityReal); }
TB_TEST(pair_sweep_commit, 6000000) { sweep_test(env, Cause::kCommit, kCapacityReal); }
TB_TEST(pair_sweep_enable, 6000000) { sweep_test(env, Cause::kEnable, kCapacityReal); }
TB_TEST(pair_sweep_code, 6000000) { sweep_test(env, Cause::kCode, kCapacityReal); }

TB_TEST(pair_live, 2000000) {
  setup_block(env, 16, 1);
  env.use_pairs();

  // Carriers 2 and 3 run alone, each with a preamble that only its own branch receives
  nd::CarrierConfig own2 = fast_config(4, 1);
  nd::CarrierConfig own3 = fast_config(4, 1);
  own3.window_offset = 300;
  nd::CarrierConfig pair = paired(own2);
  const uint32_t capacity = admitted_capacity(pair, {83, 96, 128, 166});
  std::vector<Lane> both(2);
  both[0].carrier = 2;
  both[0].cfg = own2;
  both[1].carrier = 3;
  both[1].cfg = own3;
  expect(admitting_capacity(both, {capacity}) == capacity, "capacity %u refused", capacity);
  env.set_capacity(capacity);
  expect_eq(env.commit(2, own2), 0, "carrier 2 alone");
  expect_eq(env.commit(3, own3), 0, "carrier 3 alone");
  env.set_ctrl(true, true);

  // The pair forms at S_3 of carrier 2 and ends at its own S_4, and carrier 2 then runs alone
  const uint64_t paired_half = 2 * slot_start(own2, 3);
  const uint64_t alone_half = paired_half + 2 * slot_start(pair, 4);
  const uint64_t end_half = alone_half + 2 * slot_start(own2, 7) + 80;
  struct Place {
    int carrier;
    nd::Terminal terminal;
    nd::BranchGains gains;
  };
  std::vector<Place> places = {
      {2, terminal_at(own2, 1, 40, 4, -8.0, 600.0, 4, true), split_gains(1.0, 0.2, 0.0)},
      {3, terminal_at(own3, 1, 80, 10, -8.0, -900.0, 4, true), split_gains(0.0, 0.0, 1.1)},
      {2, terminal_at(pair, 1, 120, 7, -8.0, 1300.0, 4, true), split_gains(0.5, 0.7, -0.4)},
      {2, terminal_at(own2, 1, 30, 13, -8.0, -300.0, 4, true), split_gains(1.0, 1.5, 0.0)},
  };
  places[2].terminal.start_half += static_cast<double>(paired_half);
  places[3].terminal.start_half += static_cast<double>(alone_half);

  // Stream both branches through one two-branch channel, in pair order from the start
  nd::ChannelConfig ch;
  ch.chip_rate = 5.12e6;
  ch.noise_rms = kNoiseRms;
  ch.gold_code = env.glb.gold_code;
  ch.nw = own2.nw();
  ch.seed = env.seed * 1000 + 51;
  nd::DualChannel channel(ch);
  for (const Place& p : places) {
    channel.add(p.terminal, p.gains);
    env.placed.push_back({p.carrier, p.terminal});
  }

  // The pair can find what is left of carrier 3's preamble, and reports it on carrier 2
  env.placed.push_back({2, places[1].terminal});
  std::vector<nd::Iq> first, second;
  channel.next(end_half, first, second);
  env.bench.axis.order_pair(1, true);
  uint64_t start = env.bench.now() + 16;
  env.stream(2, first, start);
  env.stream(3, second, start + 10);

  // Pair carrier 2 in its slot 2, while both carriers have live contexts
  auto& axis = env.bench.axis;
  int live2 = 0, live3 = 0;
  auto count_live = [&] {
    live2 = live3 = 0;
    for (const nd::Context& x : env.model.contexts()) {
      if (x.live && x.carrier == 2) ++live2;
      if (x.live && x.carrier == 3) ++live3;
    }
    return live2 > 0 && live3 > 0;
  };
  run_until(env, nullptr,
            [&] { return count_live() || axis.streams[2].next > 2 * (slot_start(own2, 3) - 80); },
            2000000, "live contexts on both carriers");
  info("pairing commit with %d live contexts on carrier 2 and %d on carrier 3", live2, live3);
  expect(live2 > 0 && live3 > 0, "model: no live context on one of the carriers");
  expect_eq(env.commit(2, pair), 0, "pairing commit");
  expect(env.read_carrier(2, reg::kCStatus) & reg::kCStatusPending, "pairing commit not pending");

  // Unpair in the pair's slot 3, while the pair's context is live
  run_until(env, nullptr,
            [&] { return axis.streams[2].next > paired_half + 2 * slot_start(pair, 3) + 1024; },
            2000000, "slot 3 of the pair");
  expect_eq(env.read_carrier(3, reg::kActiveCfg0), pair.cfg0(), "secondary ACTIVE_CFG0 in pair");
  int live_pair = 0;
  for (const nd::Context& x : env.model.contexts())
    if (x.live && x.carrier == 2 && x.paired) ++live_pair;
  info("unpairing commit with %d live paired contexts", live_pair);
  expect(live_pair > 0, "model: no live paired context");
  expect_eq(env.commit(2, own2), 0, "unpairing commit");

  // The secondary is disabled after its restart, and runs again on its own commit
  run_until(env, nullptr, [&] { return !env.model.paired(3); }, 2000000, "end of the pair");
  env.run(200, 3000);
  expect_eq(env.read_carrier(3, reg::kActiveCfg0), reg::kCfg0Reset, "secondary after the pair");
  expect_eq(env.commit(3, own3), 0, "carrier 3 alone again");
  env.run(200, 3000);
  expect_eq(env.read_carrier(3, reg::kCStatus) & reg::kCStatusActive, reg::kCStatusActive,
            "carrier 3 running again");

  std::vector<Lane> lanes(2);
  lanes[0].carrier = 2;
  lanes[0].cfg = own2;
  lanes[1].carrier = 3;
  lanes[1].cfg = own3;
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();
  check_pair_flags(env);
  check_counter_ranges(env);
  info("REJECTS: carrier 2 %u, carrier 3 %u (model %u, %u)", env.read_carrier(2, reg::kRejects),
       env.read_carrier(3, reg::kRejects), env.model.counters(2).rejects,
       env.model.counters(3).rejects);
  expect(env.model.counters(2).rejects >= 2, "model: carrier 2 rejected %u contexts",
         env.model.counters(2).rejects);
  expect(env.model.counters(3).rejects >= 1, "model: carrier 3 rejected %u contexts",
         env.model.counters(3).rejects);
  check_truth(env, {{2, 13, 1, 30, -300.0, 1}});
}

TB_TEST(pair_pending, 2000000) {
  setup_block(env, 16, 1);
  env.use_pairs();
  nd::CarrierConfig own2 = fast_config(4, 1);
  nd::CarrierConfig own3 = fast_config(4, 1);
  own3.window_offset = 512;
  nd::CarrierConfig pair = paired(own2);
  const uint32_t capacity = admitted_capacity(pair, {83, 96, 128, 166});
  env.set_capacity(capacity);
  expect_eq(env.commit(2, own2), 0, "carrier 2 alone");
  expect_eq(env.commit(3, own3), 0, "carrier 3 alone");
  env.set_ctrl(true, true);
  PairNoise noise(env, 2, own2, env.seed * 1000 + 61);
  noise.queue(40000);
  auto& axis = env.bench.axis;
  axis.order_pair(1, true);
  uint64_t start = env.bench.now() + 16;
  axis.pace(2, start, capacity, uint64_t{1} << own2.rate);
  axis.pace(3, start + 7, capacity, uint64_t{1} << own2.rate);
  const uint64_t word = word_cycles(env, own2);
  env.run(4000, 3000);

  auto pending = [&](int c) {
    return (env.read_carrier(c, reg::kCStatus) & reg::kCStatusPending) != 0;
  };
  auto refused = [&](int c, const nd::CarrierConfig& cfg, const char* what) {
    uint32_t active = env.read_carrier(c, reg::kActiveCfg0);
    bool was_pending = pending(c);
    expect_eq(env.commit(c, cfg), reg::kErrorConfig, what);
    expect_eq(env.read_carrier(c, reg::kActiveCfg0), active, "ACTIVE_CFG0 after a refused commit");
    expect_eq(pending(c), was_pending, "STATUS.PENDING after a refused commit");
  };

  // Four rounds: a disabling commit or one of other fields pending on the secondary, with its
  // boundary Bs before or after the primary's Bp
  for (int round = 0; round < 4; ++round) {
    const bool disabling = round % 2 == 0;
    const bool secondary_first = round < 2;
    info("round %d: %s commit of carrier 3 pending, Bs %s Bp", round,
         disabling ? "disabling" : "R-changing", secondary_first ? "before" : "after");

    // Write the secondary's commit when the boundaries come in the wanted order
    run_until(env, &noise,
              [&] {
                uint64_t bs = to_boundary(env, 3), bp = to_boundary(env, 2);
                return std::min(bs, bp) > 16 && (secondary_first ? bs < bp : bp < bs);
              },
              2 * word, "boundaries in order");
    nd::CarrierConfig next3 = own3;
    if (disabling) next3.enable = false;
    else next3.r = 5 + round % 3;
    expect_eq(env.commit(3, next3), 0, "secondary's own commit");
    expect(pending(3), "secondary's commit not pending");
    refused(2, pair, "pairing commit while the secondary's commit is pending");

    // Once the secondary's commit has taken effect the pairing commit is admitted
    run_until(env, &noise, [&] { return !env.model.pending(3) && !pending(3); }, 2 * word,
              "secondary's commit in force");
    expect_eq(env.commit(2, pair), 0, "pairing commit after the secondary's boundary");
    expect(pending(2), "pairing commit not pending");
    refused(3, own3, "secondary's commit while a pairing commit is pending");
    run_until(env, &noise, [&] { return env.model.paired(3); }, 2 * word, "pair in force");
    env.run(400, 3000);
    expect(env.read_carrier(3, reg::kActiveCfg0) & reg::kCfg0Pair, "secondary ACTIVE_CFG0[16]");
    refused(3, own3, "secondary's commit while paired");
    env.check_pair_registers();

    // End the pair and give the secondary its own configuration again
    expect_eq(env.commit(2, own2), 0, "unpairing commit");
    run_until(env, &noise, [&] { return !env.model.paired(3); }, 2 * word, "end of the pair");
    env.run(400, 3000);
    expect_eq(env.read_carrier(3, reg::kActiveCfg0), reg::kCfg0Reset, "secondary after the pair");
    expect_eq(env.commit(3, own3), 0, "secondary alone again");
  }

  axis.stop(2);
  axis.stop(3);
  env.run(4000, 3000);
  env.set_ctrl(false, true);
  env.run(2000, 3000);
  env.compare_reports();
  env.check_counters();
}
