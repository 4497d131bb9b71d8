// Paired carriers end to end

#include <cmath>
#include <vector>

#include "tb_counts.h"
#include "tb_pairs.h"
#include "tb_tests.h"

using namespace tb;

namespace {

// Reports, counters and pair registers against the model, then the terminals' truth
void finish_pairs(Env& env, const std::vector<Truth>& truth) {
  finish(env, truth);
  check_pair_flags(env);
}

}  // namespace

TB_TEST(pair_single, 1500000) {
  setup_block(env, 16, 1);
  env.use_pairs();

  // One pair, an even split and a 3:1 split
  std::vector<Lane> lanes(1);
  lanes[0].carrier = 0;
  lanes[0].cfg = paired(fast_config(4, 1));
  const nd::CarrierConfig& cfg = lanes[0].cfg;
  lanes[0].terminals.push_back(terminal_at(cfg, 2, 37, 5, -8.0, 1500.0, 4, true));
  lanes[0].terminals.push_back(terminal_at(cfg, 3, 150, 12, -8.0, -2500.0, 4, true));
  lanes[0].gains = {split_gains(0.5, 0.4, 2.1), split_gains(0.75, -1.0, 0.7)};
  start_lanes(env, lanes, 9, 11);
  run_lanes(env, lanes);
  finish_pairs(env, {{0, 5, 2, 37, 1500.0, 1}, {0, 12, 3, 150, -2500.0, 1}});
}

TB_TEST(pair_mix, 2000000) {
  setup_block(env, 16, 1);
  env.use_pairs();

  // Pairs on carriers 0 and 1 and on 6 and 7, single carriers 2, 3 and 4
  std::vector<Lane> lanes;
  std::vector<Truth> truth;
  struct Pick {
    int carrier;
    bool pair;
    int sig;
    double h, freq;
    uint32_t slot;
  } picks[] = {{0, true, 3, 20, 900.0, 1},   {2, false, 3, 20, 900.0, 1},
               {3, false, 8, 170, -1800.0, 2}, {4, false, 14, 90, 0.0, 1},
               {6, true, 8, 170, -1800.0, 2},  {6, true, 1, 60, 2600.0, 1}};
  for (const Pick& p : picks) {
    Lane* lane = nullptr;
    for (Lane& l : lanes)
      if (l.carrier == p.carrier) lane = &l;
    if (!lane) {
      lanes.push_back(Lane());
      lane = &lanes.back();
      lane->carrier = p.carrier;
      lane->cfg = fast_config(4, 1);
      lane->cfg.window_offset = static_cast<uint16_t>(41 * p.carrier);
      if (p.pair) lane->cfg = paired(lane->cfg);
      lane->split.primary_share = p.carrier == 6 ? 0.3 : 0.5;
    }
    lane->terminals.push_back(terminal_at(lane->cfg, p.slot, p.h, p.sig, -8.0, p.freq, 4, true));
    truth.push_back({p.carrier, p.sig, p.slot, p.h, p.freq, 1});
  }
  lanes[0].secondary_lag = 17;
  start_lanes(env, lanes, 8, 12);
  run_lanes(env, lanes);
  finish_pairs(env, truth);
  check_counter_ranges(env);
}

TB_TEST(pair_tick, 1500000) {
  setup_block(env, 16, 1);
  env.use_pairs();
  std::vector<Lane> lanes(1);
  lanes[0].carrier = 2;
  lanes[0].cfg = paired(fast_config(6, 1));
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 100, 6, -8.0, 800.0, 6, true));
  lanes[0].secondary_lag = 12;
  start_lanes(env, lanes, 9, 20);

  // Tick one cycle after the primary's beat of chip S_3 + 300, ahead of the secondary's
  uint64_t tick_chip = slot_start(lanes[0].cfg, 3) + 300;
  size_t tick_beat = 2 * tick_chip;
  env.bench.axis.tick_after(2, tick_beat, 1);
  uint64_t tick_cycle = 0;
  auto model_tick = env.bench.axis.on_tick;
  env.bench.axis.on_tick = [&](uint64_t cycle) {
    tick_cycle = cycle;
    model_tick(cycle);
  };
  info("frame tick after the primary's beat of chip %llu",
       static_cast<unsigned long long>(tick_chip));
  run_lanes(env, lanes);
  expect_eq(env.bench.axis.ticks, 1, "frame ticks sent");

  // The tick fell between the two beats of one instant
  uint64_t primary_cycle = env.beat_cycle(2, tick_beat);
  uint64_t secondary_cycle = env.beat_cycle(3, tick_beat);
  info("primary beat at %llu, tick at %llu, secondary beat at %llu",
       static_cast<unsigned long long>(primary_cycle), static_cast<unsigned long long>(tick_cycle),
       static_cast<unsigned long long>(secondary_cycle));
  expect(primary_cycle < tick_cycle && tick_cycle < secondary_cycle,
         "tick not between the two beats of its instant");
  env.compare_reports();
  env.check_counters();
  check_pair_flags(env);
  expect_eq(env.ring.seen.size(), 1, "reports for one preamble across a frame tick");
}

TB_TEST(pair_swap, 1500000) {
  setup_block(env, 16, 1);
  env.use_pairs();
  std::vector<Lane> lanes(1);
  lanes[0].carrier = 4;
  lanes[0].cfg = paired(fast_config(4, 1));
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 64, 9, -8.0, -700.0, 4, true));
  start_lanes(env, lanes, 8, 31);

  // Send the primary's beat of instant n + 1 ahead of the secondary's beat of instant n
  const size_t instant = 2 * slot_start(lanes[0].cfg, 2) + 7;
  env.bench.axis.swap_after(2, instant);
  info("beats of instants %zu and %zu swapped on pair 2", instant, instant + 1);

  // Check the count once the swap is past: alternation, equal count, alternation
  env.bench.wait_until([&] { return env.bench.axis.streams[5].next > instant + 4; }, 2000000,
                       "the swapped beats");
  uint32_t order = read_pair_order(env, 2);
  info("PAIR_ORDER2 %u, model %u", order, env.model.pair_order(2));
  expect_eq(order, 3, "PAIR_ORDER2 after one swapped pair of beats");
  expect_eq(env.model.pair_order(2), 3, "model PAIR_ORDER2 after one swapped pair of beats");
  expect(env.bench.read(reg::kError) & reg::kErrorPairOrder, "ERROR.PAIR_ORDER not set");

  // The samples stay aligned, so the preamble is found with no new commit
  run_lanes(env, lanes);
  finish_pairs(env, {{4, 9, 1, 64, -700.0, 1}});
  expect_eq(read_pair_order(env, 2), 3, "PAIR_ORDER2 at the end");

  // Clear PAIR_ORDER2 by a write and ERROR.PAIR_ORDER by writing one to it
  env.bench.write(reg::pair_order(2), 0x5a5a5a5a);
  env.model.clear_pair_order(2);
  env.bench.write(reg::kError, reg::kErrorPairOrder);
  env.model.clear_pair_order_error();
  expect_eq(read_pair_order(env, 2), 0, "PAIR_ORDER2 after a write");
  expect_eq(env.bench.read(reg::kError) & reg::kErrorPairOrder, 0, "ERROR.PAIR_ORDER after W1C");
  env.check_pair_registers();
}

TB_TEST(pair_lost, 2500000) {
  setup_block(env, 16, 1);
  env.use_pairs();
  env.set_capacity(166);
  std::vector<Lane> lanes(1);
  lanes[0].carrier = 6;
  lanes[0].cfg = paired(fast_config(4, 1));
  const nd::CarrierConfig cfg = lanes[0].cfg;

  // The realigning commit in slot 2 restarts the pair at S_3, and its slot 1 holds a preamble
  const uint64_t restart_half = 2 * slot_start(cfg, 3);
  nd::Terminal t = terminal_at(cfg, 1, 120, 2, -8.0, 1100.0, 4, true);
  t.start_half += static_cast<double>(restart_half);
  lanes[0].terminals.push_back(t);
  start_lanes(env, lanes, 10, 41);

  // Lose the secondary's beat of one instant in slot 1
  const size_t lost = 2 * slot_start(cfg, 1) + 301;
  env.bench.axis.lose(7, lost);
  env.bench.wait_until([&] { return env.bench.axis.streams[7].next > lost + 200; }, 2000000,
                       "beats after the lost one");

  // Read just after a secondary beat, once its count is in and before the next beat of the pair
  const size_t seen = env.bench.axis.streams[7].next;
  env.bench.wait_until([&] { return env.bench.axis.streams[7].next > seen; }, 1000,
                       "a secondary beat");
  env.bench.run(4);
  uint32_t order = read_pair_order(env, 3);
  info("lost beat %zu: PAIR_ORDER3 %u, model %u", lost, order, env.model.pair_order(3));
  expect_eq(order, env.model.pair_order(3), "PAIR_ORDER3 after a lost beat");
  expect(env.model.pair_order(3) >= 200, "model counted %u beats after a lost one",
         env.model.pair_order(3));

  // Realign with the same configuration at the next slot boundary
  env.bench.wait_until([&] { return env.bench.axis.streams[6].next > 2 * slot_start(cfg, 2); },
                       2000000, "slot 2");
  expect_eq(env.commit(6, cfg), 0, "realigning commit");
  env.bench.wait_until([&] { return env.bench.axis.streams[6].next > restart_half + 400; },
                       2000000, "the realigned pair");
  uint32_t settled = read_pair_order(env, 3);
  uint32_t model_settled = env.model.pair_order(3);
  env.run(20000, 3000);
  uint32_t later = read_pair_order(env, 3);
  expect_eq(env.model.pair_order(3), model_settled, "model PAIR_ORDER3 after the realignment");
  info("after the realignment: PAIR_ORDER3 %u then %u, model %u", settled, later,
       env.model.pair_order(3));
  expect_eq(later, settled, "PAIR_ORDER3 still counting after the realignment");
  expect_eq(later, env.model.pair_order(3), "PAIR_ORDER3 after the realignment");

  // Repeat a primary beat after the preamble and check the counts again
  const size_t repeated = restart_half + 2 * slot_start(cfg, 6) + 55;
  env.bench.axis.repeat(6, repeated);
  run_lanes(env, lanes);
  info("repeated primary beat %zu: PAIR_ORDER3 %u, model %u", repeated, read_pair_order(env, 3),
       env.model.pair_order(3));
  finish_pairs(env, {});
  check_truth(env, {{6, 2, 1, 120, 1100.0, 1}});
}

TB_TEST(pair_regs, 400000) {
  setup_block(env, 16, 1);
  env.use_pairs();

  // Reset values and the counter rules of PAIR_ORDER0 to PAIR_ORDER7
  info("pair registers after reset");
  for (int k = 0; k < kCarriers / 2; ++k) {
    char what[48];
    ApbResponse r = env.bench.access(false, reg::pair_order(k));
    ApbResponse w = env.bench.access(true, reg::pair_order(k), 0xffffffff);
    ApbResponse again = env.bench.access(false, reg::pair_order(k));
    if (!expect(!r.slverr && !w.slverr && !again.slverr, "PAIR_ORDER%d access: PSLVERR", k))
      continue;
    snprintf(what, sizeof what, "PAIR_ORDER%d after reset", k);
    expect_eq(r.rdata, 0, what);
    snprintf(what, sizeof what, "PAIR_ORDER%d after a write", k);
    expect_eq(again.rdata, 0, what);
  }
  expect_eq(env.bench.read(reg::kError) & reg::kErrorPairOrder, 0, "ERROR.PAIR_ORDER after reset");

  // PAIR is a stored field of every shadow CFG0
  for (int c : {4, 5}) {
    env.bench.write(reg::carrier(c, reg::kCfg0), reg::kCfg0Reset | reg::kCfg0Pair);
    expect_eq(env.read_carrier(c, reg::kCfg0), reg::kCfg0Reset | reg::kCfg0Pair,
              "CFG0 PAIR stored");
    env.bench.write(reg::carrier(c, reg::kCfg0), reg::kCfg0Reset);
    expect_eq(env.read_carrier(c, reg::kCfg0), reg::kCfg0Reset, "CFG0 PAIR cleared");
  }

  // A commit of a secondary with PAIR set is always refused as an illegal configuration
  info("refused commits");
  nd::CarrierConfig single = fast_config(4, 1);
  nd::CarrierConfig pair = paired(single);
  uint32_t errors = env.commit(5, pair);
  expect_eq(errors, reg::kErrorConfig, "commit of carrier 5 with PAIR set");
  expect_eq(env.read_carrier(5, reg::kActiveCfg0), reg::kCfg0Reset, "ACTIVE_CFG0 after refusal");
  expect_eq(env.read_carrier(5, reg::kCStatus) & reg::kCStatusPending, 0, "PENDING after refusal");

  // With CTRL.ENABLE clear a pairing commit takes effect at once on both carriers
  info("pairing and unpairing with CTRL.ENABLE clear");
  expect_eq(env.commit(4, pair), 0, "pairing commit of carrier 4");
  expect_eq(env.read_carrier(4, reg::kActiveCfg0), pair.cfg0(), "primary ACTIVE_CFG0");
  expect_eq(env.read_carrier(5, reg::kActiveCfg0), pair.cfg0(), "secondary ACTIVE_CFG0");
  expect_eq(env.read_carrier(5, reg::kCStatus), 0, "secondary STATUS with the pair stopped");
  expect_eq(env.read_carrier(5, reg::kNoise), 0, "secondary NOISE");

  // The secondary's own commits are refused while the pair is in force, and its shadow is kept
  nd::CarrierConfig own = single;
  own.r = 6;
  errors = env.commit(5, own);
  expect_eq(errors, reg::kErrorConfig, "commit of a paired secondary");
  expect_eq(env.read_carrier(5, reg::kCfg0), own.cfg0(), "secondary shadow CFG0 kept");
  expect_eq(env.read_carrier(5, reg::kActiveCfg0), pair.cfg0(), "secondary ACTIVE_CFG0 kept");
  env.check_pair_registers();

  // Enable the block with no beats: the pair's restart waits for a primary beat, so neither
  // carrier runs yet, and the secondary shows its own GAIN
  env.set_ctrl(true, true);
  env.bench.run(64);
  expect_eq(env.read_carrier(4, reg::kCStatus) & reg::kCStatusActive, 0,
            "primary STATUS waiting for its restart beat");
  expect_eq(env.read_carrier(5, reg::kCStatus) & reg::kCStatusActive, 0,
            "secondary STATUS waiting for its restart beat");
  expect_eq(env.read_carrier(5, reg::kGain), single.agc_gain_init, "secondary GAIN");
  env.set_ctrl(false, true);

  // Ending the pair leaves the secondary disabled with the reset configuration
  expect_eq(env.commit(4, single), 0, "unpairing commit of carrier 4");
  expect_eq(env.read_carrier(4, reg::kActiveCfg0), single.cfg0(), "primary ACTIVE_CFG0 alone");
  expect_eq(env.read_carrier(5, reg::kActiveCfg0), reg::kCfg0Reset, "secondary after the pair");
  expect_eq(env.commit(5, own), 0, "secondary's own commit after the pair");
  expect_eq(env.read_carrier(5, reg::kActiveCfg0), own.cfg0(), "secondary's own configuration");
  env.check_pair_registers();

  // Reset ends every pair, and PAIR_ORDER reads 0 in the first cycle after reset
  expect_eq(env.commit(4, pair), 0, "pairing commit over an enabled secondary");
  info("reset with a pair in force");
  env.bench.reset(8);
  env.reset_model();
  ApbResponse r = env.bench.access(false, reg::pair_order(2));
  expect(!r.slverr, "PAIR_ORDER2 in the first cycle after reset: PSLVERR");
  expect_eq(r.rdata, 0, "PAIR_ORDER2 in the first cycle after reset");
  expect_eq(env.read_carrier(4, reg::kActiveCfg0), reg::kCfg0Reset, "primary after reset");
  expect_eq(env.read_carrier(5, reg::kActiveCfg0), reg::kCfg0Reset, "secondary after reset");
}
