// Monte Carlo study helpers

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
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

StatGrid grid_units(const StatGridFloat& f, double scale) {
  StatGrid g(f.size());
  for (size_t h = 0; h < f.size(); ++h) {
    for (int s = 0; s < kNumSigs; ++s) g[h][size_t(s)] = to_units(f[h][size_t(s)], scale);
  }
  return g;
}

double unit_scale(const StatGridFloat& f) {
  double sum = 0;
  for (const auto& row : f) {
    for (double t : row) sum += t;
  }
  return kFloatUnit / (sum / kStatsPerJob);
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

// Samples of a study

StudySamples::StudySamples(const ChannelConfig& cc, int branches, uint16_t gain) : gain_(gain) {
  if (branches == 2) {
    dual_ = std::make_unique<DualChannel>(cc);
  } else {
    single_ = std::make_unique<Channel>(cc);
  }
}

void StudySamples::add(const Terminal& t) { single_->add(t); }

void StudySamples::add(const Terminal& t, const PowerSplit& split) { dual_->add(t, split); }

void StudySamples::draw(size_t count) {
  std::vector<Cdouble> more[2];
  if (dual_) {
    dual_->next_float(count, more[0], more[1]);
  } else {
    more[0] = single_->next_float(count);
  }
  for (int b = 0; b < branches(); ++b) {
    raw_[b].insert(raw_[b].end(), more[b].begin(), more[b].end());
    const std::vector<Cint> q = quantize_raw(more[b], gain_);
    v_[b].insert(v_[b].end(), q.begin(), q.end());
  }
}

void StudySamples::drop(size_t count) {
  for (int b = 0; b < branches(); ++b) {
    raw_[b].erase(raw_[b].begin(), raw_[b].begin() + ptrdiff_t(count));
    v_[b].erase(v_[b].begin(), v_[b].begin() + ptrdiff_t(count));
  }
}

ChannelConfig study_channel(const StudyCarrier& carrier, uint64_t seed) {
  ChannelConfig cc;
  cc.noise_rms = kNoiseRms;
  cc.nw = carrier.nw;
  cc.chip_rate = carrier.chip_rate;
  cc.seed = seed;
  return cc;
}

NoiseStream::NoiseStream(const StudyCarrier& carrier, uint64_t seed, uint16_t gain, int branches)
    : carrier_(carrier), samples_(study_channel(carrier, seed), branches, gain) {
  samples_.draw(size_t(2 * carrier_.slot_chip(1) + 256));
}

void NoiseStream::advance() {
  samples_.drop(size_t(2 * carrier_.nw));
  samples_.draw(size_t(2 * carrier_.nw));
}

FloatNoise float_noise(const StudyCarrier& carrier, uint64_t seed, int slots, bool pair,
                       const Codes& codes) {
  FloatNoise out;
  NoiseStream stream(carrier, seed, 0x1000, pair ? 2 : 1);
  NoiseEstimator estimator;
  estimator.restart();
  const NoiseParams params = noise_params();
  for (int j = 0; j < slots; ++j) {
    const size_t first = stream.first();
    const StatGridFloat f =
        pair ? search_stats_pair_float(stream.raw(0), first, stream.raw(1), first, carrier.nw,
                                       carrier.m, codes)
             : search_stats_float(stream.raw(0), first, carrier.nw, carrier.m, codes);
    if (j == 0) out.scale = unit_scale(f);
    estimator.update(grid_units(f, out.scale), params);
    if (j >= kWarmSlots) out.estimates.push_back(estimator.noise());
    stream.advance();
  }
  return out;
}

// Preamble trials

namespace {

constexpr int kTrialHalfWindow = 7;

}  // namespace

PreambleTrial::PreambleTrial(const StudyCarrier& carrier, uint64_t seed, double level_db,
                             double max_offset_hz, uint16_t gain, const Codes& codes,
                             const PowerSplit* split)
    : carrier_(carrier),
      codes_(codes),
      samples_(study_channel(carrier, seed), split ? 2 : 1, gain) {
  std::mt19937_64 pick(seed ^ 0x5a5a5a5a5a5a5a5aull);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  p_ = int(pick() % (kNumHyps - 1));
  sig_ = int(pick() % kNumSigs);
  frac_ = unit(pick);
  const double freq = (2.0 * unit(pick) - 1.0) * max_offset_hz;
  const double phase = 2.0 * kPi * unit(pick);

  Terminal t;
  t.sig = sig_;
  t.start_half = double(2 * carrier_.base_chip) + p_ + frac_;
  t.freq_hz = freq;
  t.phase = phase;
  t.ec_n0_db = level_db;
  t.words = carrier_.r;
  t.cuw = true;
  if (split) {
    samples_.add(t, *split);
  } else {
    samples_.add(t);
  }
  extend(carrier_.r + 1);

  lo_ = std::max(0, p_ - kTrialHalfWindow);
  hi_ = std::min(kNumHyps - 1, p_ + 1 + kTrialHalfWindow);
  valid_lo_ = lo_ == 0 ? 0 : lo_ + 3;
  valid_hi_ = hi_ == kNumHyps - 1 ? hi_ : hi_ - 3;
}

std::vector<Peak> PreambleTrial::peaks(int slot, const TrialMode& mode, uint32_t& tjob) {
  const int nw = carrier_.nw;
  const int m = carrier_.m;
  const std::vector<Cint>& v0 = samples_.v(0);
  const std::vector<Cdouble>& raw0 = samples_.raw(0);
  StatGrid grid(kNumHyps);
  const size_t first = size_t(2 * carrier_.slot_chip(slot));
  for (int h = lo_; h <= hi_; ++h) {
    if (mode.fixed) {
      grid[h] = mode.pair
                    ? search_stats_hyp_pair(v0, first, samples_.v(1), first, h, nw, m, codes_)
                    : search_stats_hyp(v0, first, h, nw, m, codes_);
    } else {
      const auto f = mode.pair ? search_stats_hyp_pair_float(raw0, first, samples_.raw(1), first,
                                                             h, nw, m, codes_)
                               : search_stats_hyp_float(raw0, first, h, nw, m, codes_);
      for (int s = 0; s < kNumSigs; ++s) grid[h][s] = to_units(f[s], mode.scale);
    }
  }
  tjob = job_max(grid);
  return peak_list(grid, valid_lo_, valid_hi_, carrier_.sidelobe);
}

TrialSearch PreambleTrial::search(const TrialMode& mode) {
  TrialSearch out;
  out.peaks.resize(size_t(carrier_.r));
  out.tjob.resize(size_t(carrier_.r));
  for (int j = 0; j < carrier_.r; ++j) out.peaks[j] = peaks(j, mode, out.tjob[j]);
  return out;
}

const WordStats& PreambleTrial::word(int slot, int h, int sig, const TrialMode& mode) {
  const auto key = std::make_tuple(mode.pair, mode.fixed, mode.fixed ? 0.0 : mode.scale,
                                   (slot * kNumHyps + h) * kNumSigs + sig);
  auto it = words_.find(key);
  if (it != words_.end()) return it->second;
  extend(slot + 1);
  const int nw = carrier_.nw;
  const int m = carrier_.m;
  const size_t first = size_t(2 * carrier_.slot_chip(slot));
  WordStats w;
  if (mode.fixed) {
    w = mode.pair ? word_stats_pair(samples_.v(0), first, samples_.v(1), first, h, sig, nw, m,
                                    codes_)
                  : word_stats(samples_.v(0), first, h, sig, nw, m, codes_);
  } else {
    w = scale_word(mode.pair ? word_stats_pair_float(samples_.raw(0), first, samples_.raw(1),
                                                     first, h, sig, nw, m, codes_)
                             : word_stats_float(samples_.raw(0), first, h, sig, nw, m, codes_),
                   mode.scale);
  }
  return words_.emplace(key, w).first->second;
}

bool PreambleTrial::missed(const TrialSearch& search, const Setting& setting, uint32_t noise,
                           const TrialMode& mode, uint64_t* context_words) {
  const int r = carrier_.r;
  Acquisition a(carrier_, setting, noise);
  for (int j = 0; j < 2 * r + 1; ++j) {
    a.words(j, [&](int h, int sig) -> const WordStats& { return word(j, h, sig, mode); });
    if (j < r) a.search(j, search.peaks[j], search.tjob[j]);
    if (j >= r - 1 && a.live() == 0) break;
  }
  if (context_words) *context_words = a.context_words;
  for (const Ended& e : a.ends) {
    if (correct(e)) return false;
  }
  return true;
}

bool PreambleTrial::correct(const Ended& e) const {
  return e.sig == sig_ && std::fabs(double(e.h) - (p_ + frac_)) <= 2.0 && e.slot < carrier_.r;
}

// Samples up to the end of data slot j's window
void PreambleTrial::extend(int slot) {
  const size_t need = size_t(2 * carrier_.slot_chip(slot) + 2 * carrier_.nw + 256);
  if (samples_.size() < need) samples_.draw(need - samples_.size());
}

// Worker threads

void run_noise_tasks(const char* study, unsigned threads, int count, int total,
                     std::atomic<int>& done, const std::function<void(int)>& task,
                     const std::chrono::steady_clock::time_point& start) {
  std::atomic<int> next{0};
  std::vector<std::thread> pool;
  for (unsigned w = 0; w < threads; ++w) {
    pool.emplace_back([&]() {
      for (int k = next++; k < count; k = next++) task(k);
    });
  }
  for (int mark = total / 10; done < total;) {
    std::this_thread::sleep_for(std::chrono::milliseconds(200));
    if (done >= mark) {
      std::printf("%s: noise slots %d of %d, %.0f s\n", study, done.load(), total,
                  seconds_since(start));
      std::fflush(stdout);
      mark += total / 10;
    }
  }
  for (std::thread& th : pool) th.join();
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
