// Fixed-point loss of the search statistic

#include <algorithm>
#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "nd_channel.h"
#include "nd_model.h"

using namespace nd;

namespace {

constexpr int kNw = 4096;
constexpr int kM = 256;
constexpr double kNoiseRms = 64.0;
constexpr uint8_t kAgcTarget = 0x50;
constexpr size_t kJobSamples = 2 * kNw + kNumHyps;

struct Options {
  int trials = 20000;
  int noise_jobs = 400;
  double ec_low = -24.0;
  double ec_high = -16.0;
  double ec_step = 0.5;
  uint64_t seed = 2027;
  bool offsets = false;      // fractional timing and frequency offset per trial
};

std::vector<Cint> quantize(const std::vector<Iq>& x, uint16_t gain) {
  std::vector<Cint> v(x.size());
  for (size_t i = 0; i < x.size(); ++i) {
    v[i].re = level_value(requantize(x[i].i, gain));
    v[i].im = level_value(requantize(x[i].q, gain));
  }
  return v;
}

double seconds_since(const std::chrono::steady_clock::time_point& t0) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
}

// Ec/N0 at which the miss rate falls to the target, log-linear between grid points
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

}  // namespace

int main(int argc, char** argv) {
  Options opt;
  unsigned threads = std::max(1u, std::min(8u, std::thread::hardware_concurrency()));
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    if (a == "--quick") {
      opt.trials = 1000;
      opt.noise_jobs = 40;
      opt.ec_low = -22.0;
      opt.ec_high = -16.5;
    } else if (a == "--offsets") {
      opt.offsets = true;
    } else if (a == "--trials" && i + 1 < argc) {
      opt.trials = std::atoi(argv[++i]);
    } else if (a == "--noise-jobs" && i + 1 < argc) {
      opt.noise_jobs = std::atoi(argv[++i]);
    } else if (a == "--threads" && i + 1 < argc) {
      threads = unsigned(std::max(1, std::atoi(argv[++i])));
    } else if (a == "--seed" && i + 1 < argc) {
      opt.seed = std::strtoull(argv[++i], nullptr, 0);
    } else {
      std::printf("usage: nd_mc [--quick] [--offsets] [--trials N] [--noise-jobs N] [--threads N] [--seed S]\n");
      return 2;
    }
  }
  const auto t0 = std::chrono::steady_clock::now();
  const Codes codes = make_codes(1);
  std::printf("mc: N_W %d, M %d, L %d, noise %.0f LSB rms, %d trials a point, %d+%d noise jobs\n",
              kNw, kM, kNw / kM, kNoiseRms, opt.trials, opt.noise_jobs, opt.noise_jobs);
  std::printf("mc: %s\n", opt.offsets ? "timing fraction 0 to 1 half-chip, offset within 3 kHz at "
                                          "5.12 Mcps, larger statistic of h and h+1"
                                        : "timing on the half-chip grid, no frequency offset");

  // Settle the AGC on noise, then freeze it
  uint16_t gain = 0;
  {
    ChannelConfig cc;
    cc.noise_rms = kNoiseRms;
    cc.seed = opt.seed;
    Channel ch(cc);
    Agc agc;
    agc.restart(0x1000, kAgcTarget, false);
    const std::vector<Iq> x = ch.next(kAgcBlock * 600);
    int ui = 0;
    int uq = 0;
    for (const Iq& s : x) agc.take(s, ui, uq);
    gain = agc.gain();
  }
  std::printf("mc: AGC gain settled at 0x%04x on noise (target 5.0)\n", gain);

  // Collect noise-only statistics, one set for thresholds and one to check them
  std::vector<double> train_fixed;
  std::vector<double> train_float;
  std::vector<double> check_fixed;
  std::vector<double> check_float;
  double mean_fixed = 0;
  double mean_float = 0;
  for (int set = 0; set < 2; ++set) {
    for (int job = 0; job < opt.noise_jobs; ++job) {
      ChannelConfig cc;
      cc.noise_rms = kNoiseRms;
      cc.nw = kNw;
      cc.seed = opt.seed * 1000003ull + uint64_t(set) * 7777777ull + uint64_t(job) + 1;
      Channel ch(cc);
      const std::vector<Cdouble> raw = ch.next_float(kJobSamples);
      const std::vector<Cint> v = quantize(Channel::to_iq(raw), gain);
      const StatGrid fx = search_stats(v, 0, kNw, kM, codes);
      const StatGridFloat fl = search_stats_float(raw, 0, kNw, kM, codes);
      std::vector<double>& dst_fixed = set == 0 ? train_fixed : check_fixed;
      std::vector<double>& dst_float = set == 0 ? train_float : check_float;
      for (int h = 0; h < kNumHyps; ++h) {
        for (int s = 0; s < kNumSigs; ++s) {
          dst_fixed.push_back(double(fx[h][s]));
          dst_float.push_back(fl[h][s]);
          if (set == 0) {
            mean_fixed += fx[h][s];
            mean_float += fl[h][s];
          }
        }
      }
    }
    std::printf("mc: noise set %d done, %.1f s\n", set, seconds_since(t0));
  }
  mean_fixed /= double(train_fixed.size());
  mean_float /= double(train_float.size());

  // Thresholds for each false-alarm rate and their check on the second set
  const std::vector<double> pfa_targets = {1e-2, 1e-3, 1e-4};
  std::vector<double> th_fixed;
  std::vector<double> th_float;
  std::printf("\nFalse-alarm rate per statistic (%zu training, %zu check statistics)\n",
              train_fixed.size(), check_fixed.size());
  std::printf("%-8s %-6s %12s %8s %10s %22s\n", "Pfa", "mode", "threshold", "xi", "measured",
              "95% interval");
  for (double pfa : pfa_targets) {
    for (int mode = 0; mode < 2; ++mode) {
      const std::vector<double>& train = mode == 0 ? train_fixed : train_float;
      const std::vector<double>& test = mode == 0 ? check_fixed : check_float;
      const double th = q_quantile(train, pfa);
      uint64_t hits = 0;
      for (double x : test) hits += x > th ? 1 : 0;
      double low = 0;
      double high = 0;
      binomial_interval(hits, test.size(), low, high);
      const double xi = th / (mode == 0 ? mean_fixed : mean_float);
      std::printf("%-8.0e %-6s %12.1f %8.3f %10.2e   [%.2e, %.2e]%s\n", pfa,
                  mode == 0 ? "fixed" : "float", th, xi, double(hits) / test.size(), low, high,
                  (pfa >= low && pfa <= high) ? "" : "  target outside");
      (mode == 0 ? th_fixed : th_float).push_back(th);
    }
  }

  // Statistic at the true hypothesis and signature over an Ec/N0 grid
  std::vector<double> ec;
  for (double e = opt.ec_low; e <= opt.ec_high + 1e-9; e += opt.ec_step) ec.push_back(e);
  std::vector<std::vector<double>> det_fixed(ec.size());
  std::vector<std::vector<double>> det_float(ec.size());
  auto run_point = [&](size_t p) {
    for (int trial = 0; trial < opt.trials; ++trial) {
      // Draw the trial's hypothesis, signature and phase from its own seed
      const uint64_t seed = opt.seed * 2000003ull + uint64_t(p) * 100000007ull + uint64_t(trial);
      std::mt19937_64 pick(seed ^ 0x5a5a5a5a5a5a5a5aull);
      const int h = int(pick() % (opt.offsets ? kNumHyps - 1 : kNumHyps));
      const int sig = int(pick() % kNumSigs);
      const double phase = double(pick() % 65536) / 65536.0 * 2.0 * 3.14159265358979323846;
      const double frac = opt.offsets ? double(pick() % 1024) / 1024.0 : 0.0;
      const double freq = opt.offsets ? (double(pick() % 6001) - 3000.0) : 0.0;
      ChannelConfig cc;
      cc.noise_rms = kNoiseRms;
      cc.nw = kNw;
      cc.seed = seed;
      Channel ch(cc);
      Terminal t;
      t.sig = sig;
      t.start_half = h + frac;
      t.freq_hz = freq;
      t.ec_n0_db = ec[p];
      t.phase = phase;
      t.words = 1;
      t.cuw = false;
      ch.add(t);
      const std::vector<Cdouble> raw = ch.next_float(kJobSamples);
      const std::vector<Cint> v = quantize(Channel::to_iq(raw), gain);
      double fixed = double(search_stats_hyp(v, 0, h, kNw, kM, codes)[sig]);
      double floating = search_stats_hyp_float(raw, 0, h, kNw, kM, codes)[sig];

      // A fractional start puts the full chip at h+1, so take the better of the two
      if (opt.offsets) {
        fixed = std::max(fixed, double(search_stats_hyp(v, 0, h + 1, kNw, kM, codes)[sig]));
        floating = std::max(floating, search_stats_hyp_float(raw, 0, h + 1, kNw, kM, codes)[sig]);
      }
      det_fixed[p].push_back(fixed);
      det_float[p].push_back(floating);
    }
  };

  // Run the grid points on worker threads; results do not depend on the thread count
  std::printf("\nmc: detection trials on %u threads\n", threads);
  std::atomic<size_t> next{0};
  std::vector<std::thread> pool;
  for (unsigned w = 0; w < threads; ++w) {
    pool.emplace_back([&]() {
      for (size_t p = next++; p < ec.size(); p = next++) run_point(p);
    });
  }
  for (std::thread& th : pool) th.join();
  std::printf("mc: %zu points done, %.1f s\n", ec.size(), seconds_since(t0));

  // Miss rate per point and the Ec/N0 for Pmd = 1e-2
  int status = 0;
  for (size_t k = 0; k < pfa_targets.size(); ++k) {
    std::vector<double> pmd_fixed(ec.size());
    std::vector<double> pmd_float(ec.size());
    std::printf("\nMiss rate at Pfa %.0e\n%-10s %10s %10s\n", pfa_targets[k], "Ec/N0 dB", "fixed",
                "float");
    for (size_t p = 0; p < ec.size(); ++p) {
      int miss_fixed = 0;
      int miss_float = 0;
      for (double x : det_fixed[p]) miss_fixed += x > th_fixed[k] ? 0 : 1;
      for (double x : det_float[p]) miss_float += x > th_float[k] ? 0 : 1;
      pmd_fixed[p] = double(miss_fixed) / opt.trials;
      pmd_float[p] = double(miss_float) / opt.trials;
      std::printf("%-10.1f %10.4f %10.4f\n", ec[p], pmd_fixed[p], pmd_float[p]);
    }
    const double e_fixed = required_ec(ec, pmd_fixed, opt.trials, 1e-2);
    const double e_float = required_ec(ec, pmd_float, opt.trials, 1e-2);
    const double loss = e_fixed - e_float;
    std::printf("Pfa %.0e: Ec/N0 for Pmd 1e-2 is %.2f dB fixed, %.2f dB float, loss %.2f dB "
                "(target 0.30 dB)\n",
                pfa_targets[k], e_fixed, e_float, loss);
    if (std::isnan(loss)) {
      std::printf("mc: FAIL, Pmd 1e-2 not bracketed by the grid\n");
      status = 1;
    } else if (k == 1 && loss > 0.3) {
      std::printf("mc: FAIL, loss above 0.30 dB\n");
      status = 1;
    }
  }
  std::printf("\nmc: %s in %.1f s\n", status ? "FAIL" : "PASS", seconds_since(t0));
  return status;
}
