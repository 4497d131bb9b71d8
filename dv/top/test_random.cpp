// Random scenarios on fixed seeds

#include <map>
#include <vector>

#include "tb_counts.h"
#include "tb_pairs.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

void run_random(Env& env, uint64_t seed, bool pairs = false) {
  Random rnd = scenario_random(seed);
  info("random scenario, seed %llu%s", static_cast<unsigned long long>(seed),
       pairs ? ", with pairs" : "");

  // Ring, interrupt coalescing and AXI slave timing
  BlockDraw block = draw_block(rnd);
  setup_block(env, block.ring_size, block.coal_count);
  if (pairs) env.use_pairs();
  env.bench.write(reg::kCoalTimer, block.coal_timer ? 3000 : 0);
  env.bench.write(reg::kIntEnable, 0xf);
  AxiConfig& axi = env.bench.axi.cfg;
  axi.aw_ready_pct = block.aw_ready_pct;
  axi.w_ready_pct = block.w_ready_pct;
  axi.latency = block.latency;
  axi.b_gap_pct = block.b_gap_pct;
  info("ring %u slots, AW ready %u%%, W ready %u%%, B latency %u, B gaps %u%%", block.ring_size,
       axi.aw_ready_pct, axi.w_ready_pct, axi.latency, axi.b_gap_pct);

  // Half the seeds run the chips twice as fast, so that slower carriers fit the budget
  uint32_t capacity = scenario_capacity(seed, kCapacityReal);
  env.set_capacity(capacity);
  info("capacity %u", capacity);

  // Carriers, their planned actions and terminals
  Scenario sc = draw_scenario(rnd, seed, capacity, info, pairs);
  std::vector<ScenarioCarrier>& carriers = sc.carriers;
  std::vector<Action>& actions = sc.actions;
  bool code_change = sc.code_change;

  // Commit, enable and queue every carrier's samples, the second code after the change
  for (ScenarioCarrier& k : carriers) {
    expect_eq(env.commit(k.number, k.cfg, recommended_nearfar(k.cfg)), 0, "carrier commit");
  }
  env.set_ctrl(true, true);
  env.bench.run(16);
  uint64_t start = env.bench.now();
  for (ScenarioCarrier& k : carriers) {
    // A pair restarts after the primary's first beat, so its branches lead with one beat
    const double lead = k.cfg.pair ? 1.0 : 0.0;
    if (k.cfg.pair) {
      env.bench.axis.append(k.number, {0});
      env.bench.axis.append(k.number + 1, {0});
    }
    uint64_t split = code_change ? k.code_beat : k.beats;
    for (int part = 0; part < (code_change ? 2 : 1); ++part) {
      uint64_t begin = part ? split : 0;
      uint64_t end = part ? k.beats : split;
      nd::ChannelConfig ch;
      ch.chip_rate = 1.28e6 * (1 << k.cfg.rate);
      ch.noise_rms = kNoiseRms;
      ch.gold_code = part ? kSecondGoldCode : env.glb.gold_code;
      ch.nw = k.cfg.nw();
      ch.seed = seed * 1000 + static_cast<uint64_t>(k.number) * 10 + part;
      if (k.cfg.pair) {
        // Both branches of a pair, in pair order
        nd::DualChannel channel(ch);
        for (const nd::Terminal& t : k.terminals) {
          if (t.start_half < begin || t.start_half >= end) continue;
          nd::Terminal local = t;
          local.start_half -= static_cast<double>(begin);
          channel.add(local, k.split);
          nd::Terminal in_stream = t;
          in_stream.start_half += lead;
          env.placed.push_back({k.number, in_stream});
        }
        std::vector<nd::Iq> first, second;
        channel.next(end - begin, first, second);
        env.bench.axis.append(k.number, to_tdata(first));
        env.bench.axis.append(k.number + 1, to_tdata(second));
        continue;
      }
      nd::Channel channel(ch);
      for (const nd::Terminal& t : k.terminals) {
        if (t.start_half < begin || t.start_half >= end) continue;
        nd::Terminal local = t;
        local.start_half -= static_cast<double>(begin);
        channel.add(local);
        env.placed.push_back({k.number, t});
      }
      env.bench.axis.append(k.number, to_tdata(channel.next(end - begin)));
    }
    env.bench.axis.pace(k.number, start + 3 * static_cast<uint64_t>(k.number), capacity,
                        uint64_t{1} << k.cfg.rate);
    if (k.cfg.pair) {
      env.bench.axis.order_pair(k.number / 2, true);
      env.bench.axis.pace(k.number + 1, start + 3 * static_cast<uint64_t>(k.number), capacity,
                          uint64_t{1} << k.cfg.rate);
    }
  }

  // Run the streams, acting at planned beats and reading counters now and then
  std::map<std::pair<int, uint16_t>, uint32_t> last_read;
  const uint16_t counters[] = {reg::kDetects,      reg::kMdps,     reg::kRejects,
                               reg::kDroppedHyps,  reg::kDroppedCands, reg::kDiscards,
                               reg::kOverflows};
  uint64_t next_serve = env.bench.now() + 3000;
  uint64_t next_read = env.bench.now() + 20000;

  // Extend each stream once as it runs out, after its planned actions
  std::vector<bool> end_checked(carriers.size(), false);

  while (!env.bench.axis.idle()) {
    env.bench.step();
    for (size_t n = 0; n < carriers.size(); ++n) {
      const int c = carriers[n].number;
      if (end_checked[n] || env.bench.axis.streams[c].pending()) continue;
      bool settled = true;
      for (const Action& a : actions)
        if (!a.done && (a.carrier == c || a.kind == Action::kGoldCode)) settled = false;
      if (!settled) continue;
      end_checked[n] = true;
      extend_stream_end(env, c, true, seed * 1000 + static_cast<uint64_t>(c) * 10 + 5);
    }
    for (Action& a : actions) {
      if (a.done || env.bench.axis.streams[a.carrier].next < a.beat) continue;
      a.done = true;
      env.bench.axis.hold = true;
      switch (a.kind) {
        case Action::kGoldCode:
          info("gateway code 0x%x", kSecondGoldCode);
          env.glb.gold_code = kSecondGoldCode;
          if (env.pairs) env.at_write(reg::kGoldCode, [&env] { env.model.set_global(env.glb); });
          env.bench.write(reg::kGoldCode, kSecondGoldCode);
          if (!env.pairs) env.model.set_global(env.glb);
          break;
        default:
          expect_eq(env.commit(a.carrier, a.cfg, recommended_nearfar(a.cfg)), 0,
                    "commit at a planned beat");
          break;
      }
      env.bench.axis.hold = false;
    }
    if (env.bench.now() >= next_serve) {
      env.ring.service();
      next_serve = env.bench.now() + static_cast<uint64_t>(rnd.range(1000, 6000));
    }
    if (env.bench.now() >= next_read) {
      const ScenarioCarrier& k = carriers[rnd.below(carriers.size())];
      uint16_t offset = counters[rnd.below(7)];
      uint32_t value = env.read_carrier(k.number, offset);
      uint32_t& last = last_read[{k.number, offset}];
      expect(value >= last, "carrier %d counter 0x%02x went from %u to %u", k.number, offset, last,
             value);
      last = value;
      next_read = env.bench.now() + static_cast<uint64_t>(rnd.range(5000, 40000));
    }
  }
  for (const Action& a : actions)
    expect(a.done, "planned action on carrier %d not taken", a.carrier);

  // Let the last reports out, then compare with the model
  std::vector<Lane> lanes;
  for (const ScenarioCarrier& k : carriers) {
    Lane lane;
    lane.carrier = k.number;
    lane.cfg = env.cfg[k.number];
    lanes.push_back(lane);
  }
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();
  check_counter_ranges(env);
  if (pairs) check_pair_flags(env);
}

}  // namespace

// Each test keeps its scenario at the default seed, and another +seed draws new ones
TB_TEST(random_1, 4000000) { run_random(env, 1 + 4 * (env.seed - 1)); }
TB_TEST(random_2, 4000000) { run_random(env, 2 + 4 * (env.seed - 1)); }
TB_TEST(random_3, 4000000) { run_random(env, 3 + 4 * (env.seed - 1)); }
TB_TEST(random_4, 4000000) { run_random(env, 4 + 4 * (env.seed - 1)); }

// Pairs drawn beside single carriers, on seeds of their own
TB_TEST(random_pair_1, 4000000) { run_random(env, 101 + 2 * (env.seed - 1), true); }
TB_TEST(random_pair_2, 4000000) { run_random(env, 102 + 2 * (env.seed - 1), true); }
