// Noddy-RACH channel generator

#ifndef ND_CHANNEL_H
#define ND_CHANNEL_H

#include <array>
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

// Mean share of a terminal's power on the primary branch, and how the branch gains are drawn.
// A fixed split gives each branch exactly its share, with independent uniform phases. A
// Rayleigh split draws each gain complex Gaussian with its share as the mean power.
struct PowerSplit {
  double primary_share = 0.5;
  bool rayleigh = false;
};

// Complex gains of one terminal on the two branches, relative to its level
struct BranchGains {
  std::array<Cdouble, 2> gain{Cdouble(1.0, 0.0), Cdouble(1.0, 0.0)};
};

// Samples of a pair of carriers, two polarizations of one beam. A terminal has one timing and
// frequency on both branches, and its level is the mean Ec/N0 per branch, so a branch with
// gain g sees the level plus 20 log10 |g|. Each branch has its own noise.
class DualChannel {
 public:
  explicit DualChannel(const ChannelConfig& cfg);

  // Add a terminal with gains drawn from a split, or with given gains; returns the gains
  BranchGains add(const Terminal& t, const PowerSplit& split);
  void add(const Terminal& t, const BranchGains& gains);
  void clear_terminals();

  // Next samples of both branches at the same instants, primary first
  void next_float(size_t count, std::vector<Cdouble>& primary, std::vector<Cdouble>& secondary);
  void next(size_t count, std::vector<Iq>& primary, std::vector<Iq>& secondary);

  const Channel& branch(int b) const { return branch_[b]; }
  uint64_t position() const { return branch_[0].position(); }

  // Gains of a split, drawn from a generator
  static BranchGains draw(const PowerSplit& split, std::mt19937_64& rng);

  // Seed of the secondary branch's noise for a channel seed
  static uint64_t secondary_seed(uint64_t seed);

 private:
  std::array<Channel, 2> branch_;
  std::mt19937_64 gain_rng_;
};

}  // namespace nd

#endif
