// Noddy-RACH channel generator

#ifndef ND_CHANNEL_H
#define ND_CHANNEL_H

#include <cstdint>
#include <random>
#include <vector>

#include "nd_model.h"

namespace nd {

// One terminal's preamble on a carrier
struct Terminal {
  int sig = 0;
  double start_half = 0.0;   // half-chip position of the first chip, fraction allowed
  double ec_n0_db = 0.0;
  double freq_hz = 0.0;
  double phase = 0.0;        // carrier phase at the first chip, radians
  int words = 8;             // R
  bool cuw = true;
};

struct ChannelConfig {
  double chip_rate = 5.12e6;
  double noise_rms = 64.0;   // per component, 12-bit LSB
  bool noise = true;
  uint16_t gold_code = 1;
  int nw = 4096;
  uint64_t seed = 1;
};

// Sample stream of one carrier at two samples a chip
class Channel {
 public:
  explicit Channel(const ChannelConfig& cfg);

  void add(const Terminal& t) { terminals_.push_back(t); }
  void clear_terminals() { terminals_.clear(); }

  // Next samples before and after rounding to 12 bits
  std::vector<Cdouble> next_float(size_t count);
  std::vector<Iq> next(size_t count);
  static std::vector<Iq> to_iq(const std::vector<Cdouble>& x);
  static uint32_t tdata(const Iq& x);

  // Half-chip position of the next sample
  uint64_t position() const { return position_; }

  // Complex amplitude of a terminal at an Ec/N0
  double amplitude(double ec_n0_db) const;

 private:
  Cdouble chip_value(const Terminal& t, int64_t half) const;

  ChannelConfig cfg_;
  Codes codes_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  std::vector<Terminal> terminals_;
  uint64_t position_ = 0;
};

}  // namespace nd

#endif
