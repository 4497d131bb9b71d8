// Terminal levels that must be reported

#ifndef TB_LEVELS_H
#define TB_LEVELS_H

#include <algorithm>
#include <cmath>
#include <limits>

#include "nd_model.h"

namespace tb {

// Level over the mean crossing at which a terminal must be reported, in dB
constexpr double kExpectedMarginDb = 7.5;

// Level over the mean crossing at which its timing and frequency are checked too
constexpr double kStrongMarginDb = 11.0;

// Ec/N0 in dB of a preamble miss rate below 1e-4 at the operating point, none missed in
// 30,000 trials (dv/model/README.rst, "Miss rate for top-level tests", make mc-deep)
constexpr double kSureEcN0Db = -19.5;

// False reports per word period and carrier on noise alone at the operating point, the limit
// of doc/algorithm.rst
constexpr double kFalseReportRate = 1e-3;

// Truth tolerances, timing in 1/64 half-chip, frequency in 1/32768 of 1/(2 M Tc)
constexpr double kTimingTolerance = 24.0;
constexpr double kFreqTolerance = 2000.0;

// Carrier of the Monte Carlo study at the operating point of doc/algorithm.rst
inline nd::CarrierConfig operating_point() {
  nd::CarrierConfig c;
  c.enable = true;
  c.rate = 2;
  c.nw_code = 2;
  c.m_code = 1;
  c.r = 8;
  c.nmd = 3;
  c.xi_cpre = 0x50;
  c.xi_ver = 0x28;
  c.xi_cuw = 0x50;
  return c;
}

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

// Level of a miss rate below 1e-4 on a carrier, infinite where the study does not reach.
// The study's level moves with the mean crossing of M and the offset. A carrier with fewer
// segments a word, fewer words, fewer missed words allowed or a higher threshold has no such
// level, because its statistic spreads wider at the same mean or it has fewer chances.
inline double sure_level(const nd::CarrierConfig& cfg, double freq_hz) {
  const nd::CarrierConfig op = operating_point();
  if (cfg.nw() / cfg.m() < op.nw() / op.m() || cfg.r < op.r || cfg.nmd < op.nmd ||
      cfg.xi_cpre > op.xi_cpre || cfg.xi_ver > op.xi_ver || cfg.xi_cuw > op.xi_cuw)
    return std::numeric_limits<double>::infinity();
  nd::CarrierConfig scaled = cfg;
  scaled.xi_cpre = op.xi_cpre;
  scaled.xi_ver = op.xi_ver;
  scaled.xi_cuw = op.xi_cuw;
  return kSureEcN0Db + crossing_db(scaled, freq_hz) - crossing_db(op, 0.0);
}

// Lowest level at which a terminal is expected to be reported
inline double expected_level(const nd::CarrierConfig& cfg, double freq_hz) {
  return std::min(crossing_db(cfg, freq_hz) + kExpectedMarginDb, sure_level(cfg, freq_hz));
}

}  // namespace tb

#endif
