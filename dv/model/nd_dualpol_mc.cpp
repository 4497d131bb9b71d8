// Dual-polarization acquisition Monte Carlo

#include <algorithm>
#include <array>
#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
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
constexpr int kNoiseStreams = 12;
constexpr int kLiveBins = 256;
constexpr int kPairs = 8;
constexpr double kPmdTarget = 1e-2;
constexpr double kPfaLimit = 1e-3;
constexpr double kLossLimit = 0.3;

const StudyCarrier kCarrier = {kNw, kM, kR, kBaseChip, kSidelobe};

uint64_t slot_chip(int slot) { return kCarrier.slot_chip(slot); }

struct Options {
  int trials = 4000;
  int noise_slots = 12000;
  int float_slots = 160;
  double ec_low = -24.5;
  double ec_high = -19.5;
  double ec_step = 0.5;
  uint64_t seed = 2029;
  unsigned threads = 3;
  bool quick = false;
  bool fixed_only = false;
  bool rayleigh = false;
  std::vector<double> shares = {0.5, 0.75};
  // One branch at the operating point, and a pair at the thresholds recommended for pairs of
  // L 16, which are the same
  Setting single = kOperating;
  Setting pair = kOperating;
};

// Variants of one trial: one branch alone, then the pair at each split
struct Variant {
  std::string name;
  bool pair = false;
  double share = 0.5;
};

std::vector<Variant> make_variants(const Options& opt) {
  std::vector<Variant> list = {{"one branch", false, 0.5}};
  for (double share : opt.shares) {
    char buf[64];
    std::snprintf(buf, sizeof(buf), "pair %g:%g", share * 100.0, (1.0 - share) * 100.0);
    list.push_back({buf, true, share});
  }
  return list;
}

// Noise-alone counts of one mode, single carrier or pair
struct NoiseCounts {
  uint64_t slots = 0;
  uint64_t candidates = 0;
  uint64_t dropped = 0;
  uint64_t reports = 0;
  uint64_t report_slots = 0;
  uint64_t context_words = 0;
  uint64_t peak_checks = 0;
  uint64_t peak_mismatches = 0;
  std::vector<uint64_t> live = std::vector<uint64_t>(kLiveBins, 0);
  std::vector<uint32_t> estimates;
  double noise_sum = 0;

  void add(const NoiseCounts& o) {
    slots += o.slots;
    candidates += o.candidates;
    dropped += o.dropped;
    reports += o.reports;
    report_slots += o.report_slots;
    context_words += o.context_words;
    peak_checks += o.peak_checks;
    peak_mismatches += o.peak_mismatches;
    for (int b = 0; b < kLiveBins; ++b) live[b] += o.live[b];
    estimates.insert(estimates.end(), o.estimates.begin(), o.estimates.end());
    noise_sum += o.noise_sum;
  }
};

// One carrier's or one pair's estimate and controller over a noise stream
class NoiseRun {
 public:
  NoiseRun(const Setting& s) : acq_(kCarrier, s, 0), setting_(s) { estimator_.restart(); }

  template <class Stats>
  void slot(int j, const StatGrid& grid, Stats&& stats, NoiseCounts& out) {
    const bool counted = j >= kWarmSlots;
    const uint32_t noise = estimator_.noise();
    acq_.set_noise(noise);
    const size_t ends = acq_.ends.size();
    const uint64_t words = acq_.context_words;
    const uint64_t drops = acq_.dropped;
    acq_.words(j, stats);

    // Search with the thresholds in force at the job start
    const std::vector<Peak> peaks = peak_list(grid, 0, kNumHyps - 1, kSidelobe);
    if (counted && (j % 16) == 0 && estimator_.valid()) {
      ++out.peak_checks;
      if (!candidates_match(grid, scale_4p4(noise, setting_.xi_cpre), kSidelobe, slot_chip(0),
                            kNw)) {
        ++out.peak_mismatches;
      }
    }
    acq_.search(j, peaks, job_max(grid), estimator_.valid());
    const size_t cands = acq_.candidates.size();
    acq_.candidates.clear();
    estimator_.update(grid, noise_params());
    if (!counted) return;
    const uint64_t fresh = acq_.ends.size() - ends;
    ++out.slots;
    out.candidates += cands + (acq_.dropped - drops);
    out.dropped += acq_.dropped - drops;
    out.context_words += acq_.context_words - words;
    out.reports += fresh;
    out.report_slots += fresh ? 1 : 0;
    out.live[size_t(std::min(kLiveBins - 1, acq_.live()))]++;
    out.estimates.push_back(estimator_.noise());
    out.noise_sum += estimator_.noise();
  }

 private:
  Acquisition acq_;
  Setting setting_;
  NoiseEstimator estimator_;
};

// Run one noise stream as a single carrier on the primary branch and as a pair
void run_noise_stream(uint64_t seed, uint16_t gain, int slots, const Options& opt,
                      const Codes& codes, NoiseCounts& single, NoiseCounts& pair,
                      std::atomic<int>& done) {
  NoiseStream stream(kCarrier, seed, gain, 2);
  NoiseRun one(opt.single);
  NoiseRun two(opt.pair);
  for (int j = 0; j < kWarmSlots + slots; ++j) {
    const size_t first = stream.first();
    one.slot(j, search_stats(stream.v(0), first, kNw, kM, codes),
             [&](int h, int sig) {
               return word_stats(stream.v(0), first, h, sig, kNw, kM, codes);
             },
             single);
    two.slot(j, search_stats_pair(stream.v(0), first, stream.v(1), first, kNw, kM, codes),
             [&](int h, int sig) {
               return word_stats_pair(stream.v(0), first, stream.v(1), first, h, sig, kNw, kM,
                                      codes);
             },
             pair);
    stream.advance();
    ++done;
  }
}

// Ec/N0 at the target miss rate with the interval from the 90 % Clopper-Pearson bounds of each
// point, the lower bound of the miss rate giving the low end
struct Requirement {
  double ec = std::nan("");
  double low = std::nan("");
  double high = std::nan("");
};

Requirement requirement(const std::vector<double>& ec, const std::vector<uint64_t>& misses,
                        int trials) {
  std::vector<double> pmd(ec.size());
  std::vector<double> lower(ec.size());
  std::vector<double> upper(ec.size());
  for (size_t p = 0; p < ec.size(); ++p) {
    pmd[p] = double(misses[p]) / trials;
    clopper_pearson(misses[p], uint64_t(trials), 0.90, lower[p], upper[p]);
  }
  Requirement r;
  r.ec = required_ec(ec, pmd, trials, kPmdTarget);
  r.low = required_ec(ec, lower, trials, kPmdTarget);
  r.high = required_ec(ec, upper, trials, kPmdTarget);
  return r;
}

std::string requirement_text(const Requirement& r) {
  char buf[96];
  std::snprintf(buf, sizeof(buf), "%6.2f [%6.2f, %6.2f]", r.ec, r.low, r.high);
  return buf;
}

bool parse_shares(const std::string& text, std::vector<double>& shares) {
  shares.clear();
  size_t at = 0;
  while (at <= text.size()) {
    const size_t comma = text.find(',', at);
    const std::string item = text.substr(at, comma == std::string::npos ? comma : comma - at);
    const size_t colon = item.find(':');
    double share = 0;
    if (colon == std::string::npos) {
      share = std::atof(item.c_str());
    } else {
      const double a = std::atof(item.substr(0, colon).c_str());
      const double b = std::atof(item.substr(colon + 1).c_str());
      if (a + b <= 0) return false;
      share = a / (a + b);
    }
    if (!(share > 0.0 && share <= 1.0)) return false;
    shares.push_back(share);
    if (comma == std::string::npos) break;
    at = comma + 1;
  }
  return !shares.empty();
}

bool parse_xi(const char* text, uint8_t& x) {
  const long v = std::strtol(text, nullptr, 0);
  if (v < 1 || v > 255) return false;
  x = uint8_t(v);
  return true;
}

void usage() {
  std::printf(
      "usage: nd_dualpol_mc [--quick] [--trials N] [--noise-slots N] [--threads N] [--seed S]\n"
      "                     [--ec LOW HIGH STEP] [--splits A:B,...] [--rayleigh] [--fixed]\n"
      "                     [--xi-cpre X] [--xi-ver X] [--xi-cuw X] [--nmd N] [--nearfar N]\n");
}

}  // namespace

int main(int argc, char** argv) {
  Options opt;
  opt.threads = std::max(1u, std::min(3u, std::thread::hardware_concurrency()));
  uint16_t nearfar = 71;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    const bool more = i + 1 < argc;
    if (a == "--quick") {
      opt.quick = true;
      opt.trials = 150;
      opt.noise_slots = 240;
      opt.float_slots = 80;
      opt.ec_low = -24.0;
      opt.ec_high = -21.0;
      opt.ec_step = 1.0;
      opt.threads = std::min(opt.threads, 2u);
    } else if (a == "--trials" && more) {
      opt.trials = std::max(1, std::atoi(argv[++i]));
    } else if (a == "--noise-slots" && more) {
      opt.noise_slots = std::max(kNoiseStreams, std::atoi(argv[++i]));
    } else if (a == "--threads" && more) {
      opt.threads = unsigned(std::max(1, std::atoi(argv[++i])));
    } else if (a == "--seed" && more) {
      opt.seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (a == "--ec" && i + 3 < argc) {
      opt.ec_low = std::atof(argv[++i]);
      opt.ec_high = std::atof(argv[++i]);
      opt.ec_step = std::atof(argv[++i]);
    } else if (a == "--splits" && more && parse_shares(argv[i + 1], opt.shares)) {
      ++i;
    } else if (a == "--rayleigh") {
      opt.rayleigh = true;
    } else if (a == "--fixed") {
      opt.fixed_only = true;
    } else if (a == "--xi-cpre" && more && parse_xi(argv[i + 1], opt.pair.xi_cpre)) {
      ++i;
    } else if (a == "--xi-ver" && more && parse_xi(argv[i + 1], opt.pair.xi_ver)) {
      ++i;
    } else if (a == "--xi-cuw" && more && parse_xi(argv[i + 1], opt.pair.xi_cuw)) {
      ++i;
    } else if (a == "--nmd" && more) {
      opt.pair.nmd = std::max(0, std::atoi(argv[++i]));
    } else if (a == "--nearfar" && more && std::strtol(argv[i + 1], nullptr, 0) >= 0 &&
               std::strtol(argv[i + 1], nullptr, 0) <= kNearfarMax) {
      nearfar = uint16_t(std::strtol(argv[++i], nullptr, 0));
    } else {
      usage();
      return 2;
    }
  }
  if (!(opt.ec_step > 0) || opt.ec_high < opt.ec_low) {
    usage();
    return 2;
  }
  opt.single.nearfar = nearfar;
  opt.pair.nearfar = nearfar;
  const std::vector<Variant> variants = make_variants(opt);
  const size_t count = variants.size();

  const auto t0 = std::chrono::steady_clock::now();
  const Codes codes = make_codes(1);
  std::printf("dualpol: N_W %d, M %d, L %d, R %d, %.2f Mcps, offsets within %.0f Hz, noise %.0f "
              "LSB on each branch, %s split\n",
              kNw, kM, kNw / kM, kR, kChipRate / 1e6, kMaxOffsetHz, kNoiseRms,
              opt.rayleigh ? "Rayleigh" : "fixed");
  std::printf("dualpol: one branch at xi_Cpre %s, xi_ver %s, xi_CUW %s, N_MD %d; pairs at xi_Cpre "
              "%s, xi_ver %s, xi_CUW %s, N_MD %d; NEARFAR %u, EXCLUSION %s, SIDELOBE 0x%02x\n",
              xi_text(opt.single.xi_cpre).c_str(), xi_text(opt.single.xi_ver).c_str(),
              xi_text(opt.single.xi_cuw).c_str(), opt.single.nmd,
              xi_text(opt.pair.xi_cpre).c_str(), xi_text(opt.pair.xi_ver).c_str(),
              xi_text(opt.pair.xi_cuw).c_str(), opt.pair.nmd, nearfar,
              xi_text(kExclusion).c_str(), kSidelobe);
  std::printf("dualpol: level is the mean Ec/N0 per branch, %u threads, seed %llu\n", opt.threads,
              (unsigned long long)opt.seed);

  // Settle the AGC on noise, then freeze it on both branches
  const uint16_t gain = settled_gain(kAgcTarget, opt.seed);
  std::printf("dualpol: AGC gain settled at 0x%04x on noise\n", gain);
  std::fflush(stdout);

  // Run the noise streams and the float noise levels on the worker threads
  NoiseCounts single;
  NoiseCounts pair;
  FloatNoise float_single;
  FloatNoise float_pair;
  {
    std::vector<NoiseCounts> singles(kNoiseStreams);
    std::vector<NoiseCounts> pairs(kNoiseStreams);
    std::atomic<int> done{0};
    const int per = (opt.noise_slots + kNoiseStreams - 1) / kNoiseStreams;
    const int tasks = kNoiseStreams + (opt.fixed_only ? 0 : 2);
    run_noise_tasks("dualpol", opt.threads, tasks, kNoiseStreams * (per + kWarmSlots), done,
                    [&](int k) {
                      if (k >= kNoiseStreams) {
                        const bool both = k == kNoiseStreams + 1;
                        (both ? float_pair : float_single) = float_noise(
                            kCarrier, mix(opt.seed, 12, 0), opt.float_slots, both, codes);
                        return;
                      }
                      run_noise_stream(mix(opt.seed, 11, uint64_t(k)), gain, per, opt, codes,
                                       singles[size_t(k)], pairs[size_t(k)], done);
                    },
                    t0);
    for (int k = 0; k < kNoiseStreams; ++k) {
      single.add(singles[size_t(k)]);
      pair.add(pairs[size_t(k)]);
    }
  }
  std::printf("dualpol: %llu noise word periods, fixed estimate %.1f (one branch) and %.1f "
              "(pair), %.0f s\n",
              (unsigned long long)pair.slots, single.noise_sum / double(single.slots),
              pair.noise_sum / double(pair.slots), seconds_since(t0));
  int status = 0;
  const uint64_t mismatches = single.peak_mismatches + pair.peak_mismatches;
  const uint64_t checks = single.peak_checks + pair.peak_checks;
  if (mismatches || pair.peak_checks == 0) {
    std::printf("dualpol: FAIL, candidate path differs from find_peaks on %llu of %llu jobs\n",
                (unsigned long long)mismatches, (unsigned long long)checks);
    status = 1;
  } else {
    std::printf("dualpol: candidate path equals find_peaks on %llu checked jobs\n",
                (unsigned long long)checks);
  }

  // Preamble trials over the grid of levels, every variant on the same terminal and noise
  std::vector<double> ec;
  for (double e = opt.ec_low; e <= opt.ec_high + 1e-9; e += opt.ec_step) ec.push_back(e);
  const size_t points = ec.size();
  std::vector<std::vector<uint64_t>> miss_fixed(count, std::vector<uint64_t>(points, 0));
  std::vector<std::vector<uint64_t>> miss_float(count, std::vector<uint64_t>(points, 0));
  {
    std::printf("\ndualpol: %d trials at each of %zu levels from %.1f to %.1f dB, %zu variants%s\n",
                opt.trials, points, ec.front(), ec.back(), count,
                opt.fixed_only ? ", fixed point" : "");
    std::fflush(stdout);

    // Misses of one worker's trials, fixed point and float
    struct Misses {
      std::vector<std::vector<uint64_t>> fixed;
      std::vector<std::vector<uint64_t>> flt;
    };
    const std::vector<std::vector<uint64_t>> zero(count, std::vector<uint64_t>(points, 0));
    run_trials(
        "dualpol", opt.threads, uint64_t(points) * uint64_t(opt.trials), t0,
        [&]() { return Misses{zero, zero}; },
        [&](Misses& m, uint64_t k) {
          const size_t p = size_t(k / uint64_t(opt.trials));
          const uint64_t trial = k % uint64_t(opt.trials);
          const uint64_t seed = mix(opt.seed, 13 + p, trial);
          const uint32_t ns = single.estimates[trial % single.estimates.size()];
          const uint32_t np = pair.estimates[trial % pair.estimates.size()];

          // Draw the trial once for each split; one branch alone takes the even one
          std::map<double, std::unique_ptr<PreambleTrial>> by_share;
          for (size_t v = 0; v < count; ++v) {
            const double share = variants[v].share;
            auto it = by_share.find(share);
            if (it == by_share.end()) {
              PowerSplit split;
              split.primary_share = share;
              split.rayleigh = opt.rayleigh;
              it = by_share
                       .emplace(share, std::make_unique<PreambleTrial>(
                                           kCarrier, seed, ec[p], kMaxOffsetHz, gain, codes,
                                           &split))
                       .first;
            }
            PreambleTrial& t = *it->second;
            const bool two = variants[v].pair;
            const Setting& s = two ? opt.pair : opt.single;
            const TrialMode fixed_mode{two, true, 0};
            const uint32_t nf = two ? np : ns;
            m.fixed[v][p] += t.missed(t.search(fixed_mode), s, nf, fixed_mode) ? 1 : 0;
            if (opt.fixed_only) continue;
            const FloatNoise& fn = two ? float_pair : float_single;
            const uint32_t nl = fn.estimates[trial % fn.estimates.size()];
            const TrialMode float_mode{two, false, fn.scale};
            m.flt[v][p] += t.missed(t.search(float_mode), s, nl, float_mode) ? 1 : 0;
          }
        },
        [&](const Misses& m) {
          for (size_t v = 0; v < count; ++v) {
            for (size_t p = 0; p < points; ++p) {
              miss_fixed[v][p] += m.fixed[v][p];
              miss_float[v][p] += m.flt[v][p];
            }
          }
        });
  }

  // Miss rate of every variant at every level
  std::printf("\nMiss rate by level (mean Ec/N0 per branch), fixed point with its 90%% "
              "Clopper-Pearson interval, and floating point\n");
  std::printf("%-10s", "Ec/N0 dB");
  for (const Variant& v : variants) std::printf(" %32s", v.name.c_str());
  std::printf("\n");
  for (size_t p = 0; p < points; ++p) {
    std::printf("%-10.1f", ec[p]);
    for (size_t v = 0; v < count; ++v) {
      double low = 0;
      double high = 0;
      clopper_pearson(miss_fixed[v][p], uint64_t(opt.trials), 0.90, low, high);
      char flt[16];
      std::snprintf(flt, sizeof(flt), "%.2e",
                    opt.fixed_only ? std::nan("") : double(miss_float[v][p]) / opt.trials);
      std::printf(" %8.2e [%8.2e,%8.2e] %8s", double(miss_fixed[v][p]) / opt.trials, low, high,
                  flt);
    }
    std::printf("\n");
  }

  // Level at Pmd 1e-2, the fixed-point loss and the gain over one branch. The interval of a
  // difference spans the two intervals, which overstates it, because the variants share trials.
  std::printf("\nEc/N0 per branch at Pmd 1e-2, with the interval from the 90%% bounds of the "
              "miss rate, and the fixed-point loss and the gain over one branch (fixed point) "
              "with the span of the two intervals\n");
  std::printf("%-12s %26s %26s %22s %22s\n", "variant", "fixed", "float", "loss", "gain");
  std::vector<Requirement> fixed(count);
  std::vector<Requirement> flt(count);
  for (size_t v = 0; v < count; ++v) {
    fixed[v] = requirement(ec, miss_fixed[v], opt.trials);
    flt[v] = requirement(ec, miss_float[v], opt.trials);
  }
  auto difference = [](const Requirement& a, const Requirement& b) {
    char buf[64];
    std::snprintf(buf, sizeof(buf), "%5.2f [%5.2f, %5.2f]", a.ec - b.ec, a.low - b.high,
                  a.high - b.low);
    return std::string(buf);
  };
  for (size_t v = 0; v < count; ++v) {
    std::printf("%-12s %26s %26s %22s %22s\n", variants[v].name.c_str(),
                requirement_text(fixed[v]).c_str(),
                opt.fixed_only ? "not run" : requirement_text(flt[v]).c_str(),
                opt.fixed_only ? "" : difference(fixed[v], flt[v]).c_str(),
                v == 0 ? "" : difference(fixed[0], fixed[v]).c_str());
  }

  // False reports and false contexts on noise alone
  auto noise_line = [&](const char* name, const NoiseCounts& n, int units, int weight) {
    double low = 0;
    double high = 0;
    clopper_pearson(n.report_slots, n.slots, 0.99, low, high);
    const std::vector<double> live = carriers_live(n.live, units);
    std::printf("%-12s %8llu %10.2e %10.2e %10.2e %10.3f %10.3f %8.1f %6d\n", name,
                (unsigned long long)n.reports, double(n.reports) / double(n.slots), low, high,
                double(n.candidates) / double(n.slots), double(n.context_words) / double(n.slots),
                weight * dist_mean(live), weight * dist_quantile(live, 0.999));
    return high;
  };
  std::printf("\nNoise alone, %llu word periods: false reports per word period (per carrier or "
              "pair) with the 99%% Clopper-Pearson interval, false candidates and context words "
              "per word period, and the context weight of false contexts at 16 carriers or %d "
              "pairs (mean and 99.9%%)\n",
              (unsigned long long)pair.slots, kPairs);
  std::printf("%-12s %8s %10s %10s %10s %10s %10s %8s %6s\n", "mode", "reports", "Pfa", "low",
              "upper", "cand/word", "ctx words", "weight", "99.9%");
  noise_line("one branch", single, 2 * kPairs, 1);
  const double pfa_upper = noise_line("pair", pair, kPairs, 2);

  // Targets, judged on the full study only
  std::printf("\n");
  if (opt.quick) {
    std::printf("dualpol: quick run, targets not judged\n");
  } else if (!opt.fixed_only) {
    for (size_t v = 1; v < count; ++v) {
      const double loss = fixed[v].ec - flt[v].ec;
      if (std::isnan(loss)) {
        std::printf("dualpol: FAIL, %s Pmd 1e-2 not bracketed by the grid\n",
                    variants[v].name.c_str());
        status = 1;
      } else {
        std::printf("dualpol: %s fixed-point loss %.2f dB, target at most %.2f dB: %s\n",
                    variants[v].name.c_str(), loss, kLossLimit,
                    loss <= kLossLimit ? "met" : "missed");
        if (loss > kLossLimit) status = 1;
      }
    }
  }
  if (!opt.quick) {
    std::printf("dualpol: pair false reports at most %.2e a word period at the 99%% upper "
                "limit, target at most %.0e: %s\n",
                pfa_upper, kPfaLimit, pfa_upper <= kPfaLimit ? "met" : "missed");
    if (pfa_upper > kPfaLimit) status = 1;
  }

  // The quick run checks that pairs miss fewer preambles than one branch over the grid
  if (opt.quick) {
    for (size_t v = 1; v < count; ++v) {
      uint64_t ones = 0;
      uint64_t twos = 0;
      for (size_t p = 0; p < points; ++p) {
        ones += miss_fixed[0][p];
        twos += miss_fixed[v][p];
      }
      const bool better = twos < ones;
      std::printf("dualpol: %s misses %llu against %llu for one branch over the grid%s\n",
                  variants[v].name.c_str(), (unsigned long long)twos, (unsigned long long)ones,
                  better ? "" : ", FAIL");
      if (!better) status = 1;
    }
  }
  std::printf("\ndualpol: %s in %.0f s\n", status ? "FAIL" : "PASS", seconds_since(t0));
  return status;
}
