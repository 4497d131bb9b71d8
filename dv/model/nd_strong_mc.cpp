// Strong-terminal Monte Carlo study

#include <algorithm>
#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <utility>
#include <vector>

#include "nd_channel.h"
#include "nd_mc.h"
#include "nd_mc_acquisition.h"
#include "nd_model.h"

namespace nd {

namespace {

constexpr int kEstimateSlots = 64;
constexpr double kOwnWindow = 2.0;
constexpr int kOffsetBins = 5;
const int kOffsetEdges[kOffsetBins] = {2, 4, 16, 64, 191};

// Samples a trial's statistics are taken from
enum class Domain { kFixed, kFloat, kClean };

const char* domain_name(Domain d) {
  switch (d) {
    case Domain::kFloat: return "floating point with noise";
    case Domain::kClean: return "floating point without noise";
    default: return "fixed point with noise";
  }
}

struct StrongOptions {
  int nw = 4096;
  int m = 256;
  int r = 8;
  std::vector<double> levels = {-16.0, -11.0, -6.0, -1.0};
  int trials = 2000;
  unsigned threads = 2;
  uint64_t seed = 4049;
  double max_offset_hz = 3000.0;
  double min_offset_hz = 0.0;
  bool weak = false;
  double weak_db = -21.0;
  uint16_t gold_code = 1;
  int examples = 10;
  bool sidelobes = false;
  bool sidelobe_table = false;
  double chip_rate = kChipRate;
  std::vector<uint16_t> nearfar = {0};
  Setting thresholds = kOperating;
  int delay_lo = 0;             // half-chips from the slot start
  int delay_hi = kNumHyps - 2;
  int drop_job = -1;
  std::vector<EndingGuard> guards;
  int count_lo = 1;             // strong terminals on the carrier
  int count_hi = 1;
  int start_slots = 0;          // last slot in which a strong terminal can start
  double spread_db = 0;         // strong levels drawn from the level down by this much
  bool explain = false;
  double sweep_step_hz = 0;     // sidelobe ratio at each offset step, 0 for the worst only
  Domain domain = Domain::kFixed;
  double float_scale = 0;       // rule units per float statistic
  bool ratios = false;          // CUW over Cpre statistic of the word ends
};

// Quantized levels of one carrier with its AGC running, generated as far as they are read
class Stream {
 public:
  Stream(const ChannelConfig& cc, uint16_t gain) : channel_(cc) {
    agc_.restart(gain, kAgcTarget, false);
  }

  void add(const Terminal& t) { channel_.add(t); }

  const std::vector<Cint>& upto(size_t count) {
    if (v_.size() >= count) return v_;
    const std::vector<Iq> x = channel_.next(count - v_.size());
    for (const Iq& s : x) {
      int ui = 0;
      int uq = 0;
      gains_.push_back(agc_.gain());
      agc_.take(s, ui, uq);
      v_.push_back(Cint{level_value(ui), level_value(uq)});
    }
    return v_;
  }

  uint16_t gain() const { return agc_.gain(); }

  // Gain that quantized each sample
  const std::vector<uint16_t>& gains() const { return gains_; }

 private:
  Channel channel_;
  Agc agc_;
  std::vector<Cint> v_;
  std::vector<uint16_t> gains_;
};

ChannelConfig channel_config(const StrongOptions& opt, uint64_t seed) {
  ChannelConfig cc;
  cc.noise_rms = kNoiseRms;
  cc.nw = opt.nw;
  cc.chip_rate = opt.chip_rate;
  cc.gold_code = opt.gold_code;
  cc.seed = seed;
  return cc;
}

// Median of a job's statistics
double median_stat(const StatGrid& grid) {
  std::vector<uint32_t> all;
  all.reserve(size_t(kNumHyps) * kNumSigs);
  for (const auto& row : grid) all.insert(all.end(), row.begin(), row.end());
  std::nth_element(all.begin(), all.begin() + all.size() / 2, all.end());
  return double(all[all.size() / 2]);
}

// Estimates of a noise-only carrier after the warm-up, one per search job. With float_scale
// the statistics are floating point, and the first job sets the scale to kFloatUnit per mean.
std::vector<uint32_t> noise_estimates(const StrongOptions& opt, const StudyCarrier& carrier,
                                      const Codes& codes, uint16_t gain, double* floor,
                                      double* float_scale = nullptr) {
  Stream stream(channel_config(opt, mix(opt.seed, 7, 0)), gain);
  Channel channel(channel_config(opt, mix(opt.seed, 7, 0)));
  std::vector<Cdouble> raw;
  NoiseEstimator est;
  est.restart();
  const NoiseParams params = noise_params();
  std::vector<uint32_t> out;
  for (int j = 0; j < kWarmSlots + kEstimateSlots; ++j) {
    const size_t first = size_t(2 * carrier.slot_chip(j));
    const size_t need = first + 2 * size_t(opt.nw) + 256;
    StatGrid grid;
    if (float_scale) {
      const std::vector<Cdouble> more = channel.next_float(need - raw.size());
      raw.insert(raw.end(), more.begin(), more.end());
      const StatGridFloat f = search_stats_float(raw, first, opt.nw, opt.m, codes);
      if (j == 0) *float_scale = unit_scale(f);
      grid = grid_units(f, *float_scale);
    } else {
      grid = search_stats(stream.upto(need), first, opt.nw, opt.m, codes);
    }
    if (floor && j >= kWarmSlots) *floor += median_stat(grid) / double(est.noise()) / kEstimateSlots;
    est.update(grid, params);
    if (j >= kWarmSlots) out.push_back(est.noise());
  }
  return out;
}

// Load an estimate into the estimator through a job of equal statistics (update case 1)
void prime(NoiseEstimator& est, uint32_t noise) {
  est.restart();
  StatGrid grid(kNumHyps);
  for (auto& row : grid) row.fill(noise);
  est.update(grid, noise_params());
}

// One placed preamble
struct Placed {
  bool present = false;
  int sig = 0;
  int slot = 0;   // slot of its first word
  double at = 0;  // half-chips from the slot start, fraction included
  Terminal terminal;
};

// Statistics of a false context's cell in one sample domain, as shares of a terminal's peak
struct CellShares {
  double search = 0;  // search statistic in the slot that created the context
  double cpre = 0;    // largest Cpre statistic of its words
  double cuw = 0;     // CUW statistic of its final word
  double level() const { return std::max(search, cpre); }
};

// Why a false report's context was not ended, measured on the same trial in five domains:
// the quantized samples of the block, the same samples unquantized, the terminals without
// noise, each terminal alone without noise, and all of them without noise at 0 Hz
struct Explanation {
  CellShares fixed;
  CellShares noisy;
  CellShares clean;
  CellShares single;   // largest over the terminals alone
  int single_from = -1;
  std::vector<double> alone;  // level of each terminal alone
  CellShares zero_hz;
};

// A PTI or MDP report that belongs to no terminal
struct FalseReport {
  Ended end;
  int sig_xor = -1;
  double offset = 0;
  double ratio = std::nan("");
  double ref_db = std::nan("");
  double ref_hz = 0;
  bool explained = false;
  bool held = false;   // at a later terminal's signature and position, created before it
  Explanation why;
  std::string terminals;
};

// CUW over Cpre statistic of the word ends at a terminal's own cell (signature and within 2
// half-chips) and elsewhere, by the terminal's word that the context's word mostly holds, and of
// the ordinary words those whose CUW statistic passes Th_CUW
struct WordRatios {
  std::vector<double> own_word;
  std::vector<double> own_word_pass;
  std::vector<double> own_cuw;
  std::vector<double> other_word;
  std::vector<double> other_word_pass;

  void merge(const WordRatios& o) {
    for (auto pair : {std::make_pair(&own_word, &o.own_word),
                      std::make_pair(&own_word_pass, &o.own_word_pass),
                      std::make_pair(&own_cuw, &o.own_cuw),
                      std::make_pair(&other_word, &o.other_word),
                      std::make_pair(&other_word_pass, &o.other_word_pass)}) {
      pair.first->insert(pair.first->end(), pair.second->begin(), pair.second->end());
    }
  }
};

struct VariantResult {
  std::vector<int> strong_own;
  int weak_own = 0;
  std::vector<FalseReport> falses;
  uint64_t guarded = 0;
  uint64_t context_words = 0;
  uint64_t candidates = 0;
  uint64_t nearfar_rejects = 0;
  uint64_t turned = 0;
  int peak_live = 0;
  int peak_false_live = 0;
  uint64_t false_live_sum = 0;
  uint64_t jobs = 0;
  double floor_sum = 0;   // median statistic over the estimate, jobs within a preamble
  double floor_max = 0;
  uint64_t floor_jobs = 0;
  WordRatios ratios;
};

bool owns(const Placed& t, int sig, int h, int slot, int r) {
  return t.present && sig == t.sig && std::fabs(double(h) - t.at) <= kOwnWindow &&
         slot >= t.slot && slot < t.slot + r;
}

bool owns(const Placed& t, const Ended& e, int r) { return owns(t, e.sig, e.h, e.slot, r); }

std::string describe(const Placed& p) {
  char buf[96];
  std::snprintf(buf, sizeof(buf), "[sig %d, slot %d, h %.1f, %.1f dB, %+.0f Hz]", p.sig, p.slot,
                p.at, p.terminal.ec_n0_db, p.terminal.freq_hz);
  return buf;
}

std::string variant_name(const Setting& s) {
  std::string name = "nf " + std::to_string(s.nearfar);
  if (s.guard.enabled) name += " " + s.guard.name();
  return name;
}

// Peak of a terminal and the shares of a cell, from a statistic source in one domain
template <class Hyp>
double peak_of(const Placed& ref, Hyp&& hyp) {
  double peak = 0;
  const int centre = int(std::floor(ref.at));
  for (int h = std::max(0, centre - 1); h <= std::min(kNumHyps - 1, centre + 2); ++h) {
    peak = std::max(peak, hyp(ref.slot, h, ref.sig));
  }
  return peak;
}

// A peak of 0 takes the terminal's peak in the same domain
template <class Hyp, class Word>
CellShares cell_shares(const Placed& ref, const Ended& e,
                       Hyp&& hyp, Word&& word, double peak = 0) {
  if (peak <= 0) peak = peak_of(ref, hyp);
  CellShares c;
  if (peak <= 0) return c;
  c.search = hyp(e.slot, e.h, e.sig) / peak;
  for (int j = e.slot + 1; j <= e.end_slot; ++j) {
    double cpre = 0;
    double cuw = 0;
    word(j, e.h, e.sig, cpre, cuw);
    if (j < e.end_slot || e.ending == Ending::kMdp) c.cpre = std::max(c.cpre, cpre / peak);
    if (j == e.end_slot) c.cuw = cuw / peak;
  }
  return c;
}

Explanation explain(const StrongOptions& opt, const StudyCarrier& carrier, const Codes& codes,
                    const std::vector<Placed>& terminals, const Placed& ref, const Ended& e,
                    const std::vector<Cint>& v, uint64_t seed) {
  const size_t count = v.size();
  auto first = [&](int slot) { return size_t(2 * carrier.slot_chip(slot)); };
  auto fixed_hyp = [&](int slot, int h, int sig) {
    return double(search_stats_hyp(v, first(slot), h, opt.nw, opt.m, codes)[size_t(sig)]);
  };
  auto fixed_word = [&](int slot, int h, int sig, double& cpre, double& cuw) {
    const WordStats w = word_stats(v, first(slot), h, sig, opt.nw, opt.m, codes);
    cpre = double(w.cpre());
    cuw = double(w.cuw());
  };
  auto shares_of = [&](const std::vector<Cdouble>& x, double peak) {
    auto hyp = [&](int slot, int h, int sig) {
      return search_stats_hyp_float(x, first(slot), h, opt.nw, opt.m, codes)[size_t(sig)];
    };
    auto word = [&](int slot, int h, int sig, double& cpre, double& cuw) {
      const WordStatsFloat w = word_stats_float(x, first(slot), h, sig, opt.nw, opt.m, codes);
      cpre = std::max({w.t_early, w.t_ontime, w.t_late});
      cuw = std::max({w.u_early, w.u_ontime, w.u_late});
    };
    return cell_shares(ref, e, hyp, word, peak);
  };
  auto peak_in = [&](const std::vector<Cdouble>& x) {
    return peak_of(ref, [&](int slot, int h, int sig) {
      return search_stats_hyp_float(x, first(slot), h, opt.nw, opt.m, codes)[size_t(sig)];
    });
  };
  auto samples = [&](bool noise, int only, bool zero_hz) {
    ChannelConfig cc = channel_config(opt, seed);
    cc.noise = noise;
    Channel ch(cc);
    for (size_t k = 0; k < terminals.size(); ++k) {
      if (only >= 0 && int(k) != only) continue;
      Terminal t = terminals[k].terminal;
      if (zero_hz) t.freq_hz = 0;
      ch.add(t);
    }
    return ch.next_float(count);
  };

  Explanation x;
  x.fixed = cell_shares(ref, e, fixed_hyp, fixed_word);
  x.noisy = shares_of(samples(true, -1, false), 0);
  const std::vector<Cdouble> clean = samples(false, -1, false);
  const double peak = peak_in(clean);
  x.clean = shares_of(clean, peak);
  x.zero_hz = shares_of(samples(false, -1, true), 0);
  for (size_t k = 0; k < terminals.size(); ++k) {
    const CellShares s = shares_of(samples(false, int(k), false), peak);
    x.alone.push_back(s.level());
    if (x.single_from < 0 || s.level() > x.single.level()) {
      x.single = s;
      x.single_from = int(k);
    }
  }
  return x;
}

// One carrier with its strong terminals, and a weak one when asked, under every variant
std::vector<VariantResult> run_trial(const StrongOptions& opt, const StudyCarrier& carrier,
                                     const Codes& codes, const std::vector<Setting>& variants,
                                     uint16_t gain, uint32_t noise, double level, uint64_t seed) {
  std::mt19937_64 pick(seed ^ 0x3c3c3c3c3c3c3c3cull);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  Stream stream(channel_config(opt, seed), gain);
  ChannelConfig raw_config = channel_config(opt, seed);
  raw_config.noise = opt.domain != Domain::kClean;
  Channel raw_channel(raw_config);
  std::vector<Cdouble> raw;
  const bool fixed = opt.domain == Domain::kFixed;
  std::vector<Placed> strong;
  Placed weak;
  std::vector<int> used;

  // Draw only what the options vary, so that a run of one terminal keeps its trials
  auto place = [&](Placed& p, double db, bool is_strong) {
    Terminal t;
    do {
      t.sig = int(pick() % kNumSigs);
    } while (std::find(used.begin(), used.end(), t.sig) != used.end());
    used.push_back(t.sig);
    p.present = true;
    p.sig = t.sig;
    const int lo = is_strong ? opt.delay_lo : 0;
    const int span = is_strong ? opt.delay_hi - opt.delay_lo + 1 : kNumHyps - 1;
    p.at = double(lo + int(pick() % uint64_t(span))) + unit(pick);
    if (is_strong && opt.start_slots > 0) p.slot = int(pick() % uint64_t(opt.start_slots + 1));
    t.start_half = double(2 * carrier.slot_chip(p.slot)) + p.at;
    const double u = 2.0 * unit(pick) - 1.0;
    t.freq_hz = std::copysign(opt.min_offset_hz + std::fabs(u) * (opt.max_offset_hz -
                                                                  opt.min_offset_hz), u);
    t.phase = 2.0 * kPi * unit(pick);
    t.ec_n0_db = is_strong && opt.spread_db > 0 ? db - opt.spread_db * unit(pick) : db;
    t.words = opt.r;
    t.cuw = true;
    p.terminal = t;
    stream.add(t);
    raw_channel.add(t);
  };
  if (!std::isnan(level)) {
    int count = opt.count_lo;
    if (opt.count_hi > opt.count_lo) count += int(pick() % uint64_t(opt.count_hi - opt.count_lo + 1));
    strong.resize(size_t(count));
    for (Placed& p : strong) place(p, level, true);
  }
  if (opt.weak) {
    if (strong.empty()) used.clear();
    place(weak, opt.weak_db, false);
  }

  std::vector<Acquisition> acq;
  for (const Setting& s : variants) acq.emplace_back(carrier, s, noise);
  std::vector<VariantResult> out(variants.size());
  std::vector<std::vector<WordEnd>> logs(variants.size());
  if (opt.ratios) {
    for (size_t i = 0; i < acq.size(); ++i) acq[i].word_log = &logs[i];
  }
  NoiseEstimator est;
  prime(est, noise);
  const NoiseParams params = noise_params();
  const int last_search = opt.r + 1 + opt.start_slots;

  auto own = [&](int sig, int h, int slot) {
    for (const Placed& p : strong) {
      if (owns(p, sig, h, slot, opt.r)) return true;
    }
    return owns(weak, sig, h, slot, opt.r);
  };

  for (int j = 0; j <= last_search + opt.r + 1; ++j) {
    const uint32_t n = est.noise();
    for (Acquisition& a : acq) a.set_noise(n);
    const size_t first = size_t(2 * carrier.slot_chip(j));
    const size_t need = first + 2 * size_t(opt.nw) + 256;
    const std::vector<Cint>& v = stream.upto(need);

    // Scale float samples by the AGC of the quantized stream, so that a strong terminal lowers
    // the noise against the estimate as it does in the block
    if (!fixed && raw.size() < need) {
      const std::vector<Cdouble> more = raw_channel.next_float(need - raw.size());
      const std::vector<uint16_t>& g = stream.gains();
      for (size_t k = 0; k < more.size(); ++k) {
        raw.push_back(more[k] * (double(g[raw.size()]) / double(gain)));
      }
    }

    // Word ends on this slot's data, shared by every variant
    std::map<int, WordStats> cache;
    auto stats = [&](int h, int sig) -> const WordStats& {
      auto it = cache.find(h * kNumSigs + sig);
      if (it != cache.end()) return it->second;
      const WordStats w =
          fixed ? word_stats(v, first, h, sig, opt.nw, opt.m, codes)
                : scale_word(word_stats_float(raw, first, h, sig, opt.nw, opt.m, codes),
                             opt.float_scale);
      return cache.emplace(h * kNumSigs + sig, w).first->second;
    };
    for (Acquisition& a : acq) a.words(j, stats);

    // Drop the job when asked, which leaves the estimate and no Tprev
    if (j == opt.drop_job) {
      for (Acquisition& a : acq) a.drop_job();
      continue;
    }

    // Search job with the thresholds in force at its start
    if (j <= last_search) {
      const StatGrid grid =
          fixed ? search_stats(v, first, opt.nw, opt.m, codes)
                : grid_units(search_stats_float(raw, first, opt.nw, opt.m, codes),
                             opt.float_scale);
      const std::vector<Peak> peaks = peak_list(grid, 0, kNumHyps - 1, kSidelobe);
      const uint32_t tjob = job_max(grid);
      bool within = false;
      for (const Placed& p : strong) within = within || (j >= p.slot && j <= p.slot + opt.r);
      if (within && n > 0) {
        const double ratio = median_stat(grid) / double(n);
        for (VariantResult& r : out) {
          r.floor_sum += ratio;
          r.floor_max = std::max(r.floor_max, ratio);
          ++r.floor_jobs;
        }
      }

      // Keep the noise-alone estimate without noise, where the statistics would pull it down
      const bool quiet = opt.domain != Domain::kClean && est.update(grid, params);
      auto owned = [&](const Context& c) { return own(c.sig, c.h, int(c.slot)); };
      for (size_t i = 0; i < acq.size(); ++i) {
        acq[i].search(j, peaks, tjob, !quiet);
        out[i].candidates += acq[i].candidates.size();
        acq[i].candidates.clear();
        out[i].peak_live = std::max(out[i].peak_live, acq[i].live());
        const int false_live = acq[i].live_except(owned);
        out[i].peak_false_live = std::max(out[i].peak_false_live, false_live);
        out[i].false_live_sum += uint64_t(false_live);
        ++out[i].jobs;
      }
      continue;
    }
    bool idle = true;
    for (const Acquisition& a : acq) idle = idle && a.live() == 0;
    if (idle) break;
  }

  // Sort the word ends by the terminal word that each mostly holds
  for (size_t i = 0; i < acq.size(); ++i) {
    for (const WordEnd& x : logs[i]) {
      for (const Placed& p : strong) {
        const double d = 2.0 * double(opt.nw) * double(x.slot - p.slot) + double(x.h) - p.at;
        const long q = std::lround(d / (2.0 * double(opt.nw)));
        if (q < 0 || q > opt.r) continue;
        const bool own = x.sig == p.sig && std::fabs(double(x.h) - p.at) <= kOwnWindow;
        const bool pass = x.cuw > x.th_cuw;
        const double ratio = double(x.cuw) / double(std::max<uint32_t>(1, x.cpre));
        WordRatios& w = out[i].ratios;
        if (own && q == opt.r) {
          w.own_cuw.push_back(ratio);
        } else if (q < opt.r) {
          (own ? w.own_word : w.other_word).push_back(ratio);
          if (pass) (own ? w.own_word_pass : w.other_word_pass).push_back(ratio);
        }
        break;
      }
    }
  }

  // Sort the endings into the terminals' own reports and false reports
  for (size_t i = 0; i < acq.size(); ++i) {
    VariantResult& res = out[i];
    res.guarded = acq[i].guarded;
    res.context_words = acq[i].context_words;
    res.nearfar_rejects = acq[i].nearfar_rejects;
    res.turned = acq[i].turned_endings;
    res.strong_own.assign(strong.size(), 0);
    std::vector<uint32_t> strong_level(strong.size(), 0);
    for (const Ended& e : acq[i].ends) {
      for (size_t k = 0; k < strong.size(); ++k) {
        if (owns(strong[k], e, opt.r) && res.strong_own[k]++ == 0) strong_level[k] = e.level;
      }
    }
    for (const Ended& e : acq[i].ends) {
      bool mine = false;
      for (const Placed& p : strong) mine = mine || owns(p, e, opt.r);
      if (mine) continue;
      if (owns(weak, e, opt.r)) {
        ++res.weak_own;
        continue;
      }

      // Compare with the strongest terminal whose preamble overlaps the context's life
      FalseReport f;
      f.end = e;
      int ref = -1;
      for (size_t k = 0; k < strong.size(); ++k) {
        const bool overlaps =
            strong[k].slot <= e.end_slot && strong[k].slot + opt.r >= e.slot;
        if (!overlaps) continue;
        if (ref < 0 || strong_level[k] > strong_level[size_t(ref)] ||
            (strong_level[k] == strong_level[size_t(ref)] &&
             strong[k].terminal.ec_n0_db > strong[size_t(ref)].terminal.ec_n0_db)) {
          ref = int(k);
        }
      }
      if (ref >= 0) {
        const Placed& p = strong[size_t(ref)];
        f.sig_xor = e.sig ^ p.sig;
        f.offset = double(e.h) - p.at;
        if (strong_level[size_t(ref)]) f.ratio = double(e.level) / double(strong_level[size_t(ref)]);
        f.ref_db = p.terminal.ec_n0_db;
        f.ref_hz = p.terminal.freq_hz;
        if (opt.explain && fixed && i == 0) {
          f.why = explain(opt, carrier, codes, strong, p, e, stream.upto(0), seed);
          f.explained = true;
        }
      } else {
        f.offset = double(e.h);
      }
      for (const Placed& p : strong) {
        f.terminals += describe(p) + " ";
        f.held = f.held || (p.sig == e.sig && std::fabs(double(e.h) - p.at) <= kOwnWindow &&
                            e.slot < p.slot);
      }
      res.falses.push_back(f);
    }
  }
  return out;
}

// First domain in which a false context's level passes the near-far scale of its terminal
std::string cause(const Explanation& x, double scale) {
  if (x.single.level() > scale) return "one terminal";
  if (x.clean.level() > scale) return "several terminals";
  if (x.noisy.level() > scale) return "noise";
  if (x.fixed.level() > scale) return "quantization";
  return "below the scale";
}

std::string explanation_text(const FalseReport& f) {
  auto one = [](const char* name, const CellShares& c) {
    char buf[96];
    std::snprintf(buf, sizeof(buf), "%s %.4f/%.4f/%.4f", name, c.search, c.cpre, c.cuw);
    return std::string(buf);
  };
  const Explanation& x = f.why;
  std::string alone;
  for (double a : x.alone) {
    char buf[16];
    std::snprintf(buf, sizeof(buf), " %.4f", a);
    alone += buf;
  }
  return "search/Cpre/CUW of the terminal's peak: " + one("fixed", x.fixed) + ", " +
         one("float", x.noisy) + ", " + one("clean", x.clean) + ", " +
         one(("alone #" + std::to_string(x.single_from)).c_str(), x.single) + ", " +
         one("clean 0 Hz", x.zero_hz) + "; level of each terminal alone" + alone;
}

// Figures of one level and variant over its trials
struct Totals {
  uint64_t trials = 0;
  uint64_t terminals = 0;
  uint64_t strong_missed = 0;
  uint64_t strong_twice = 0;
  uint64_t weak_missed = 0;
  uint64_t falses = 0;
  uint64_t false_trials = 0;
  double false_squares = 0;
  uint64_t same_sig = 0;
  uint64_t pti = 0;
  uint64_t guarded = 0;
  uint64_t context_words = 0;
  uint64_t candidates = 0;
  uint64_t live_sum = 0;
  int live_max = 0;
  uint64_t false_live_peak_sum = 0;
  int false_live_max = 0;
  uint64_t false_live_sum = 0;
  uint64_t jobs = 0;
  uint64_t nearfar_rejects = 0;
  uint64_t turned = 0;
  uint64_t offsets[kOffsetBins + 1] = {};
  std::vector<double> ratios;
  std::map<std::pair<int, int>, uint64_t> relations;
  std::vector<std::pair<uint64_t, std::string>> examples;
  std::map<std::string, uint64_t> causes;
  std::vector<double> clean_shares;   // noise-free level over the level with noise
  uint64_t raised_by_offset = 0;
  uint64_t held = 0;
  double floor_sum = 0;
  double floor_max = 0;
  uint64_t floor_jobs = 0;
  double scale = 0;    // NEARFAR/4096 of the variant
  bool multi = false;
  WordRatios word_ratios;

  void add(const VariantResult& v, bool strong, bool weak, bool keep, uint64_t trial) {
    ++trials;
    terminals += v.strong_own.size();
    floor_sum += v.floor_sum;
    floor_max = std::max(floor_max, v.floor_max);
    floor_jobs += v.floor_jobs;
    word_ratios.merge(v.ratios);
    for (int n : v.strong_own) {
      if (strong && n == 0) ++strong_missed;
      if (n > 1) ++strong_twice;
    }
    if (weak && v.weak_own == 0) ++weak_missed;
    const uint64_t n = v.falses.size();
    falses += n;
    false_trials += n ? 1 : 0;
    false_squares += double(n) * double(n);
    guarded += v.guarded;
    context_words += v.context_words;
    candidates += v.candidates;
    live_sum += uint64_t(v.peak_live);
    live_max = std::max(live_max, v.peak_live);
    false_live_peak_sum += uint64_t(v.peak_false_live);
    false_live_max = std::max(false_live_max, v.peak_false_live);
    false_live_sum += v.false_live_sum;
    jobs += v.jobs;
    nearfar_rejects += v.nearfar_rejects;
    turned += v.turned;
    for (const FalseReport& f : v.falses) {
      if (f.sig_xor == 0) ++same_sig;
      if (f.end.ending == Ending::kPti) ++pti;
      const double off = std::fabs(f.offset);
      int bin = 0;
      while (bin < kOffsetBins && off > kOffsetEdges[bin]) ++bin;
      ++offsets[bin];
      if (!std::isnan(f.ratio)) ratios.push_back(f.ratio);
      if (f.explained) ++causes[cause(f.why, scale)];
      if (f.held) ++held;
      if (f.explained && !f.held && f.why.fixed.level() > 0) {
        clean_shares.push_back(f.why.clean.level() / f.why.fixed.level());
      }
      if (f.explained && f.why.zero_hz.level() <= scale && f.why.clean.level() > scale) ++raised_by_offset;
      ++relations[{f.sig_xor, int(std::lround(f.offset))}];
      if (keep) {
        char buf[256];
        std::snprintf(buf, sizeof(buf),
                      "trial %llu: sig %d (xor %d) at h %d, offset %+.1f half-chips, %s, PW %d, "
                      "MD %d, created in slot %d, level %s of the terminal's",
                      (unsigned long long)trial, f.end.sig, f.sig_xor, f.end.h, f.offset,
                      f.end.ending == Ending::kPti ? "PTI" : "MDP", f.end.pw, f.end.md,
                      f.end.slot,
                      std::isnan(f.ratio) ? "-" : std::to_string(f.ratio).substr(0, 6).c_str());
        std::string text = buf;
        char reach[160];
        std::snprintf(reach, sizeof(reach),
                      "\n      %d word ends, %d with no other live context within 192 half-chips, "
                      "smallest level over the near-far value in reach %s",
                      f.end.word_ends, f.end.alone,
                      std::isfinite(f.end.margin) ? std::to_string(f.end.margin).substr(0, 6).c_str()
                                                  : "-");
        text += reach;
        if (!f.terminals.empty() && multi) text += "\n      terminals " + f.terminals;
        if (f.explained) text += "\n      " + explanation_text(f);
        examples.push_back({trial, text});
      }
    }
  }

  void merge(const Totals& o) {
    trials += o.trials;
    terminals += o.terminals;
    strong_missed += o.strong_missed;
    strong_twice += o.strong_twice;
    weak_missed += o.weak_missed;
    falses += o.falses;
    false_trials += o.false_trials;
    false_squares += o.false_squares;
    same_sig += o.same_sig;
    pti += o.pti;
    guarded += o.guarded;
    context_words += o.context_words;
    candidates += o.candidates;
    live_sum += o.live_sum;
    live_max = std::max(live_max, o.live_max);
    false_live_peak_sum += o.false_live_peak_sum;
    false_live_max = std::max(false_live_max, o.false_live_max);
    false_live_sum += o.false_live_sum;
    jobs += o.jobs;
    nearfar_rejects += o.nearfar_rejects;
    turned += o.turned;
    for (int b = 0; b <= kOffsetBins; ++b) offsets[b] += o.offsets[b];
    ratios.insert(ratios.end(), o.ratios.begin(), o.ratios.end());
    for (const auto& kv : o.relations) relations[kv.first] += kv.second;
    for (const auto& kv : o.causes) causes[kv.first] += kv.second;
    clean_shares.insert(clean_shares.end(), o.clean_shares.begin(), o.clean_shares.end());
    raised_by_offset += o.raised_by_offset;
    held += o.held;
    floor_sum += o.floor_sum;
    floor_max = std::max(floor_max, o.floor_max);
    floor_jobs += o.floor_jobs;
    word_ratios.merge(o.word_ratios);
    examples.insert(examples.end(), o.examples.begin(), o.examples.end());
  }

  // Upper 99 % limit of the mean false reports a terminal, the larger of the normal limit of
  // the mean count and the Clopper-Pearson limit of the share of trials with one
  double upper() const {
    double low = 0;
    double high = 0;
    clopper_pearson(false_trials, trials, 0.99, low, high);
    const double mean = double(falses) / double(trials);
    const double var = false_squares / double(trials) - mean * mean;
    const double normal = mean + 2.576 * std::sqrt(std::max(0.0, var) / double(trials));
    return std::max(high, normal);
  }
};

std::string level_text(double level) {
  if (std::isnan(level)) return "none";
  char buf[32];
  std::snprintf(buf, sizeof(buf), "%.1f", level);
  return buf;
}

double quantile(std::vector<double> v, double q) {
  if (v.empty()) return std::nan("");
  std::sort(v.begin(), v.end());
  return v[std::min(v.size() - 1, size_t(q * double(v.size())))];
}

bool parse_levels(const std::string& text, std::vector<double>& levels) {
  levels.clear();
  size_t from = 0;
  while (from <= text.size()) {
    size_t to = text.find(',', from);
    if (to == std::string::npos) to = text.size();
    const std::string item = text.substr(from, to - from);
    if (item.empty()) return false;
    levels.push_back(item == "none" ? std::nan("") : std::atof(item.c_str()));
    from = to + 1;
  }
  return !levels.empty();
}

// NEARFAR values
bool parse_nearfar(const std::string& text, std::vector<uint16_t>& values) {
  values.clear();
  size_t from = 0;
  while (from <= text.size()) {
    size_t to = text.find(',', from);
    if (to == std::string::npos) to = text.size();
    const std::string item = text.substr(from, to - from);
    char* end = nullptr;
    const long v = std::strtol(item.c_str(), &end, 0);
    if (item.empty() || *end != 0 || v < 0 || v > kNearfarMax) return false;
    values.push_back(uint16_t(v));
    from = to + 1;
  }
  return !values.empty();
}

// Largest noise-free sidelobe of one combination over a terminal's own peak
struct Sidelobe {
  int nw = 0;
  int m = 0;
  double rate = 0;
  double ratio = 0;        // share of the peak
  double offset_hz = 0;
  double fraction = 0;
  int slot = 0;
  int sig_xor = 0;
  int distance = 0;        // half-chips from the peak cell
  double peak_loss_db = 0; // peak at that offset against zero offset

  double units() const { return ratio * double(1 << kNearfarShift); }
  int recommended() const { return int(std::ceil(2.0 * units())); }
  bool protected_by_field() const { return recommended() <= kNearfarMax; }
};

constexpr double kProfileStepHz = 250.0;
const double kProfileFractions[] = {0.0, 0.25, 0.5, 0.75};

// Search the first word, a middle word, the last word and the CUW slot of a noise-free
// terminal at every signature, timing fraction and offset magnitude up to the limit. A
// sidelobe is any cell within 192 half-chips of the peak cell but the terminal's own
// signature within 2 half-chips. The CUW slot is compared with the peak of the word before.
Sidelobe sidelobe_profile(int nw, int m, int r, double rate, double max_offset_hz,
                          uint16_t gold_code, double step_hz = kProfileStepHz,
                          std::vector<Sidelobe>* each = nullptr) {
  const Codes codes = make_codes(gold_code);
  const int slots[] = {0, 1, r - 1, r};
  constexpr int kLead = kNumHyps;
  Sidelobe worst;
  worst.nw = nw;
  worst.m = m;
  worst.rate = rate;
  double peak_zero = 0;
  const int steps = int(std::floor(max_offset_hz / step_hz + 1e-9));
  for (int step = 0; step <= steps; ++step) {
    const double hz = step * step_hz;
    Sidelobe here = worst;
    here.ratio = 0;
    double peak_sum = 0;
    int peak_count = 0;
    for (double fraction : kProfileFractions) {
      for (int sig = 0; sig < kNumSigs; ++sig) {
        ChannelConfig cc;
        cc.noise = false;
        cc.nw = nw;
        cc.chip_rate = rate;
        cc.gold_code = gold_code;
        Channel ch(cc);
        Terminal t;
        t.sig = sig;
        t.start_half = double(2 * kBaseChip + kLead) + fraction;
        t.freq_hz = hz;
        t.ec_n0_db = 0;
        t.words = r;
        t.cuw = true;
        ch.add(t);
        const std::vector<Cdouble> raw =
            ch.next_float(size_t(2 * kBaseChip + 2 * (r + 2) * nw + 2 * kLead + 512));
        double last_peak = 0;
        for (int slot : slots) {
          // Cells at x = -192 to 191 half-chips from the terminal's first chip
          const size_t first = size_t(2 * kBaseChip + 2 * slot * nw);
          const StatGridFloat before = search_stats_float(raw, first, nw, m, codes);
          const StatGridFloat after = search_stats_float(raw, first + kLead, nw, m, codes);
          auto cell = [&](int x, int s) { return x < 0 ? before[x + kLead][s] : after[x][s]; };
          int x_peak = 0;
          for (int x = -2; x <= 3; ++x) {
            if (cell(x, sig) > cell(x_peak, sig)) x_peak = x;
          }
          const double peak = cell(x_peak, sig);
          if (slot < r) {
            last_peak = peak;
            peak_sum += peak;
            ++peak_count;
          }
          const double reference = slot < r ? peak : last_peak;
          for (int x = -kLead; x < kNumHyps; ++x) {
            if (std::abs(x - x_peak) > int(kNearFarSpan)) continue;
            for (int s = 0; s < kNumSigs; ++s) {
              if (s == sig && std::abs(x - x_peak) <= 2) continue;
              const double ratio = cell(x, s) / reference;
              if (ratio <= here.ratio) continue;
              here.ratio = ratio;
              here.offset_hz = hz;
              here.fraction = fraction;
              here.slot = slot;
              here.sig_xor = s ^ sig;
              here.distance = x - x_peak;
            }
          }
        }
      }
    }
    const double mean_peak = peak_sum / peak_count;
    if (step == 0) peak_zero = mean_peak;
    here.offset_hz = hz;
    here.peak_loss_db = 10.0 * std::log10(peak_zero / mean_peak);
    if (each) each->push_back(here);
    if (here.ratio > worst.ratio) worst = here;
  }
  return worst;
}

void print_sidelobe_header() {
  std::printf("%-5s %-4s %-5s %9s %8s %9s %8s %5s %4s %6s %8s %5s  %s\n", "N_W", "M", "Mcps",
              "ratio", "2^-12", "offset", "loss dB", "frac", "slot", "xor/d", "NEARFAR", "fits",
              "");
}

void print_sidelobe(const Sidelobe& w) {
  char where[32];
  std::snprintf(where, sizeof(where), "%d/%+d", w.sig_xor, w.distance);
  std::printf("%-5d %-4d %-5.2f %9.5f %8.1f %7.0f Hz %8.2f %5.2f %4d %6s %8d %5s\n", w.nw, w.m,
              w.rate / 1e6, w.ratio, w.units(), w.offset_hz, w.peak_loss_db, w.fraction, w.slot,
              where, w.recommended(), w.protected_by_field() ? "yes" : "no");
  std::fflush(stdout);
}

// Profile of every combination of N_W, M (L at least 2) and chip rate
void print_sidelobe_table(const StrongOptions& opt) {
  struct Combo {
    int nw;
    int m;
    double rate;
  };
  std::vector<Combo> combos;
  for (int nw : {1024, 2048, 4096}) {
    for (int m : {128, 256, 512}) {
      if (nw / m < 2) continue;
      for (double rate : {1.28e6, 2.56e6, 5.12e6}) combos.push_back(Combo{nw, m, rate});
    }
  }
  std::printf("strong: sidelobe profile, %zu combinations, offsets 0 to %.0f Hz in steps of %.0f "
              "Hz (the sign does not change a float statistic), timing fractions 0 to 0.75, R %d, "
              "gateway code %u, %u threads\n",
              combos.size(), opt.max_offset_hz, kProfileStepHz, opt.r, opt.gold_code,
              opt.threads);
  std::vector<Sidelobe> rows(combos.size());
  std::atomic<size_t> next{0};
  std::mutex lock;
  std::vector<std::thread> pool;
  const auto t0 = std::chrono::steady_clock::now();
  for (unsigned w = 0; w < opt.threads; ++w) {
    pool.emplace_back([&]() {
      for (size_t k = next++; k < combos.size(); k = next++) {
        rows[k] = sidelobe_profile(combos[k].nw, combos[k].m, opt.r, combos[k].rate,
                                   opt.max_offset_hz, opt.gold_code);
        std::lock_guard<std::mutex> g(lock);
        std::printf("strong: N_W %d, M %d, %.2f Mcps done, %.0f s\n", combos[k].nw,
                    combos[k].m, combos[k].rate / 1e6, seconds_since(t0));
        std::fflush(stdout);
      }
    });
  }
  for (std::thread& th : pool) th.join();
  std::printf("\nLargest sidelobe within 192 half-chips, worst over the offset, as a share of the "
              "peak and in units of 2^-12, recommended NEARFAR twice that, rounded up\n");
  print_sidelobe_header();
  for (const Sidelobe& w : rows) print_sidelobe(w);
}

}  // namespace

int run_strong_study(int argc, char** argv) {
  StrongOptions opt;
  EndingGuard guard;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    auto value = [&]() { return std::string(i + 1 < argc ? argv[++i] : ""); };
    if (a == "--strong") {
      continue;
    } else if (a == "--nw" && i + 1 < argc) {
      opt.nw = std::atoi(value().c_str());
    } else if (a == "--m" && i + 1 < argc) {
      opt.m = std::atoi(value().c_str());
    } else if (a == "--r" && i + 1 < argc) {
      opt.r = std::atoi(value().c_str());
    } else if (a == "--levels" && i + 1 < argc && parse_levels(argv[i + 1], opt.levels)) {
      ++i;
    } else if (a == "--trials" && i + 1 < argc) {
      opt.trials = std::atoi(value().c_str());
    } else if (a == "--threads" && i + 1 < argc) {
      opt.threads = unsigned(std::max(1, std::atoi(value().c_str())));
    } else if (a == "--seed" && i + 1 < argc) {
      opt.seed = std::strtoull(value().c_str(), nullptr, 0);
    } else if (a == "--max-offset" && i + 1 < argc) {
      opt.max_offset_hz = std::atof(value().c_str());
    } else if (a == "--min-offset" && i + 1 < argc) {
      opt.min_offset_hz = std::atof(value().c_str());
    } else if (a == "--weak" && i + 1 < argc) {
      opt.weak = true;
      opt.weak_db = std::atof(value().c_str());
    } else if (a == "--gold" && i + 1 < argc) {
      opt.gold_code = uint16_t(std::strtoul(value().c_str(), nullptr, 0));
    } else if (a == "--sidelobes") {
      opt.sidelobes = true;
    } else if (a == "--sidelobe-table") {
      opt.sidelobe_table = true;
    } else if (a == "--rate" && i + 1 < argc) {
      opt.chip_rate = std::atof(value().c_str()) * 1e6;
    } else if (a == "--nearfar" && i + 1 < argc &&
               parse_nearfar(argv[i + 1], opt.nearfar)) {
      ++i;
    } else if (a == "--xi-cpre" && i + 1 < argc) {
      opt.thresholds.xi_cpre = uint8_t(std::strtoul(value().c_str(), nullptr, 0));
    } else if (a == "--xi-ver" && i + 1 < argc) {
      opt.thresholds.xi_ver = uint8_t(std::strtoul(value().c_str(), nullptr, 0));
    } else if (a == "--xi-cuw" && i + 1 < argc) {
      opt.thresholds.xi_cuw = uint8_t(std::strtoul(value().c_str(), nullptr, 0));
    } else if (a == "--nmd" && i + 1 < argc) {
      opt.thresholds.nmd = std::atoi(value().c_str());
    } else if (a == "--delay" && i + 2 < argc) {
      opt.delay_lo = 2 * std::atoi(value().c_str());
      opt.delay_hi = 2 * std::atoi(value().c_str());
    } else if (a == "--drop-job" && i + 1 < argc) {
      opt.drop_job = std::atoi(value().c_str());
    } else if (a == "--examples" && i + 1 < argc) {
      opt.examples = std::atoi(value().c_str());
    } else if (a == "--terminals" && i + 2 < argc) {
      opt.count_lo = std::atoi(value().c_str());
      opt.count_hi = std::atoi(value().c_str());
    } else if (a == "--start-slots" && i + 1 < argc) {
      opt.start_slots = std::atoi(value().c_str());
    } else if (a == "--spread" && i + 1 < argc) {
      opt.spread_db = std::atof(value().c_str());
    } else if (a == "--domain" && i + 1 < argc) {
      const std::string d = value();
      if (d == "float") {
        opt.domain = Domain::kFloat;
      } else if (d == "clean") {
        opt.domain = Domain::kClean;
      } else if (d != "fixed") {
        opt.trials = -1;
      }
    } else if (a == "--ratios") {
      opt.ratios = true;
    } else if (a == "--cuw-shift" && i + 1 < argc) {
      set_cuw_ratio_shift(std::atoi(argv[++i]));
    } else if (a == "--explain") {
      opt.explain = true;
    } else if (a == "--sweep-step" && i + 1 < argc) {
      opt.sweep_step_hz = std::atof(value().c_str());
    } else if (a == "--guard" && i + 1 < argc && parse_guard(argv[i + 1], guard)) {
      opt.guards.push_back(guard);
      ++i;
    } else {
      std::printf(
          "usage: nd_mc --strong [--nw N] [--m M] [--r R] [--levels DB,DB,...|none]\n"
          "             [--trials N] [--threads N] [--seed S] [--max-offset HZ]\n"
          "             [--min-offset HZ] [--weak DB]\n"
          "             [--gold CODE] [--examples N] [--sidelobes] [--sidelobe-table]\n"
          "             [--rate MCPS] [--nearfar N,N,...] [--delay LO HI]\n"
          "             [--drop-job SLOT] [--xi-cpre X] [--xi-ver X] [--xi-cuw X] [--nmd N]\n"
          "             [--guard RATIO/WINDOW/ENDINGS]...\n"
          "             [--terminals LO HI] [--start-slots N] [--spread DB] [--explain]\n"
          "             [--sweep-step HZ] [--domain fixed|float|clean] [--ratios]\n"
          "             [--cuw-shift N]\n");
      return 2;
    }
  }
  if (opt.sidelobe_table) {
    print_sidelobe_table(opt);
    return 0;
  }
  const bool legal_size = (opt.nw == 1024 || opt.nw == 2048 || opt.nw == 4096) &&
                          (opt.m == 128 || opt.m == 256 || opt.m == 512) && opt.m < opt.nw &&
                          opt.r >= 4 && opt.r <= 16;
  const bool legal_rate = opt.chip_rate == 1.28e6 || opt.chip_rate == 2.56e6 ||
                          opt.chip_rate == 5.12e6;
  const bool legal_offset = opt.min_offset_hz >= 0 && opt.max_offset_hz >= opt.min_offset_hz;
  const bool legal_delay = opt.delay_lo >= 0 && opt.delay_hi >= opt.delay_lo &&
                           opt.delay_hi < 2 * opt.nw - 2 * kWindowChips;
  const bool legal_nmd = opt.thresholds.nmd >= 0 && opt.thresholds.nmd < opt.r;
  const bool legal_multi = opt.count_lo >= 1 && opt.count_hi >= opt.count_lo &&
                           opt.count_hi + (opt.weak ? 1 : 0) <= kNumSigs &&
                           opt.start_slots >= 0 && opt.spread_db >= 0 && opt.sweep_step_hz >= 0;
  if (!legal_size || !legal_rate || !legal_delay || !legal_offset || !legal_nmd || !legal_multi ||
      opt.trials < (opt.sidelobes ? 0 : 1)) {
    std::printf("strong: FAIL, N_W %d, M %d, R %d or %d trials is not a legal study\n", opt.nw,
                opt.m, opt.r, opt.trials);
    return 2;
  }

  const auto t0 = std::chrono::steady_clock::now();
  const StudyCarrier carrier = {opt.nw, opt.m, opt.r, kBaseChip, kSidelobe, opt.chip_rate};
  const Codes codes = make_codes(opt.gold_code);
  std::vector<Setting> variants;
  for (size_t k = 0; k < opt.nearfar.size(); ++k) {
    Setting s = opt.thresholds;
    s.nearfar = opt.nearfar[k];
    variants.push_back(s);
  }
  for (const EndingGuard& g : opt.guards) {
    Setting s = variants.front();
    s.guard = g;
    variants.push_back(s);
  }
  const size_t nv = variants.size();
  const size_t nl = opt.levels.size();

  std::printf("strong: N_W %d, M %d, L %d, R %d, %.2f Mcps, gateway code %u, offsets of %.0f to "
              "%.0f Hz either way, noise %.0f LSB\n",
              opt.nw, opt.m, opt.nw / opt.m, opt.r, opt.chip_rate / 1e6, opt.gold_code,
              opt.min_offset_hz, opt.max_offset_hz, kNoiseRms);
  std::printf("strong: XI_CPRE 0x%02x, XI_VER 0x%02x, XI_CUW 0x%02x, N_MD %d, EXCLUSION 0x%02x, "
              "SIDELOBE 0x%02x, NOISE_SHIFT %d\n",
              opt.thresholds.xi_cpre, opt.thresholds.xi_ver, opt.thresholds.xi_cuw,
              opt.thresholds.nmd,
              kExclusion, kSidelobe, kNoiseShift);
  std::printf("strong: %d trials at each of %zu levels, %zu variants, %u threads, seed %llu%s\n",
              opt.trials, nl, nv, opt.threads, (unsigned long long)opt.seed,
              opt.weak ? "" : ", no weak terminal");
  std::printf("strong: terminal at %.1f to %.1f chips from the slot start%s\n",
              opt.delay_lo / 2.0, (opt.delay_hi + 1) / 2.0,
              opt.drop_job < 0 ? "" : (", search job of slot " + std::to_string(opt.drop_job) +
                                       " dropped").c_str());
  if (opt.weak) std::printf("strong: weak terminal at %.1f dB on another signature\n", opt.weak_db);
  if (cuw_ratio_shift() > 0) {
    std::printf("strong: study option, rule 1 takes %d times the CUW statistic against Cpre\n",
                1 << cuw_ratio_shift());
  }
  const bool multi = opt.count_hi > 1 || opt.start_slots > 0;
  if (multi) {
    std::printf("strong: %d to %d strong terminals on distinct signatures, each starting in slot 0 "
                "to %d, levels from the listed level down by %.1f dB\n",
                opt.count_lo, opt.count_hi, opt.start_slots, opt.spread_db);
  }
  if (opt.sidelobes) {
    print_sidelobe_header();
    if (opt.sweep_step_hz > 0) {
      std::vector<Sidelobe> each;
      const Sidelobe worst = sidelobe_profile(opt.nw, opt.m, opt.r, opt.chip_rate,
                                              opt.max_offset_hz, opt.gold_code,
                                              opt.sweep_step_hz, &each);
      for (const Sidelobe& w : each) print_sidelobe(w);
      std::printf("worst:\n");
      print_sidelobe(worst);
    } else {
      print_sidelobe(sidelobe_profile(opt.nw, opt.m, opt.r, opt.chip_rate, opt.max_offset_hz,
                                      opt.gold_code));
    }
  }
  if (opt.trials == 0) return 0;

  // Settle the AGC and the noise estimate on noise alone
  const uint16_t gain = settled_gain(kAgcTarget, opt.seed);
  double quiet_floor = 0;
  const std::vector<uint32_t> estimates =
      noise_estimates(opt, carrier, codes, gain, &quiet_floor,
                      opt.domain == Domain::kFixed ? nullptr : &opt.float_scale);
  double mean_noise = 0;
  for (uint32_t e : estimates) mean_noise += double(e) / double(estimates.size());
  std::printf("strong: statistics in %s, AGC gain 0x%04x, noise estimate %.0f on noise alone, "
              "%.0f s\n",
              domain_name(opt.domain), gain, mean_noise, seconds_since(t0));
  std::fflush(stdout);

  // Run the trials on the worker threads, each trial with seeds of its own
  std::vector<std::vector<Totals>> totals(nl, std::vector<Totals>(nv));
  run_trials(
      "strong", opt.threads, uint64_t(nl) * uint64_t(opt.trials), t0,
      [&]() {
        std::vector<std::vector<Totals>> mine(nl, std::vector<Totals>(nv));
        for (std::vector<Totals>& row : mine) {
          for (size_t i = 0; i < nv; ++i) {
            row[i].scale = double(variants[i].nearfar) / double(1 << kNearfarShift);
            row[i].multi = multi;
          }
        }
        return mine;
      },
      [&](std::vector<std::vector<Totals>>& mine, uint64_t k) {
        const size_t p = size_t(k / uint64_t(opt.trials));
        const uint64_t trial = k % uint64_t(opt.trials);
        const uint32_t noise = estimates[trial % estimates.size()];
        const std::vector<VariantResult> res =
            run_trial(opt, carrier, codes, variants, gain, noise, opt.levels[p],
                      mix(opt.seed, 100 + p, trial));
        for (size_t i = 0; i < nv; ++i) {
          mine[p][i].add(res[i], !std::isnan(opt.levels[p]), opt.weak, i == 0, trial);
        }
      },
      [&](const std::vector<std::vector<Totals>>& mine) {
        for (size_t p = 0; p < nl; ++p) {
          for (size_t i = 0; i < nv; ++i) totals[p][i].merge(mine[p][i]);
        }
      });

  // False reports per terminal and per word period, every level and variant
  const double words = double(opt.r + 1 + opt.start_slots);
  if (multi) {
    std::printf("\nFalse reports near the strong terminals: per trial (mean and 99%% upper "
                "limit), per word period and carrier over the R+1+%d = %d word periods of a "
                "trial, trials with a false report, and the terminals' own reports (missed and "
                "twice count terminals)\n",
                opt.start_slots, int(words));
  } else {
    std::printf("\nFalse reports near one terminal: per terminal (mean and 99%% upper limit), per "
                "word period and carrier with one terminal every R+1 = %d word periods, trials "
                "with a false report, and the terminal's own reports\n",
                opt.r + 1);
  }
  std::printf("%-7s %-16s %7s %7s %9s %9s %9s %9s %7s %6s %6s %6s %6s %8s%s\n", "Ec/N0", "variant",
              "trials", "false", "per term", "99% up", "per word", "99% up", "trials", "same",
              "PTI", "missed", "twice", "guarded", opt.weak ? "  weak Pmd" : "");
  for (size_t p = 0; p < nl; ++p) {
    for (size_t i = 0; i < nv; ++i) {
      const Totals& t = totals[p][i];
      const double per = double(t.falses) / double(t.trials);
      const double up = t.upper();
      char weak[32] = "";
      if (opt.weak) {
        std::snprintf(weak, sizeof(weak), "  %8.2e", double(t.weak_missed) / double(t.trials));
      }
      std::printf("%-7s %-16s %7llu %7llu %9.2e %9.2e %9.2e %9.2e %7llu %6llu %6llu %6llu %6llu "
                  "%8llu%s\n",
                  level_text(opt.levels[p]).c_str(), variant_name(variants[i]).c_str(),
                  (unsigned long long)t.trials, (unsigned long long)t.falses, per, up,
                  per / words, up / words, (unsigned long long)t.false_trials,
                  (unsigned long long)t.same_sig, (unsigned long long)t.pti,
                  (unsigned long long)t.strong_missed, (unsigned long long)t.strong_twice,
                  (unsigned long long)t.guarded, weak);
    }
  }

  // Terminals of a trial and the causes of the first variant's false reports
  if (multi) {
    std::printf("\nStrong terminals placed, missed and reported twice\n");
    for (size_t p = 0; p < nl; ++p) {
      for (size_t i = 0; i < nv; ++i) {
        const Totals& t = totals[p][i];
        std::printf("%-7s %-16s terminals %llu, missed %llu (%.2e), twice %llu, false reports "
                    "holding a later terminal's position %llu\n",
                    level_text(opt.levels[p]).c_str(), variant_name(variants[i]).c_str(),
                    (unsigned long long)t.terminals, (unsigned long long)t.strong_missed,
                    double(t.strong_missed) / double(std::max<uint64_t>(1, t.terminals)),
                    (unsigned long long)t.strong_twice, (unsigned long long)t.held);
      }
    }
  }
  std::printf("\nMedian search statistic over the noise estimate in force, jobs within a strong "
              "preamble (noise alone %.3f): mean and largest\n", quiet_floor);
  for (size_t p = 0; p < nl; ++p) {
    const Totals& t = totals[p][0];
    std::printf("%-7s %.3f %.3f\n", level_text(opt.levels[p]).c_str(),
                t.floor_sum / double(std::max<uint64_t>(1, t.floor_jobs)), t.floor_max);
  }
  if (opt.explain) {
    std::printf("\nFirst domain in which the false context's level (largest of its search and Cpre "
                "statistics, as a share of the strongest terminal's peak) passes NEARFAR/4096 of "
                "the first variant: one terminal alone without noise, all terminals without noise, "
                "with noise unquantized, quantized\n");
    for (size_t p = 0; p < nl; ++p) {
      const Totals& t = totals[p][0];
      std::printf("%-7s", level_text(opt.levels[p]).c_str());
      for (const auto& kv : t.causes) {
        std::printf(" %s %llu,", kv.first.c_str(), (unsigned long long)kv.second);
      }
      std::printf(" above the scale only with the offset %llu\n",
                  (unsigned long long)t.raised_by_offset);
    }
    std::printf("\nNoise-free level of the false contexts over their level with noise, quantized "
                "(first variant, those holding a later terminal's position left out): smallest, "
                "median and largest\n");
    for (size_t p = 0; p < nl; ++p) {
      const Totals& t = totals[p][0];
      std::printf("%-7s %zu reports, %.3f %.3f %.3f\n", level_text(opt.levels[p]).c_str(),
                  t.clean_shares.size(), quantile(t.clean_shares, 0.0),
                  quantile(t.clean_shares, 0.5), quantile(t.clean_shares, 1.0));
    }
  }

  // Live false contexts after each search job, every variant
  std::printf("\nLive false contexts (contexts not owned by a terminal) after each search job: mean "
              "over jobs, mean and largest of each trial's peak, near-far rejects per trial, and PTI or "
              "MDP endings turned into near-far rejects in all trials\n");
  std::printf("%-7s %-16s %9s %9s %6s %9s %7s\n", "Ec/N0", "variant", "job mean", "peak mean",
              "max", "nf rej", "turned");
  for (size_t p = 0; p < nl; ++p) {
    for (size_t i = 0; i < nv; ++i) {
      const Totals& t = totals[p][i];
      std::printf("%-7s %-16s %9.3f %9.3f %6d %9.2f %7llu\n", level_text(opt.levels[p]).c_str(),
                  variant_name(variants[i]).c_str(),
                  double(t.false_live_sum) / double(std::max<uint64_t>(1, t.jobs)),
                  double(t.false_live_peak_sum) / double(t.trials), t.false_live_max,
                  double(t.nearfar_rejects) / double(t.trials), (unsigned long long)t.turned);
    }
  }

  // Where the false reports of the first variant lie
  std::printf("\nFalse reports of the first variant by offset from the terminal's first chip "
              "(half-chips), level against the terminal's own report, and context load\n");
  std::printf("%-7s %6s %6s %6s %6s %6s %6s %9s %9s %9s %9s %7s %6s\n", "Ec/N0", "<=2", "<=4",
              "<=16", "<=64", "<=191", "more", "ratio 50%", "ratio 90%", "ratio max",
              "cand/term", "live", "max");
  for (size_t p = 0; p < nl; ++p) {
    const Totals& t = totals[p][0];
    std::printf("%-7s", level_text(opt.levels[p]).c_str());
    for (int b = 0; b <= kOffsetBins; ++b) std::printf(" %6llu", (unsigned long long)t.offsets[b]);
    std::printf(" %9.4f %9.4f %9.4f %9.2f %7.2f %6d\n", quantile(t.ratios, 0.5),
                quantile(t.ratios, 0.9), quantile(t.ratios, 1.0),
                double(t.candidates) / double(t.trials), double(t.live_sum) / double(t.trials),
                t.live_max);
  }
  for (size_t p = 0; p < nl; ++p) {
    const Totals& t = totals[p][0];
    if (t.falses == 0) continue;
    std::vector<std::pair<uint64_t, std::pair<int, int>>> common;
    for (const auto& kv : t.relations) common.push_back({kv.second, kv.first});
    std::sort(common.begin(), common.end(),
              [](const auto& a, const auto& b) { return a.first > b.first; });
    std::printf("\nAt %s dB, most frequent signature xor and offset (half-chips):",
                level_text(opt.levels[p]).c_str());
    for (size_t k = 0; k < std::min<size_t>(8, common.size()); ++k) {
      std::printf(" %d/%+d x%llu", common[k].second.first, common[k].second.second,
                  (unsigned long long)common[k].first);
    }
    std::printf("\n");

    // List the first false reports, and the first PTI ones among them
    std::vector<std::pair<uint64_t, std::string>> examples = t.examples;
    std::sort(examples.begin(), examples.end());
    const size_t wanted = size_t(std::max(0, opt.examples));
    for (size_t k = 0; k < std::min(examples.size(), wanted); ++k) {
      std::printf("  %s\n", examples[k].second.c_str());
    }
    size_t listed = 0;
    for (size_t k = wanted; k < examples.size() && listed < wanted; ++k) {
      if (examples[k].second.find("PTI") == std::string::npos) continue;
      std::printf("  %s\n", examples[k].second.c_str());
      ++listed;
    }
  }

  // CUW over Cpre statistic of the word ends, for the study of rule 1
  if (opt.ratios) {
    std::printf("\nCUW statistic over the word's Cpre statistic at the word ends of the first "
                "variant: words of the terminal's own cell and of other cells, all and those whose "
                "CUW statistic passes Th_CUW, count, 99th and 99.9th percentile and largest, and "
                "of those passing Th_CUW the smallest and the count above 1/8, 1/4 and 1/2 but "
                "not above 1\n");
    auto row = [](const char* name, const std::vector<double>& v) {
      std::printf("  %-22s %8zu %9.4f %9.4f %9.4f", name, v.size(), quantile(v, 0.99),
                  quantile(v, 0.999), quantile(v, 1.0));
    };
    auto added = [](const std::vector<double>& v) {
      std::printf(" %9.4f", quantile(v, 0.0));
      for (double k : {8.0, 4.0, 2.0}) {
        uint64_t n = 0;
        for (double x : v) n += x * k > 1.0 && x <= 1.0 ? 1 : 0;
        std::printf(" %6llu", (unsigned long long)n);
      }
    };
    for (size_t p = 0; p < nl; ++p) {
      const WordRatios& w = totals[p][0].word_ratios;
      std::printf("%s dB\n", level_text(opt.levels[p]).c_str());
      row("own words", w.own_word);
      std::printf("\n");
      row("own words over Th_CUW", w.own_word_pass);
      added(w.own_word_pass);
      std::printf("\n");
      row("own CUW", w.own_cuw);
      std::printf(" smallest %.4f\n", quantile(w.own_cuw, 0.0));
      row("other words", w.other_word);
      std::printf("\n");
      row("other words over Th_CUW", w.other_word_pass);
      added(w.other_word_pass);
      std::printf("\n");
    }
  }

  std::printf("\nstrong: done in %.0f s\n", seconds_since(t0));
  return 0;
}

}  // namespace nd
