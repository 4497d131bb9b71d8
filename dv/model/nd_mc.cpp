// Acquisition Monte Carlo at the operating point

#include <algorithm>
#include <array>
#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "nd_channel.h"
#include "nd_mc.h"
#include "nd_mc_acquisition.h"
#include "nd_model.h"

using namespace nd;

namespace {

constexpr int kNw = 4096;
constexpr int kM = 256;
constexpr int kR = 8;
constexpr double kMaxOffsetHz = 3000.0;
constexpr int kCarriers = 16;
constexpr int kLiveBins = 256;
constexpr int kTailBins = 1024;
constexpr int kNoiseStreams = 12;

// Limits of an admissible setting: false reports per word and carrier at the 99 % upper
// limit, and live false contexts of 16 carriers at the 99.9th percentile
constexpr double kPfaLimit = 1e-3;
constexpr int kLiveLimit = 30;

const uint8_t kXiCpre[] = {0x40, 0x44, 0x48, 0x50};
const uint8_t kXiVer[] = {0x20, 0x28, 0x30};
const uint8_t kXiCuw[] = {0x50, 0x60, 0x70};
constexpr int kNumXiCpre = sizeof(kXiCpre);
constexpr int kNumNmd = 4;

const StudyCarrier kCarrier = {kNw, kM, kR, kBaseChip, kSidelobe};

// Operating point with the NEARFAR of the run
Setting operating_setting = kOperating;

// Sweep or operating point, then the operating point under each ending guard
std::vector<Setting> make_settings(bool operating_only, const std::vector<EndingGuard>& guards) {
  std::vector<Setting> list;
  if (operating_only) list.push_back(operating_setting);
  for (int x = 0; x < (operating_only ? 0 : kNumXiCpre); ++x) {
    const uint8_t xc = kXiCpre[x];
    for (uint8_t xv : kXiVer) {
      for (uint8_t xu : kXiCuw) {
        for (int nmd = 0; nmd < kNumNmd; ++nmd) {
          list.push_back(Setting{xc, xv, xu, nmd, EndingGuard(), operating_setting.nearfar});
        }
      }
    }
  }
  for (const EndingGuard& g : guards) {
    Setting s = operating_setting;
    s.guard = g;
    list.push_back(s);
  }
  return list;
}

std::vector<Setting> kSettings;
int kNumSettings = 0;

Setting setting_at(int index) { return kSettings[size_t(index)]; }

int setting_index(const Setting& s) {
  for (int i = 0; i < kNumSettings; ++i) {
    if (same_setting(kSettings[size_t(i)], s)) return i;
  }
  return -1;
}

struct Options {
  int trials = 2000;
  int noise_slots = 12000;
  int float_slots = 160;
  double ec_low = -23.5;
  double ec_high = -18.5;
  double ec_step = 0.5;
  uint64_t seed = 2027;
  unsigned threads = 3;
  bool quick = false;
  bool losses = false;
  bool operating_only = false;
  bool fixed_only = false;
  std::string case_path;
  int case_runs = 4000;
  std::vector<EndingGuard> guards;
};

// Noise-only streams, one carrier each
struct NoiseTotals {
  uint64_t slots = 0;
  std::vector<uint64_t> candidates = std::vector<uint64_t>(kNumSettings, 0);
  std::vector<uint64_t> dropped = std::vector<uint64_t>(kNumSettings, 0);
  std::vector<uint64_t> reports = std::vector<uint64_t>(kNumSettings, 0);
  std::vector<uint64_t> report_slots = std::vector<uint64_t>(kNumSettings, 0);
  std::vector<uint64_t> context_words = std::vector<uint64_t>(kNumSettings, 0);
  std::vector<std::vector<uint64_t>> live =
      std::vector<std::vector<uint64_t>>(kNumSettings, std::vector<uint64_t>(kLiveBins, 0));
  std::vector<uint64_t> tail = std::vector<uint64_t>(kTailBins, 0);
  uint64_t stats = 0;
  double noise_sum = 0;
  uint64_t noise_count = 0;
  uint64_t peak_checks = 0;
  uint64_t peak_mismatches = 0;
  std::vector<uint32_t> estimates;

  void add(const NoiseTotals& o) {
    slots += o.slots;
    for (int i = 0; i < kNumSettings; ++i) {
      candidates[i] += o.candidates[i];
      dropped[i] += o.dropped[i];
      reports[i] += o.reports[i];
      report_slots[i] += o.report_slots[i];
      context_words[i] += o.context_words[i];
      for (int b = 0; b < kLiveBins; ++b) live[i][b] += o.live[i][b];
    }
    for (int b = 0; b < kTailBins; ++b) tail[b] += o.tail[b];
    stats += o.stats;
    noise_sum += o.noise_sum;
    noise_count += o.noise_count;
    peak_checks += o.peak_checks;
    peak_mismatches += o.peak_mismatches;
    estimates.insert(estimates.end(), o.estimates.begin(), o.estimates.end());
  }
};

void run_noise_stream(uint64_t seed, uint16_t gain, int slots, const Codes& codes,
                      NoiseTotals& out, std::atomic<int>& done) {
  NoiseStream stream(kCarrier, seed, gain, 1);
  NoiseEstimator estimator;
  estimator.restart();
  const NoiseParams params = noise_params();
  std::vector<Acquisition> acq;
  for (int i = 0; i < kNumSettings; ++i) acq.emplace_back(kCarrier, setting_at(i), 0);

  for (int j = 0; j < kWarmSlots + slots; ++j) {
    const bool counted = j >= kWarmSlots;
    const uint32_t noise = estimator.noise();
    for (Acquisition& a : acq) a.set_noise(noise);

    // Word ends on this slot's data, shared by every setting
    std::map<int, WordStats> cache;
    auto stats = [&](int h, int sig) -> const WordStats& {
      auto it = cache.find(h * kNumSigs + sig);
      if (it != cache.end()) return it->second;
      const WordStats w = word_stats(stream.v(), stream.first(), h, sig, kNw, kM, codes);
      return cache.emplace(h * kNumSigs + sig, w).first->second;
    };
    std::vector<size_t> reports_before(kNumSettings);
    std::vector<uint64_t> words_before(kNumSettings);
    for (int i = 0; i < kNumSettings; ++i) {
      reports_before[i] = acq[i].ends.size();
      words_before[i] = acq[i].context_words;
      acq[i].words(j, stats);
    }

    // Search job with the thresholds in force at its start
    const StatGrid grid = search_stats(stream.v(), stream.first(), kNw, kM, codes);
    const std::vector<Peak> peaks = peak_list(grid, 0, kNumHyps - 1, kSidelobe);
    if (counted && (j % 16) == 0 && estimator.valid()) {
      const uint32_t th = scale_4p4(noise, kXiCpre[j % kNumXiCpre]);
      ++out.peak_checks;
      if (!candidates_match(grid, th, kSidelobe, kCarrier.slot_chip(0), kNw)) ++out.peak_mismatches;
    }
    const uint32_t tjob = job_max(grid);
    for (int i = 0; i < kNumSettings; ++i) {
      const uint64_t drops = acq[i].dropped;
      acq[i].search(j, peaks, tjob, estimator.valid());
      const size_t cands = acq[i].candidates.size();
      acq[i].candidates.clear();
      if (!counted) continue;
      out.candidates[i] += cands + (acq[i].dropped - drops);
      out.dropped[i] += acq[i].dropped - drops;
      out.context_words[i] += acq[i].context_words - words_before[i];
      const uint64_t fresh = acq[i].ends.size() - reports_before[i];
      out.reports[i] += fresh;
      out.report_slots[i] += fresh ? 1 : 0;
      out.live[i][std::min(kLiveBins - 1, acq[i].live())]++;
    }

    // Exceedance of every statistic over the estimate in force
    if (counted && noise > 0) {
      for (const auto& row : grid) {
        for (uint32_t t : row) {
          const uint64_t bin = (uint64_t(t) * 64) / noise;
          out.tail[std::min<uint64_t>(kTailBins - 1, bin)]++;
        }
      }
      out.stats += kStatsPerJob;
    }

    estimator.update(grid, params);
    if (counted) {
      ++out.slots;
      out.noise_sum += estimator.noise();
      ++out.noise_count;
      out.estimates.push_back(estimator.noise());
    }
    stream.advance();
    ++done;
  }
}

// Run every setting over one trial in one mode; returns the miss flags
void run_trial_mode(PreambleTrial& trial, const TrialMode& mode, uint32_t noise,
                    std::vector<uint8_t>& miss, std::vector<uint32_t>& words) {
  const TrialSearch search = trial.search(mode);
  for (int i = 0; i < kNumSettings; ++i) {
    uint64_t context_words = 0;
    miss[i] = trial.missed(search, setting_at(i), noise, mode, &context_words) ? 1 : 0;
    words[i] = uint32_t(context_words);
  }
}


// Statistic variants of the loss breakdown, each on the samples of one word
enum Variant {
  kFloat,       // float
  kFloatLevels, // float arithmetic on the 4-bit values
  kFixed,       // the specification at AGC target 5.0
  kFixedLow,    // AGC target 4.0
  kFixedHigh,   // AGC target 6.0
  kCoherent,    // float, coherent over the word
  kNumVariants
};

const char* const kVariantNames[kNumVariants] = {
    "float",                 "float on 4-bit values", "fixed, AGC target 5.0",
    "fixed, AGC target 4.0", "fixed, AGC target 6.0", "float, coherent over a word"};

struct LossSamples {
  std::vector<Cdouble> raw;
  std::vector<Cint> v[3];
  std::vector<Cdouble> levels;
};

LossSamples loss_samples(const std::vector<Cdouble>& raw, const uint16_t gains[3]) {
  LossSamples out;
  out.raw = raw;
  for (int g = 0; g < 3; ++g) out.v[g] = quantize_raw(raw, gains[g]);
  out.levels.resize(raw.size());
  for (size_t i = 0; i < raw.size(); ++i) {
    out.levels[i] = Cdouble(double(out.v[0][i].re), double(out.v[0][i].im));
  }
  return out;
}

// Coherent sum over the word at one hypothesis, every signature
std::array<double, kNumSigs> coherent_hyp(const std::vector<Cdouble>& r, int h,
                                          const Codes& codes) {
  Cdouble a[16];
  for (int n = 0; n < kNw; ++n) {
    const size_t i = size_t(2 * n + h);
    a[n & 15] += double(codes.gold[n]) * pair_value(r[i], r[i + 1]);
  }
  std::array<double, kNumSigs> t{};
  for (int s = 0; s < kNumSigs; ++s) {
    Cdouble z;
    for (int p = 0; p < 16; ++p) z += double(walsh(s, p)) * a[p];
    t[s] = std::abs(z);
  }
  return t;
}

std::array<double, kNumSigs> variant_hyp(const LossSamples& x, int variant, int h,
                                         const Codes& codes) {
  std::array<double, kNumSigs> out{};
  auto from_fixed = [&](const std::array<uint32_t, kNumSigs>& t) {
    for (int s = 0; s < kNumSigs; ++s) out[s] = double(t[s]);
  };
  switch (variant) {
    case kFloat: return search_stats_hyp_float(x.raw, 0, h, kNw, kM, codes);
    case kFloatLevels: return search_stats_hyp_float(x.levels, 0, h, kNw, kM, codes);
    case kFixed: from_fixed(search_stats_hyp(x.v[0], 0, h, kNw, kM, codes)); break;
    case kFixedLow: from_fixed(search_stats_hyp(x.v[1], 0, h, kNw, kM, codes)); break;
    case kFixedHigh: from_fixed(search_stats_hyp(x.v[2], 0, h, kNw, kM, codes)); break;
    default: return coherent_hyp(x.raw, h, codes);
  }
  return out;
}

// Single-word miss rate of every variant under four channel conditions
int run_losses(const Options& opt, const Codes& codes,
               const std::chrono::steady_clock::time_point& t0) {
  const uint16_t gains[3] = {settled_gain(0x50, opt.seed), settled_gain(0x40, opt.seed),
                             settled_gain(0x60, opt.seed)};
  const double pfa = 4e-4;
  const int noise_windows = opt.quick ? 20 : 240;
  const int trials = opt.quick ? 100 : 2000;
  const size_t samples = size_t(2 * kNw + kNumHyps + 4);
  std::printf("\nLoss breakdown: one word, statistic at the true signature (better of h and h+1), "
              "threshold for %.0e per statistic from %d noise-only words, %d trials a point\n",
              pfa, noise_windows, trials);
  std::printf("loss: AGC gains 0x%04x (target 5.0), 0x%04x (4.0), 0x%04x (6.0)\n", gains[0],
              gains[1], gains[2]);
  std::fflush(stdout);

  // Thresholds of every variant from noise-only words
  std::vector<std::vector<double>> noise_stats(kNumVariants);
  {
    std::vector<std::vector<std::vector<double>>> parts(
        opt.threads, std::vector<std::vector<double>>(kNumVariants));
    std::atomic<int> next{0};
    std::vector<std::thread> pool;
    for (unsigned w = 0; w < opt.threads; ++w) {
      pool.emplace_back([&, w]() {
        for (int k = next++; k < noise_windows; k = next++) {
          ChannelConfig cc;
          cc.noise_rms = kNoiseRms;
          cc.chip_rate = kChipRate;
          cc.seed = mix(opt.seed, 31, uint64_t(k));
          Channel ch(cc);
          const LossSamples x = loss_samples(ch.next_float(samples), gains);
          for (int v = 0; v < kNumVariants; ++v) {
            for (int h = 0; h < kNumHyps; ++h) {
              const auto t = variant_hyp(x, v, h, codes);
              parts[w][size_t(v)].insert(parts[w][size_t(v)].end(), t.begin(), t.end());
            }
          }
        }
      });
    }
    for (std::thread& th : pool) th.join();
    for (const auto& p : parts) {
      for (int v = 0; v < kNumVariants; ++v) {
        noise_stats[size_t(v)].insert(noise_stats[size_t(v)].end(), p[size_t(v)].begin(),
                                      p[size_t(v)].end());
      }
    }
  }
  std::vector<double> th(kNumVariants);
  for (int v = 0; v < kNumVariants; ++v) th[size_t(v)] = q_quantile(noise_stats[size_t(v)], pfa);
  std::printf("loss: thresholds set, %.0f s\n", seconds_since(t0));
  std::fflush(stdout);

  // Miss counts over the Ec/N0 grid and four channel conditions
  std::vector<double> ec;
  for (double e = -25.0; e <= -13.0 + 1e-9; e += 0.5) ec.push_back(e);
  const int conditions = 4;
  const char* const condition_names[conditions] = {"grid, no offset", "timing fraction",
                                                   "frequency offset", "fraction and offset"};
  std::vector<uint64_t> miss(size_t(conditions) * ec.size() * kNumVariants, 0);
  std::mutex lock;
  std::atomic<uint64_t> next{0};
  const uint64_t total = uint64_t(conditions) * ec.size() * uint64_t(trials);
  std::vector<std::thread> pool;
  for (unsigned w = 0; w < opt.threads; ++w) {
    pool.emplace_back([&]() {
      std::vector<uint64_t> mine(miss.size(), 0);
      for (uint64_t k = next++; k < total; k = next++) {
        const size_t c = size_t(k / (ec.size() * uint64_t(trials)));
        const size_t p = size_t((k / uint64_t(trials)) % ec.size());
        std::mt19937_64 pick(mix(opt.seed, 41 + c, k));
        std::uniform_real_distribution<double> unit(0.0, 1.0);
        const int h = int(pick() % (kNumHyps - 1));
        Terminal t;
        t.sig = int(pick() % kNumSigs);
        t.phase = 2.0 * kPi * unit(pick);
        const double frac = unit(pick);
        const double freq = (2.0 * unit(pick) - 1.0) * kMaxOffsetHz;
        t.start_half = h + ((c & 1) ? frac : 0.0);
        t.freq_hz = (c & 2) ? freq : 0.0;
        t.ec_n0_db = ec[p];
        t.words = 1;
        t.cuw = false;
        ChannelConfig cc;
        cc.noise_rms = kNoiseRms;
        cc.chip_rate = kChipRate;
        cc.seed = mix(opt.seed, 51, k);
        Channel ch(cc);
        ch.add(t);
        const LossSamples x = loss_samples(ch.next_float(samples), gains);
        for (int v = 0; v < kNumVariants; ++v) {
          const double a = variant_hyp(x, v, h, codes)[size_t(t.sig)];
          const double b = variant_hyp(x, v, h + 1, codes)[size_t(t.sig)];
          if (!(std::max(a, b) > th[size_t(v)])) {
            ++mine[(c * ec.size() + p) * kNumVariants + size_t(v)];
          }
        }
      }
      std::lock_guard<std::mutex> g(lock);
      for (size_t i = 0; i < miss.size(); ++i) miss[i] += mine[i];
    });
  }
  for (std::thread& th2 : pool) th2.join();
  std::printf("loss: trials done, %.0f s\n", seconds_since(t0));

  // Ec/N0 at a single-word miss rate of 0.1 and 0.01
  std::vector<std::vector<double>> at10(static_cast<size_t>(conditions),
                                        std::vector<double>(kNumVariants));
  std::printf("\nEc/N0 in dB for a single-word miss rate of 0.1 (and 0.01)\n%-30s", "variant");
  for (int c = 0; c < conditions; ++c) std::printf(" %22s", condition_names[c]);
  std::printf("\n");
  for (int v = 0; v < kNumVariants; ++v) {
    std::printf("%-30s", kVariantNames[v]);
    for (int c = 0; c < conditions; ++c) {
      std::vector<double> pmd(ec.size());
      for (size_t p = 0; p < ec.size(); ++p) {
        pmd[p] = double(miss[(size_t(c) * ec.size() + p) * kNumVariants + size_t(v)]) / trials;
      }
      at10[size_t(c)][size_t(v)] = required_ec(ec, pmd, trials, 0.1);
      std::printf("        %6.2f (%6.2f)", at10[size_t(c)][size_t(v)],
                  required_ec(ec, pmd, trials, 0.01));
    }
    std::printf("\n");
  }
  auto item = [&](const char* name, double db) { std::printf("  %-52s %6.2f dB\n", name, db); };
  std::printf("\nLosses at a single-word miss rate of 0.1\n");
  item("half-chip timing fraction (float)", at10[1][kFloat] - at10[0][kFloat]);
  item("frequency offset within 3 kHz (float)", at10[2][kFloat] - at10[0][kFloat]);
  item("4-bit requantization at AGC target 5.0", at10[3][kFloatLevels] - at10[3][kFloat]);
  item("AGC target 4.0 instead of 5.0 (fixed)", at10[3][kFixedLow] - at10[3][kFixed]);
  item("AGC target 6.0 instead of 5.0 (fixed)", at10[3][kFixedHigh] - at10[3][kFixed]);
  item("block floating point and magnitude rule", at10[3][kFixed] - at10[3][kFloatLevels]);
  item("fixed point in all (fixed against float)", at10[3][kFixed] - at10[3][kFloat]);
  item("DPDI against coherent over the word (grid, no offset)",
       at10[0][kFloat] - at10[0][kCoherent]);
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  for (int i = 1; i < argc; ++i) {
    if (std::string(argv[i]) == "--strong") return run_strong_study(argc, argv);
  }
  Options opt;
  EndingGuard guard;
  opt.threads = std::max(1u, std::min(3u, std::thread::hardware_concurrency()));
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    if (a == "--quick") {
      opt.quick = true;
      opt.trials = 150;
      opt.noise_slots = 240;
      opt.float_slots = 80;
      opt.ec_low = -22.0;
      opt.ec_high = -20.0;
      opt.ec_step = 1.0;
      opt.threads = std::min(opt.threads, 2u);
    } else if (a == "--trials" && i + 1 < argc) {
      opt.trials = std::atoi(argv[++i]);
    } else if (a == "--noise-slots" && i + 1 < argc) {
      opt.noise_slots = std::atoi(argv[++i]);
    } else if (a == "--threads" && i + 1 < argc) {
      opt.threads = unsigned(std::max(1, std::atoi(argv[++i])));
    } else if (a == "--seed" && i + 1 < argc) {
      opt.seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (a == "--ec" && i + 3 < argc) {
      opt.ec_low = std::atof(argv[++i]);
      opt.ec_high = std::atof(argv[++i]);
      opt.ec_step = std::atof(argv[++i]);
    } else if (a == "--operating") {
      opt.operating_only = true;
    } else if (a == "--fixed") {
      opt.fixed_only = true;
    } else if (a == "--losses") {
      opt.losses = true;
    } else if (a == "--case" && i + 1 < argc) {
      opt.case_path = argv[++i];
    } else if (a == "--case-runs" && i + 1 < argc) {
      opt.case_runs = std::atoi(argv[++i]);
    } else if (a == "--guard" && i + 1 < argc && parse_guard(argv[i + 1], guard)) {
      opt.guards.push_back(guard);
      ++i;
    } else if (a == "--cuw-shift" && i + 1 < argc) {
      set_cuw_ratio_shift(std::atoi(argv[++i]));
    } else if (a == "--nearfar" && i + 1 < argc &&
               std::strtol(argv[i + 1], nullptr, 0) >= 0 &&
               std::strtol(argv[i + 1], nullptr, 0) <= kNearfarMax) {
      operating_setting.nearfar = uint16_t(std::strtol(argv[++i], nullptr, 0));
    } else {
      std::printf(
          "usage: nd_mc [--quick] [--trials N] [--noise-slots N] [--threads N] [--seed S]\n"
          "             [--ec LOW HIGH STEP] [--operating] [--fixed] [--losses] [--nearfar N]\n"
          "             [--guard RATIO/WINDOW/ENDINGS]... [--case FILE [--case-runs N]]\n"
          "             [--cuw-shift N]\n"
          "       nd_mc --strong [options of the strong-terminal study]\n");
      return 2;
    }
  }
  if (!opt.case_path.empty()) {
    return write_false_alarm_case(opt.case_path, opt.threads, opt.case_runs, opt.seed);
  }

  const auto t0 = std::chrono::steady_clock::now();
  const Codes codes = make_codes(1);
  if (opt.losses) return run_losses(opt, codes, t0);
  kSettings = make_settings(opt.operating_only, opt.guards);
  kNumSettings = int(kSettings.size());
  std::printf("mc: N_W %d, M %d, L %d, R %d, %.2f Mcps, offsets within %.0f Hz, noise %.0f LSB\n",
              kNw, kM, kNw / kM, kR, kChipRate / 1e6, kMaxOffsetHz, kNoiseRms);
  std::printf("mc: EXCLUSION %s, SIDELOBE 0x%02x, NOISE_SHIFT %d, NEARFAR %u, %d settings, %u "
              "threads, seed %llu\n",
              xi_text(kExclusion).c_str(), kSidelobe, kNoiseShift, operating_setting.nearfar,
              kNumSettings, opt.threads, (unsigned long long)opt.seed);
  if (cuw_ratio_shift() > 0) {
    std::printf("mc: study option, rule 1 takes %d times the CUW statistic against Cpre\n",
                1 << cuw_ratio_shift());
  }

  // Settle the AGC on noise, then freeze it
  const uint16_t gain = settled_gain(kAgcTarget, opt.seed);
  std::printf("mc: AGC gain settled at 0x%04x on noise (target %s)\n", gain,
              xi_text(kAgcTarget).c_str());

  // Run the noise-only streams on the worker threads, the same streams for any thread count
  NoiseTotals noise;
  FloatNoise fnoise;
  {
    std::vector<NoiseTotals> parts(kNoiseStreams);
    std::atomic<int> done{0};
    const int per = (opt.noise_slots + kNoiseStreams - 1) / kNoiseStreams;
    const int tasks = kNoiseStreams + (opt.fixed_only ? 0 : 1);
    run_noise_tasks("mc", opt.threads, tasks, kNoiseStreams * (per + kWarmSlots), done,
                    [&](int k) {
                      if (k == kNoiseStreams) {
                        fnoise = float_noise(kCarrier, mix(opt.seed, 12, 0), opt.float_slots,
                                             false, codes);
                        return;
                      }
                      run_noise_stream(mix(opt.seed, 11, uint64_t(k)), gain, per, codes,
                                       parts[size_t(k)], done);
                    },
                    t0);
    for (const NoiseTotals& part : parts) noise.add(part);
  }
  const double mean_noise = noise.noise_sum / double(noise.noise_count);
  std::printf("mc: %llu noise slots, fixed estimate %.1f, float scale %.4g, %.0f s\n",
              (unsigned long long)noise.slots, mean_noise, fnoise.scale, seconds_since(t0));
  int status = 0;
  if (noise.peak_mismatches) {
    std::printf("mc: FAIL, candidate path differs from find_peaks on %llu of %llu jobs\n",
                (unsigned long long)noise.peak_mismatches, (unsigned long long)noise.peak_checks);
    status = 1;
  } else {
    std::printf("mc: candidate path equals find_peaks on %llu checked jobs\n",
                (unsigned long long)noise.peak_checks);
  }
  if (noise.peak_checks == 0) status = 1;

  // Exceedance of one statistic and false candidates per word
  std::printf("\nNoise only, per carrier and word (%llu words)\n", (unsigned long long)noise.slots);
  std::printf("%-8s %12s %12s %12s\n", "xi_Cpre", "P(T > th)", "candidates", "beyond 8");
  for (int x = 0; x < kNumXiCpre; ++x) {
    uint64_t above = 0;
    for (int b = kXiCpre[x] * 4; b < kTailBins; ++b) above += noise.tail[b];
    Setting near = operating_setting;
    near.xi_cpre = kXiCpre[x];
    const int i = setting_index(near);
    if (i < 0) {
      std::printf("%-8s %12.3e\n", xi_text(kXiCpre[x]).c_str(),
                  double(above) / double(noise.stats));
      continue;
    }
    std::printf("%-8s %12.3e %12.3f %12.4f\n", xi_text(kXiCpre[x]).c_str(),
                double(above) / double(noise.stats), double(noise.candidates[i]) / noise.slots,
                double(noise.dropped[i]) / noise.slots);
  }
  std::printf("Upper tail of one statistic over the estimate\n");
  for (double xi : {2.0, 2.5, 3.0, 4.0, 5.0, 6.0, 8.0}) {
    uint64_t above = 0;
    for (int b = int(xi * 64); b < kTailBins; ++b) above += noise.tail[b];
    std::printf("  T > %.1f N: %.3e (%llu of %llu)\n", xi, double(above) / double(noise.stats),
                (unsigned long long)above, (unsigned long long)noise.stats);
  }

  // Preamble trials over the Ec/N0 grid
  std::vector<double> ec;
  for (double e = opt.ec_low; e <= opt.ec_high + 1e-9; e += opt.ec_step) ec.push_back(e);
  const size_t points = ec.size();
  std::vector<std::vector<uint64_t>> miss_fixed(points, std::vector<uint64_t>(kNumSettings, 0));
  std::vector<std::vector<uint64_t>> miss_float(points, std::vector<uint64_t>(kNumSettings, 0));
  std::vector<std::vector<uint64_t>> words_fixed(points, std::vector<uint64_t>(kNumSettings, 0));
  {
    std::printf("\nmc: %d preamble trials at each of %zu points from %.1f to %.1f dB%s\n",
                opt.trials, points, ec.front(), ec.back(), opt.fixed_only ? ", fixed point" : "");
    std::fflush(stdout);

    // Misses and context words of one worker's trials
    struct Counts {
      std::vector<std::vector<uint64_t>> mf;
      std::vector<std::vector<uint64_t>> ml;
      std::vector<std::vector<uint64_t>> wf;
    };
    const std::vector<std::vector<uint64_t>> zero(points, std::vector<uint64_t>(kNumSettings, 0));
    run_trials(
        "mc", opt.threads, uint64_t(points) * uint64_t(opt.trials), t0,
        [&]() { return Counts{zero, zero, zero}; },
        [&](Counts& c, uint64_t k) {
          const size_t p = size_t(k / uint64_t(opt.trials));
          const uint64_t trial = k % uint64_t(opt.trials);
          PreambleTrial t(kCarrier, mix(opt.seed, 13 + p, trial), ec[p], kMaxOffsetHz, gain,
                          codes);
          const uint32_t nf = noise.estimates[trial % noise.estimates.size()];
          std::vector<uint8_t> miss(kNumSettings);
          std::vector<uint32_t> words(kNumSettings);
          run_trial_mode(t, TrialMode{false, true, 0}, nf, miss, words);
          for (int i = 0; i < kNumSettings; ++i) {
            c.mf[p][i] += miss[i];
            c.wf[p][i] += words[i];
          }
          if (!opt.fixed_only) {
            const uint32_t nl = fnoise.estimates[trial % fnoise.estimates.size()];
            run_trial_mode(t, TrialMode{false, false, fnoise.scale}, nl, miss, words);
            for (int i = 0; i < kNumSettings; ++i) c.ml[p][i] += miss[i];
          }
        },
        [&](const Counts& c) {
          for (size_t p = 0; p < points; ++p) {
            for (int i = 0; i < kNumSettings; ++i) {
              miss_fixed[p][i] += c.mf[p][i];
              miss_float[p][i] += c.ml[p][i];
              words_fixed[p][i] += c.wf[p][i];
            }
          }
        });
  }

  // Miss rate near -21 dB and false reports, every setting
  size_t p21 = 0;
  for (size_t p = 0; p < points; ++p) {
    if (std::fabs(ec[p] + 21.0) < std::fabs(ec[p21] + 21.0)) p21 = p;
  }
  std::printf("\nSettings: Pmd at %.1f dB fixed and float, Ec/N0 for Pmd 1e-2, Pfa fixed in false "
              "reports per word and carrier with its 99%% Clopper-Pearson upper limit, false "
              "candidates per word and carrier, live false contexts at %d carriers (mean and "
              "99.9%%), * within Pfa %.0e and %d live contexts\n",
              ec[p21], kCarriers, kPfaLimit, kLiveLimit);
  std::printf("%-4s %-7s %-6s %-6s %8s %8s %8s %8s %10s %10s %9s %6s %6s\n", "N_MD", "xi_Cpre",
              "xi_ver", "xi_CUW", "Pmd fix", "Pmd flt", "Ec fix", "Ec flt", "Pfa", "Pfa upper",
              "cand/word", "live", "99.9%");
  int best = -1;
  double best_ec = 0;
  for (int i = 0; i < kNumSettings; ++i) {
    const Setting& st = kSettings[size_t(i)];
    double low = 0;
    double high = 0;
    clopper_pearson(noise.report_slots[i], noise.slots, 0.99, low, high);
    const std::vector<double> live = carriers_live(noise.live[i], kCarriers);
    std::vector<double> pf(points);
    std::vector<double> pl(points);
    for (size_t p = 0; p < points; ++p) {
      pf[p] = double(miss_fixed[p][i]) / opt.trials;
      pl[p] = double(miss_float[p][i]) / opt.trials;
    }
    const double e_fix = required_ec(ec, pf, opt.trials, 1e-2);
    const bool admissible = high <= kPfaLimit && dist_quantile(live, 0.999) <= kLiveLimit;
    if (admissible && !st.guard.enabled && !std::isnan(e_fix) && (best < 0 || e_fix < best_ec)) {
      best = i;
      best_ec = e_fix;
    }
    std::printf("%-4d %-7s %-6s %-6s %8.4f %8.4f %8.2f %8.2f %10.2e %10.2e %9.3f %6.1f %6d%s%s\n",
                st.nmd, xi_text(st.xi_cpre).c_str(), xi_text(st.xi_ver).c_str(),
                xi_text(st.xi_cuw).c_str(), pf[p21], pl[p21], e_fix,
                required_ec(ec, pl, opt.trials, 1e-2), double(noise.reports[i]) / noise.slots,
                high, double(noise.candidates[i]) / noise.slots, dist_mean(live),
                dist_quantile(live, 0.999), admissible ? " *" : "",
                st.guard.enabled ? (", ending guard " + st.guard.name()).c_str() : "");
  }
  if (best >= 0) {
    const Setting& st = kSettings[size_t(best)];
    std::printf("Lowest Ec/N0 for Pmd 1e-2 within the limits: %.2f dB at xi_Cpre %s, xi_ver %s, "
                "xi_CUW %s, N_MD %d\n",
                best_ec, xi_text(st.xi_cpre).c_str(), xi_text(st.xi_ver).c_str(),
                xi_text(st.xi_cuw).c_str(), st.nmd);
  } else {
    std::printf("No setting reaches Pmd 1e-2 on the grid within the limits\n");
  }

  // Operating point in detail
  const int op = setting_index(operating_setting);
  std::printf("\nOperating point: xi_Cpre %s, xi_ver %s, xi_CUW %s, N_MD %d, EXCLUSION %s, "
              "SIDELOBE 0x%02x\n",
              xi_text(kOperating.xi_cpre).c_str(), xi_text(kOperating.xi_ver).c_str(),
              xi_text(kOperating.xi_cuw).c_str(), kOperating.nmd, xi_text(kExclusion).c_str(),
              kSidelobe);
  std::vector<double> pmd_fixed(points);
  std::vector<double> pmd_float(points);
  std::printf("%-10s %8s %10s %12s %10s %12s\n", "Ec/N0 dB", "misses", "Pmd fixed",
              "95% upper", "Pmd float", "ctx words");
  for (size_t p = 0; p < points; ++p) {
    double low = 0;
    double high = 0;
    clopper_pearson(miss_fixed[p][op], uint64_t(opt.trials), 0.90, low, high);
    pmd_fixed[p] = double(miss_fixed[p][op]) / opt.trials;
    pmd_float[p] = double(miss_float[p][op]) / opt.trials;
    std::printf("%-10.1f %8llu %10.2e %12.2e %10.2e %12.2f\n", ec[p],
                (unsigned long long)miss_fixed[p][op], pmd_fixed[p], high,
                opt.fixed_only ? std::nan("") : pmd_float[p],
                double(words_fixed[p][op]) / opt.trials);
  }
  const double e_fixed = required_ec(ec, pmd_fixed, opt.trials, 1e-2);
  const double e_float = required_ec(ec, pmd_float, opt.trials, 1e-2);
  const double loss = e_fixed - e_float;
  double low = 0;
  double high = 0;
  clopper_pearson(noise.report_slots[op], noise.slots, 0.99, low, high);
  const std::vector<double> live = carriers_live(noise.live[op], kCarriers);
  if (opt.fixed_only) {
    std::printf("Pmd 1e-2 at %.2f dB fixed, float not run\n", e_fixed);
  } else {
    std::printf("Pmd 1e-2 at %.2f dB fixed, %.2f dB float, fixed-point loss %.2f dB (target "
                "0.30)\n",
                e_fixed, e_float, loss);
  }
  std::printf("Pfa %.3e false reports per word and carrier, 99%% interval [%.3e, %.3e]\n",
              double(noise.reports[op]) / noise.slots, low, high);
  uint64_t cuw_tail = 0;
  for (int b = kOperating.xi_cuw * 4; b < kTailBins; ++b) cuw_tail += noise.tail[b];
  std::printf("Pfa from the tail, at most %.2e (context words per word times three times P(T > "
              "%s N) = %.2e)\n",
              3.0 * double(noise.context_words[op]) / noise.slots * double(cuw_tail) / noise.stats,
              xi_text(kOperating.xi_cuw).c_str(), double(cuw_tail) / noise.stats);
  std::printf("False candidates %.3f per word and carrier, context words %.3f per word and "
              "carrier\n",
              double(noise.candidates[op]) / noise.slots,
              double(noise.context_words[op]) / noise.slots);
  std::printf("Live false contexts at %d carriers: mean %.2f, 99.9%% %d, 99.99%% %d of %d\n",
              kCarriers, dist_mean(live), dist_quantile(live, 0.999), dist_quantile(live, 0.9999),
              kNumCtx);
  std::printf("Contexts per preamble at %.1f dB: %.2f word periods\n", ec[p21],
              double(words_fixed[p21][op]) / opt.trials);

  if (!opt.quick && !opt.fixed_only) {
    if (std::isnan(loss)) {
      std::printf("mc: FAIL, Pmd 1e-2 not bracketed by the grid\n");
      status = 1;
    } else if (loss > 0.3) {
      std::printf("mc: FAIL, fixed-point loss above 0.30 dB\n");
      status = 1;
    }
  }
  std::printf("\nmc: %s in %.0f s\n", status ? "FAIL" : "PASS", seconds_since(t0));
  return status;
}
