// Noddy-RACH channel generator

#include "nd_channel.h"

#include <algorithm>
#include <cmath>

namespace nd {

namespace {

constexpr double kPi = 3.14159265358979323846;

uint64_t spread_seed(uint64_t seed, uint64_t salt) {
  uint64_t x = seed + salt * 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

ChannelConfig with_seed(ChannelConfig cfg, uint64_t seed) {
  cfg.seed = seed;
  return cfg;
}

}  // namespace

Channel::Channel(const ChannelConfig& cfg)
    : cfg_(cfg), codes_(make_codes(cfg.gold_code)), rng_(cfg.seed) {}

double Channel::amplitude(double ec_n0_db) const {
  // Complex noise variance per sample is 2 rms^2 at two samples a chip, so Ec/N0 = |a|^2 / rms^2
  return cfg_.noise_rms * std::sqrt(std::pow(10.0, ec_n0_db / 10.0));
}

Cdouble Channel::chip_value(const Terminal& t, int64_t half) const {
  const int64_t words = t.words + (t.cuw ? 1 : 0);
  if (half < 0 || half >= 2 * words * cfg_.nw) return Cdouble(0.0, 0.0);
  const int64_t chip = half >> 1;
  const int64_t word = chip / cfg_.nw;
  const int n = int(chip % cfg_.nw);
  const double c = double(codes_.gold[n] * walsh(t.sig, n & 15));
  if (t.cuw && word == t.words) {
    static const Cdouble cover[4] = {{1, 0}, {0, 1}, {-1, 0}, {0, -1}};
    return c * cover[codes_.cover[n]];
  }
  return Cdouble(c, 0.0);
}

std::vector<Cdouble> Channel::next_float(size_t count) {
  std::vector<Cdouble> out(count);
  const double sample_period = 1.0 / (2.0 * cfg_.chip_rate);
  std::vector<double> amp(terminals_.size());
  for (size_t k = 0; k < terminals_.size(); ++k) amp[k] = amplitude(terminals_[k].ec_n0_db);
  for (size_t i = 0; i < count; ++i) {
    const double pos = double(position_ + i);
    Cdouble x(0.0, 0.0);

    // Add every terminal, interpolated between half-chip samples
    for (size_t k = 0; k < terminals_.size(); ++k) {
      const Terminal& t = terminals_[k];
      const double rel = pos - t.start_half;
      const double base = std::floor(rel);
      const double frac = rel - base;
      const int64_t j = int64_t(base);
      const Cdouble a = chip_value(t, j);
      const Cdouble b = frac > 0.0 ? chip_value(t, j + 1) : Cdouble(0.0, 0.0);
      const Cdouble wave = (1.0 - frac) * a + frac * b;
      if (wave == Cdouble(0.0, 0.0)) continue;
      const double phi = t.phase + 2.0 * kPi * t.freq_hz * rel * sample_period;
      x += amp[k] * wave * std::polar(1.0, phi);
    }

    if (cfg_.noise) {
      const double re = gauss_(rng_);
      const double im = gauss_(rng_);
      x += cfg_.noise_rms * Cdouble(re, im);
    }
    out[i] = x;
  }
  position_ += count;
  return out;
}

std::vector<Iq> Channel::to_iq(const std::vector<Cdouble>& x) {
  std::vector<Iq> out(x.size());
  for (size_t i = 0; i < x.size(); ++i) {
    const double re = std::min(2047.0, std::max(-2048.0, std::round(x[i].real())));
    const double im = std::min(2047.0, std::max(-2048.0, std::round(x[i].imag())));
    out[i].i = int16_t(re);
    out[i].q = int16_t(im);
  }
  return out;
}

std::vector<Iq> Channel::next(size_t count) { return to_iq(next_float(count)); }

uint32_t Channel::tdata(const Iq& x) {
  return (uint32_t(uint16_t(x.i)) & 0xfff) | ((uint32_t(uint16_t(x.q)) & 0xfff) << 16);
}

// Two branches

uint64_t DualChannel::secondary_seed(uint64_t seed) { return spread_seed(seed, 1); }

DualChannel::DualChannel(const ChannelConfig& cfg)
    : branch_{{Channel(cfg), Channel(with_seed(cfg, secondary_seed(cfg.seed)))}},
      gain_rng_(spread_seed(cfg.seed, 2)) {}

BranchGains DualChannel::draw(const PowerSplit& split, std::mt19937_64& rng) {
  const double share[2] = {split.primary_share, 1.0 - split.primary_share};
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::normal_distribution<double> gauss(0.0, 1.0);
  BranchGains g;
  for (int b = 0; b < 2; ++b) {
    // Scale so that an even split gives each branch the terminal's level
    const double power = 2.0 * std::max(0.0, share[b]);
    if (split.rayleigh) {
      const double re = gauss(rng);
      const double im = gauss(rng);
      g.gain[b] = std::sqrt(power / 2.0) * Cdouble(re, im);
    } else {
      g.gain[b] = std::polar(std::sqrt(power), 2.0 * kPi * unit(rng));
    }
  }
  return g;
}

BranchGains DualChannel::add(const Terminal& t, const PowerSplit& split) {
  const BranchGains g = draw(split, gain_rng_);
  add(t, g);
  return g;
}

void DualChannel::add(const Terminal& t, const BranchGains& gains) {
  for (int b = 0; b < 2; ++b) {
    Terminal x = t;
    x.ec_n0_db = t.ec_n0_db + 20.0 * std::log10(std::abs(gains.gain[b]));
    x.phase = t.phase + std::arg(gains.gain[b]);
    branch_[b].add(x);
  }
}

void DualChannel::clear_terminals() {
  for (Channel& c : branch_) c.clear_terminals();
}

void DualChannel::next_float(size_t count, std::vector<Cdouble>& primary,
                             std::vector<Cdouble>& secondary) {
  primary = branch_[0].next_float(count);
  secondary = branch_[1].next_float(count);
}

void DualChannel::next(size_t count, std::vector<Iq>& primary, std::vector<Iq>& secondary) {
  primary = branch_[0].next(count);
  secondary = branch_[1].next(count);
}

}  // namespace nd
