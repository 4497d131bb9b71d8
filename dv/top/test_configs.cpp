// Slow chip rates with long words, and R 16 at the reset CAPACITY

#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

TB_TEST(slow_long, 10000000) {
  setup_block(env, 16, 1);
  expect_eq(env.bench.read(reg::kCapacity), kCapacityReal, "CAPACITY at its reset value");

  // N_W 2048 and 4096 at 1.28 Mcps, each with one preamble of R 4 words
  std::vector<Lane> slow(2);
  slow[0].carrier = 0;
  slow[0].cfg = carrier_config(0, 1, 1, 4, 1);
  slow[0].cfg.window_offset = 130;
  slow[0].terminals.push_back(terminal_at(slow[0].cfg, 1, 57, 6, -8.0, 500.0, 4, true));
  slow[1].carrier = 1;
  slow[1].cfg = carrier_config(0, 2, 2, 4, 2);
  slow[1].cfg.window_offset = 7;
  slow[1].terminals.push_back(terminal_at(slow[1].cfg, 1, 150, 13, -10.0, -300.0, 4, false));

  // R 16 at 5.12 Mcps with N_W 4096 and N_W 1024 (M 128)
  std::vector<Lane> fast(2);
  fast[0].carrier = 2;
  fast[0].cfg = carrier_config(2, 2, 1, 16, 1);
  fast[0].cfg.window_offset = 1000;
  fast[0].terminals.push_back(terminal_at(fast[0].cfg, 1, 33, 10, -9.0, 1500.0, 16, true));
  fast[1].carrier = 3;
  fast[1].cfg = carrier_config(2, 0, 0, 16, 2);
  fast[1].cfg.window_offset = 300;
  fast[1].terminals.push_back(terminal_at(fast[1].cfg, 1, 120, 3, -4.0, -2500.0, 16, false));
  for (const std::vector<Lane>* group : {&slow, &fast})
    for (const Lane& lane : *group)
      info("carrier %d: %.2f Mcps, N_W %d, M %d, R %d, word of %llu cycles", lane.carrier,
           1.28 * (1 << lane.cfg.rate), lane.cfg.nw(), lane.cfg.m(), lane.cfg.r,
           static_cast<unsigned long long>(word_cycles(env, lane.cfg)));

  // Stream each carrier to the end of its preamble's last word
  std::vector<Lane> all = slow;
  all.insert(all.end(), fast.begin(), fast.end());
  for (Lane& lane : all) lane.slots = lane.cfg.r + 2;
  start_lanes(env, all, 0, 71, 200);
  run_lanes(env, all);
  env.compare_reports();
  env.check_counters();
  check_truth(env, {{0, 6, 1, 57, 500.0, 1},
                    {1, 13, 1, 150, -300.0, 2},
                    {2, 10, 1, 33, 1500.0, 1},
                    {3, 3, 1, 120, -2500.0, 2}});
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    expect_eq(d.pw + d.md, env.cfg[d.carrier].r, "PW + MD of a report at word R");
  }
}
