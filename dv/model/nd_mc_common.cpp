// Monte Carlo study helpers

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "nd_channel.h"
#include "nd_mc.h"
#include "nd_mc_acquisition.h"

namespace nd {

// Gain that the AGC settles at on noise for a target
uint16_t settled_gain(uint8_t target, uint64_t seed) {
  ChannelConfig cc;
  cc.noise_rms = kNoiseRms;
  cc.seed = seed;
  Channel ch(cc);
  Agc agc;
  agc.restart(0x1000, target, false);
  const std::vector<Iq> x = ch.next(kAgcBlock * 600);
  int ui = 0;
  int uq = 0;
  for (const Iq& s : x) agc.take(s, ui, uq);
  return agc.gain();
}

// Float statistics in the integer units of the rules, kFloatUnit per float noise mean
uint32_t to_units(double t, double scale) {
  return sat_u32(uint64_t(std::llround(std::max(0.0, t * scale))));
}

WordStats scale_word(const WordStatsFloat& f, double scale) {
  WordStats w;
  w.t_early = to_units(f.t_early, scale);
  w.t_ontime = to_units(f.t_ontime, scale);
  w.t_late = to_units(f.t_late, scale);
  w.u_early = to_units(f.u_early, scale);
  w.u_ontime = to_units(f.u_ontime, scale);
  w.u_late = to_units(f.u_late, scale);
  w.s_ontime = Cint{int64_t(f.s_ontime.real() * scale), int64_t(f.s_ontime.imag() * scale)};
  w.su_ontime = Cint{int64_t(f.su_ontime.real() * scale), int64_t(f.su_ontime.imag() * scale)};
  return w;
}

void trial_progress(const char* study, uint64_t done, uint64_t total,
                    const std::chrono::steady_clock::time_point& start, std::mutex& lock) {
  if (done % (total / 20 + 1) != 0) return;
  std::lock_guard<std::mutex> guard(lock);
  std::printf("%s: trials %llu of %llu, %.0f s\n", study, (unsigned long long)done,
              (unsigned long long)total, seconds_since(start));
  std::fflush(stdout);
}

std::vector<Cint> quantize_raw(const std::vector<Cdouble>& raw, uint16_t gain) {
  const std::vector<Iq> x = Channel::to_iq(raw);
  std::vector<Cint> v(x.size());
  for (size_t i = 0; i < x.size(); ++i) {
    v[i].re = level_value(requantize(x[i].i, gain));
    v[i].im = level_value(requantize(x[i].q, gain));
  }
  return v;
}

double required_ec(const std::vector<double>& ec, const std::vector<double>& pmd, int trials,
                   double target) {
  const double floor = 0.5 / trials;
  for (size_t i = 1; i < ec.size(); ++i) {
    if (pmd[i - 1] > target && pmd[i] <= target) {
      const double a = std::log10(std::max(pmd[i - 1], floor));
      const double b = std::log10(std::max(pmd[i], floor));
      const double t = std::log10(target);
      return ec[i - 1] + (ec[i] - ec[i - 1]) * (a - t) / (a - b);
    }
  }
  return std::nan("");
}

bool candidates_match(const StatGrid& grid, uint32_t th, uint8_t sidelobe, uint64_t start_chip,
                      int nw) {
  const PeakResult ref = find_peaks(grid, th, true, sidelobe, 0, 0, start_chip, nw, {});
  const std::vector<Peak> list = peak_list(grid, 0, kNumHyps - 1, sidelobe);
  std::vector<Peak> mine;
  uint32_t dropped = 0;
  for (const Peak& p : list) {
    if (!(p.t > th)) break;
    if (mine.size() < size_t(kMaxCand)) {
      mine.push_back(p);
    } else {
      ++dropped;
    }
  }
  if (mine.size() != ref.released.size() || dropped != ref.dropped) return false;
  for (size_t i = 0; i < mine.size(); ++i) {
    if (mine[i].h != ref.released[i].h || mine[i].sig != ref.released[i].sig) return false;
  }
  return true;
}

std::vector<double> carriers_live(const std::vector<uint64_t>& hist, int carriers) {
  double total = 0;
  for (uint64_t n : hist) total += double(n);
  std::vector<double> one(hist.size());
  for (size_t i = 0; i < hist.size(); ++i) one[i] = double(hist[i]) / total;
  std::vector<double> sum = {1.0};
  for (int c = 0; c < carriers; ++c) {
    std::vector<double> next(sum.size() + one.size() - 1, 0.0);
    for (size_t a = 0; a < sum.size(); ++a) {
      if (sum[a] == 0) continue;
      for (size_t b = 0; b < one.size(); ++b) next[a + b] += sum[a] * one[b];
    }
    sum.swap(next);
  }
  return sum;
}

double dist_mean(const std::vector<double>& d) {
  double m = 0;
  for (size_t i = 0; i < d.size(); ++i) m += double(i) * d[i];
  return m;
}

int dist_quantile(const std::vector<double>& d, double q) {
  double c = 0;
  for (size_t i = 0; i < d.size(); ++i) {
    c += d[i];
    if (c >= q) return int(i);
  }
  return int(d.size()) - 1;
}

std::string xi_text(uint8_t x) {
  char buf[16];
  std::snprintf(buf, sizeof(buf), "%.4g", x / 16.0);
  return buf;
}

}  // namespace nd
