// False-alarm limits of the top-level noise-only test

#include <algorithm>
#include <array>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <string>
#include <thread>
#include <vector>

#include "nd_channel.h"
#include "nd_mc.h"
#include "nd_model.h"

namespace nd {

namespace {

// Run shape of top_false_alarm, two carriers at each threshold
constexpr int kRunCarriers = 6;
constexpr int kRunSlots = 12;
constexpr uint8_t kRunXi[3] = {0x44, 0x4c, 0x58};
constexpr uint8_t kRunXiCuw = 0xf0;
constexpr uint8_t kRunXiVer = 0xf0;
constexpr int kRunR = 4;
constexpr int kRunNmd = 0;
constexpr uint16_t kRunGain = 0x190;
constexpr double kRunNoiseRms = 64.0;
constexpr double kPrediction = 0.999;

CarrierConfig run_config(int carrier) {
  CarrierConfig c;
  c.enable = true;
  c.rate = 2;
  c.nw_code = 0;
  c.m_code = 1;
  c.r = kRunR;
  c.nmd = kRunNmd;
  c.xi_cpre = kRunXi[carrier / 2];
  c.xi_cuw = kRunXiCuw;
  c.xi_ver = kRunXiVer;
  c.agc_gain_init = kRunGain;
  return c;
}

uint64_t run_seed(uint64_t seed, int run, int carrier) {
  uint64_t x = (seed + 0x51ed27ull) * 0x9e3779b97f4a7c15ull;
  x ^= (uint64_t(run) + 1) * 0xbf58476d1ce4e5b9ull + uint64_t(carrier) * 0x94d049bb133111ebull;
  x ^= x >> 29;
  return x | (uint64_t(1) << 62);
}

// Candidates and reports of one run through the block model, per threshold
struct RunCount {
  std::array<uint32_t, 3> candidates{};
  std::array<uint32_t, 3> reports{};
  std::array<uint32_t, 3> passed{};   // verification words that passed rule 4
  std::array<uint32_t, 3> words{};
};

RunCount one_run(uint64_t seed, int run) {
  Model model;
  model.keep_job_stats = false;
  GlobalConfig g;
  model.set_global(g);
  for (int c = 0; c < kRunCarriers; ++c) model.commit(c, run_config(c));
  g.enable = true;
  model.set_global(g);

  // Stream the carriers' noise beat by beat, round robin
  const size_t beats = size_t(2 * (kRunSlots * 1024 + 40));
  std::vector<std::vector<Iq>> samples(kRunCarriers);
  for (int c = 0; c < kRunCarriers; ++c) {
    ChannelConfig cc;
    cc.chip_rate = 5.12e6;
    cc.noise_rms = kRunNoiseRms;
    cc.nw = 1024;
    cc.seed = run_seed(seed, run, c);
    Channel ch(cc);
    samples[c] = ch.next(beats);
  }
  for (size_t i = 0; i < beats; ++i) {
    for (int c = 0; c < kRunCarriers; ++c) model.beat(c, samples[c][i]);
  }

  RunCount count;
  for (const JobRecord& job : model.jobs) {
    count.candidates[job.carrier / 2] += uint32_t(job.peaks.released.size()) + job.peaks.dropped;
  }
  for (const ReportRecord& r : model.reports) ++count.reports[r.fields.carrier / 2];
  for (const WordRecord& w : model.words) {
    ++count.words[w.carrier / 2];
    if (w.decision.passed) ++count.passed[w.carrier / 2];
  }
  return count;
}

double log_beta(double a, double b) { return std::lgamma(a) + std::lgamma(b) - std::lgamma(a + b); }

// Continued fraction of the regularized incomplete beta function
double beta_fraction(double a, double b, double x) {
  const double tiny = 1e-300;
  double c = 1.0;
  double d = 1.0 - (a + b) * x / (a + 1.0);
  if (std::fabs(d) < tiny) d = tiny;
  d = 1.0 / d;
  double f = d;
  for (int m = 1; m < 10000; ++m) {
    const double m2 = 2.0 * m;
    double num = m * (b - m) * x / ((a + m2 - 1.0) * (a + m2));
    d = 1.0 + num * d;
    if (std::fabs(d) < tiny) d = tiny;
    c = 1.0 + num / c;
    if (std::fabs(c) < tiny) c = tiny;
    d = 1.0 / d;
    f *= d * c;
    num = -(a + m) * (a + b + m) * x / ((a + m2) * (a + m2 + 1.0));
    d = 1.0 + num * d;
    if (std::fabs(d) < tiny) d = tiny;
    c = 1.0 + num / c;
    if (std::fabs(c) < tiny) c = tiny;
    d = 1.0 / d;
    const double step = d * c;
    f *= step;
    if (std::fabs(step - 1.0) < 1e-14) break;
  }
  return f;
}

double beta_regularized(double a, double b, double x) {
  if (x <= 0) return 0;
  if (x >= 1) return 1;
  const double front = std::exp(a * std::log(x) + b * std::log1p(-x) - log_beta(a, b));
  if (x < (a + 1.0) / (a + b + 2.0)) return front * beta_fraction(a, b, x) / a;
  return 1.0 - front * beta_fraction(b, a, 1.0 - x) / b;
}

// x at which the regularized incomplete beta function reaches p
double beta_quantile(double a, double b, double p) {
  double lo = 0;
  double hi = 1;
  for (int i = 0; i < 200; ++i) {
    const double mid = 0.5 * (lo + hi);
    if (beta_regularized(a, b, mid) < p) {
      lo = mid;
    } else {
      hi = mid;
    }
  }
  return 0.5 * (lo + hi);
}

}  // namespace

void clopper_pearson(uint64_t hits, uint64_t trials, double confidence, double& low,
                     double& high) {
  const double alpha = 1.0 - confidence;
  const double k = double(hits);
  const double n = double(trials);
  low = hits == 0 ? 0.0 : beta_quantile(k, n - k + 1.0, alpha / 2);
  high = hits >= trials ? 1.0 : beta_quantile(k + 1.0, n - k, 1.0 - alpha / 2);
}

int write_false_alarm_case(const std::string& path, unsigned threads, int runs, uint64_t seed) {
  std::printf("fa: %d noise-only runs of %d carriers, %d slots, N_W 1024, M 256, R %d, N_MD %d\n",
              runs, kRunCarriers, kRunSlots, kRunR, kRunNmd);
  std::vector<RunCount> counts(static_cast<size_t>(runs));
  std::atomic<int> next{0};
  std::atomic<int> done{0};
  std::vector<std::thread> pool;
  for (unsigned w = 0; w < threads; ++w) {
    pool.emplace_back([&]() {
      for (int r = next++; r < runs; r = next++) {
        counts[size_t(r)] = one_run(seed, r);
        const int d = ++done;
        if (d % std::max(1, runs / 10) == 0) {
          std::printf("fa: %d of %d runs\n", d, runs);
          std::fflush(stdout);
        }
      }
    });
  }
  for (std::thread& t : pool) t.join();

  FILE* out = std::fopen(path.c_str(), "w");
  if (!out) {
    std::printf("fa: FAIL, cannot write %s\n", path.c_str());
    return 1;
  }
  const int jobs = kRunSlots - 2;
  std::fprintf(out, "# False-alarm limits of top_false_alarm, written by make fa-case\n");
  std::fprintf(out, "# Noise only, %d runs of the block model, N_W 1024, M 256, 5.12 Mcps, R %d, "
                    "N_MD %d, XI_CUW 0x%02x, XI_VER 0x%02x, AGC_GAIN_INIT 0x%03x, noise %.0f LSB "
                    "rms\n",
               runs, kRunR, kRunNmd, kRunXiCuw, kRunXiVer, kRunGain, kRunNoiseRms);
  std::fprintf(out, "# count is the candidates of jobs 1 to %d of two carriers (DETECTS + MDPS + "
                    "REJECTS + DROPPED_CANDS)\n",
               jobs);
  std::fprintf(out, "# rate is per job and carrier with its 99%% interval, count_low and "
                    "count_high hold %.1f%% of the runs\n",
               100 * kPrediction);
  std::fprintf(out, "# xi_ver, the last field of the run line, applies to every carrier\n");
  std::fprintf(out, "run carriers %d slots %d r %d nmd %d xi_cuw %d gain %d xi_ver %d\n",
               kRunCarriers, kRunSlots, kRunR, kRunNmd, kRunXiCuw, kRunGain, kRunXiVer);
  int status = 0;
  for (int x = 0; x < 3; ++x) {
    std::vector<uint32_t> c(static_cast<size_t>(runs));
    double sum = 0;
    double sum_sq = 0;
    uint64_t reports = 0;
    uint64_t passed = 0;
    uint64_t words = 0;
    for (int r = 0; r < runs; ++r) {
      c[size_t(r)] = counts[size_t(r)].candidates[size_t(x)];
      reports += counts[size_t(r)].reports[size_t(x)];
      passed += counts[size_t(r)].passed[size_t(x)];
      words += counts[size_t(r)].words[size_t(x)];
      sum += c[size_t(r)];
      sum_sq += double(c[size_t(r)]) * c[size_t(r)];
    }
    std::sort(c.begin(), c.end());
    const double mean = sum / runs;
    const double sd = std::sqrt(std::max(0.0, sum_sq / runs - mean * mean));
    const double per = 2.0 * jobs;
    const double half = 2.576 * sd / std::sqrt(double(runs));
    const size_t tail = size_t(std::floor(runs * (1.0 - kPrediction) / 2));
    const uint32_t low = c[tail];
    const uint32_t high = c[size_t(runs) - 1 - tail];
    std::fprintf(out, "threshold xi_cpre %d carriers %d %d rate %.5f rate_low %.5f rate_high %.5f "
                      "count_low %u count_high %u\n",
                 kRunXi[x], 2 * x, 2 * x + 1, mean / per, (mean - half) / per,
                 (mean + half) / per, low, high);
    std::printf("fa: XI_CPRE 0x%02x, %.4f candidates per job and carrier [%.4f, %.4f], run count "
                "%u to %u (mean %.1f)\n",
                kRunXi[x], mean / per, (mean - half) / per, (mean + half) / per, low, high, mean);
    std::printf("fa: XI_CPRE 0x%02x, %llu reports in %d runs, %llu of %llu verification words "
                "passed rule 4\n",
                kRunXi[x], (unsigned long long)reports, runs, (unsigned long long)passed,
                (unsigned long long)words);
    if (high == 0 || low == high) status = 1;
  }
  std::fclose(out);
  std::printf("fa: %s, wrote %s\n", status ? "FAIL, interval empty" : "PASS", path.c_str());
  return status;
}

}  // namespace nd
