// End-to-end scenario helpers

#ifndef TB_SCENARIO_H
#define TB_SCENARIO_H

#include <cstdint>
#include <functional>
#include <vector>

#include "nd_channel.h"
#include "tb_draw.h"
#include "tb_env.h"
#include "tb_nearfar.h"

namespace tb {

// One carrier's configuration and the terminals on it
struct Lane {
  int carrier = 0;
  nd::CarrierConfig cfg;
  std::vector<nd::Terminal> terminals;
  bool noise = true;
  uint64_t delay = 0;  // cycles before the first beat, so that the chip count starts later
  uint32_t slots = 0;  // slots to stream, when not the count given to start_lanes
  uint16_t nearfar = 0;

  // A lane whose configuration has PAIR streams carrier + 1 as its secondary, each terminal on
  // both branches with gains drawn from the split or given in order
  nd::PowerSplit split;
  std::vector<nd::BranchGains> gains;
  uint64_t secondary_lag = 0;  // cycles from the primary's beat due to the secondary's
};

// What a terminal is expected to produce
struct Truth {
  int carrier = 0;
  int sig = 0;
  uint32_t slot = 0;
  double h = 0;         // half-chips from the slot start
  double freq_hz = 0;
  int ending = 1;       // 0 for no report
};

// Slot start in chips from the restart, anchor at the restart
uint64_t slot_start(const nd::CarrierConfig& cfg, uint32_t slot);

// Terminal whose first word starts at hypothesis h of a slot
nd::Terminal terminal_at(const nd::CarrierConfig& cfg, uint32_t slot, double h, int sig,
                         double ec_n0_db, double freq_hz, int words, bool cuw);

// Terminal whose first word starts at hypothesis h of the slot that starts at a chip of the run
nd::Terminal terminal_at_chip(uint64_t slot_chip, double h, int sig, double ec_n0_db,
                              double freq_hz, int words, bool cuw);

// Reset the block and program the ring, AXI slave and capacity
void setup_block(Env& env, uint32_t ring_size, uint32_t coal_count);

// Give every lane the recommended NEARFAR of its configuration
void recommend_nearfar(std::vector<Lane>& lanes);

// Commit every lane, enable the block and queue each lane's samples up to a slot start
void start_lanes(Env& env, std::vector<Lane>& lanes, uint32_t slots, uint64_t seed,
                 uint32_t extra_chips = 40);

// Queue noise on a carrier whose samples have run out, up to the chip where the model completes
// a search job whose samples are in. The block completes that job in cycles and the model in
// chips, so without more chips only the block would release its candidates.
void extend_stream_end(Env& env, int carrier, bool noise, uint64_t noise_seed);

// Stream every lane to its end, extending each stream once as it runs out. step advances the
// bench by one cycle.
void stream_lanes(Env& env, const std::vector<Lane>& lanes, const std::function<void()>& step);

// Stream every lane as stream_lanes does, let the last words and reports finish, then stop the
// carriers
void run_lanes(Env& env, const std::vector<Lane>& lanes,
               const std::function<void()>& before_stop = nullptr);

// Smallest capacity in the list that admits every lane, zero when none does
uint32_t admitting_capacity(const std::vector<Lane>& lanes, const std::vector<uint32_t>& list);

// Word period of a carrier in cycles
uint64_t word_cycles(const Env& env, const nd::CarrierConfig& cfg);

// Check the reports seen against the terminals' truth
void check_truth(Env& env, const std::vector<Truth>& truth);

// Compare the reports and counters with the model, then the reports with the terminals' truth
void finish(Env& env, const std::vector<Truth>& truth);

// Report latency from the last needed chip of the final word to the BRESP
struct Latency {
  uint64_t worst = 0;
  double mean = 0;
  size_t count = 0;
};
Latency measure_latency(Env& env, const std::vector<Lane>& lanes, uint64_t limit);

// Model's tombstone placement for a late preamble and whether it evicted an older one
struct Replacement {
  bool seen = false;
  bool replaced = false;
  int live_before = 0;
  uint64_t placed_chip = 0;  // carrier 0 chips at the placement
};

// Stream until the ports are idle, watching for the first tombstone of late_sig on late_carrier
// and whether the tombstone of old_sig on carrier 0 is gone after it
inline Replacement watch_replacement(Env& env, int late_carrier, int late_sig, int old_sig,
                                     uint64_t step_cycles, uint64_t serve_every) {
  auto live_tombs = [&] {
    int live = 0;
    for (const nd::Tombstone& t : env.model.tombstones())
      live += t.live(env.model.chips(t.carrier)) ? 1 : 0;
    return live;
  };
  auto holds = [&](int carrier, int sig) {
    for (const nd::Tombstone& t : env.model.tombstones())
      if (t.valid && t.carrier == carrier && t.sig == sig) return true;
    return false;
  };

  Replacement result;
  while (!env.bench.axis.idle()) {
    int live = live_tombs();
    bool had_old = holds(0, old_sig);
    env.run(step_cycles, serve_every);
    if (!result.seen && holds(late_carrier, late_sig)) {
      result.seen = true;
      result.live_before = live;
      result.replaced = had_old && !holds(0, old_sig);
      result.placed_chip = env.model.chips(0);
      info("model: carrier %d tombstone placed near carrier 0 chip %llu, %d live before it, "
           "four-word preamble's tombstone %s",
           late_carrier, static_cast<unsigned long long>(result.placed_chip), live,
           result.replaced ? "replaced" : "kept");
    }
  }
  return result;
}

}  // namespace tb

#endif
