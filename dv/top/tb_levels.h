// Terminal levels that must be reported

#ifndef TB_LEVELS_H
#define TB_LEVELS_H

#include <algorithm>
#include <cmath>

#include "nd_model.h"

namespace tb {

// Level over the mean crossing at which a terminal must be reported, in dB
constexpr double kExpectedMarginDb = 7.5;

// Level over the mean crossing at which its timing and frequency are checked too
constexpr double kStrongMarginDb = 11.0;

// Truth tolerances, timing in 1/64 half-chip, frequency in 1/32768 of 1/(2 M Tc)
constexpr double kTimingTolerance = 24.0;
constexpr double kFreqTolerance = 2000.0;

// Ec/N0 in dB at which the mean word statistic meets the higher threshold
inline double crossing_db(const nd::CarrierConfig& cfg, double freq_hz) {
  const double pi = 3.14159265358979323846;
  double xi = std::max(cfg.xi_cpre, cfg.xi_cuw) / 16.0;
  double m = cfg.m();
  double l = cfg.nw() / cfg.m();
  double crossing = 10.0 * std::log10(1.772 * xi / (m * std::sqrt(l - 1.0)));

  // Add the coherent loss of a segment, f M Tc cycles across it
  double x = std::fabs(freq_hz) * m / (1.28e6 * (1 << cfg.rate));
  double gain = x > 0 ? std::sin(pi * x) / (pi * x) : 1.0;
  return crossing - 20.0 * std::log10(std::max(gain, 1e-3));
}

}  // namespace tb

#endif
