// Carrier configurations and random scenarios

#ifndef TB_DRAW_H
#define TB_DRAW_H

#include <cstdint>
#include <random>
#include <vector>

#include "nd_channel.h"
#include "nd_model.h"

namespace tb {

constexpr double kNoiseRms = 64.0;
constexpr uint16_t kGainInit = 0x190;  // mean |v| near the AGC target at this noise level

// Carrier at 5.12 Mcps, N_W 1024, M 256, XI_CPRE, XI_VER and XI_CUW at 8 times the noise
nd::CarrierConfig fast_config(int r, int nmd);

// Carrier with every rate and size field given, thresholds at 8 times the noise
nd::CarrierConfig carrier_config(int rate, int nw_code, int m_code, int r, int nmd);

// Scenarios of top_random_N. The testbench and the pair study in dv/model both draw from here,
// so that a seed gives the same carriers, plans and terminals in each.

constexpr uint64_t kStreamCycles = 2000000;
constexpr uint16_t kSecondGoldCode = 0x0b5d;

// Printf-style progress line, or none
using Note = void (*)(const char* format, ...);

class Random {
 public:
  explicit Random(uint64_t seed) : rng_(seed) {}
  uint64_t below(uint64_t n) { return n ? rng_() % n : 0; }
  int range(int low, int high) { return low + static_cast<int>(below(high - low + 1)); }
  double uniform(double low, double high) {
    return low + (high - low) * std::uniform_real_distribution<double>(0.0, 1.0)(rng_);
  }
  bool chance(double p) { return uniform(0.0, 1.0) < p; }

 private:
  std::mt19937_64 rng_;
};

// Configuration in force over a stretch of a carrier's stream, in beats
struct Span {
  uint64_t begin = 0;
  uint64_t end = 0;
  nd::CarrierConfig cfg;
  bool exact = true;  // begin known to the beat
};

// Carrier-level action at a beat of its stream
struct Action {
  enum Kind { kReconfig, kDisable, kEnable, kGoldCode } kind = kReconfig;
  int carrier = 0;
  uint64_t beat = 0;
  nd::CarrierConfig cfg;
  bool done = false;  // taken by the testbench
};

struct ScenarioCarrier {
  int number = 0;
  nd::CarrierConfig cfg;
  bool noise_only = false;
  uint64_t beats = 0;
  std::vector<Span> spans;
  std::vector<nd::Terminal> terminals;  // start_half in stream beats
  uint64_t code_beat = 0;               // first beat under the second gateway code
  nd::PowerSplit split;                 // of a pair, whose configuration has PAIR
};

// Ring, interrupt coalescing and AXI slave timing
struct BlockDraw {
  uint32_t ring_size = 16;
  uint32_t coal_count = 1;
  bool coal_timer = false;
  uint32_t aw_ready_pct = 100;
  uint32_t w_ready_pct = 100;
  uint32_t latency = 40;
  uint32_t b_gap_pct = 0;
};

struct Scenario {
  uint64_t seed = 0;
  uint32_t capacity = 0;
  bool code_change = false;
  double code_cycle = 0;
  std::vector<ScenarioCarrier> carriers;
  std::vector<Action> actions;  // in the order they are planned
};

double cycles_per_beat(uint32_t capacity, int rate);

// Random legal configuration whose preamble fits the stream
nd::CarrierConfig draw_config(Random& rnd, uint32_t capacity, double cycles);

bool admits(const std::vector<ScenarioCarrier>& carriers, uint32_t capacity);

// Slot start of a span in stream beats
double span_slot(const Span& s, int slot);

// Place terminals of complete preambles in a span, with collisions now and then
void place_terminals(Random& rnd, ScenarioCarrier& k, const Span& s, Note note);

// Draws of a seed's scenario and of the testbench's run after it
Random scenario_random(uint64_t seed);

// First draws of a seed, taken before the carriers
BlockDraw draw_block(Random& rnd);

// Odd seeds run at the full capacity and even ones at half of it
uint32_t scenario_capacity(uint64_t seed, uint32_t full);

// Carriers, their plans and terminals, drawn after draw_block. With pairs, an even carrier can
// take its odd neighbour as its secondary; without, the draws are those of the single-carrier
// scenarios.
Scenario draw_scenario(Random& rnd, uint64_t seed, uint32_t capacity, Note note,
                       bool pairs = false);

}  // namespace tb

#endif
