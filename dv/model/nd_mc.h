// Monte Carlo study helpers

#ifndef ND_MC_H
#define ND_MC_H

#include <atomic>
#include <chrono>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <mutex>
#include <string>
#include <thread>
#include <tuple>
#include <vector>

#include "nd_channel.h"
#include "nd_mc_acquisition.h"
#include "nd_model.h"

namespace nd {

// Two-sided Clopper-Pearson interval of a binomial proportion
void clopper_pearson(uint64_t hits, uint64_t trials, double confidence, double& low,
                     double& high);

// Gain that the AGC settles at on noise for a target
uint16_t settled_gain(uint8_t target, uint64_t seed);

// Search jobs of a noise stream before its estimate is used
constexpr int kWarmSlots = 48;

// Float statistics in the integer units of the rules, at scale units per float statistic
uint32_t to_units(double t, double scale);
WordStats scale_word(const WordStatsFloat& f, double scale);
StatGrid grid_units(const StatGridFloat& f, double scale);

// Scale that puts the mean statistic of a float search job at kFloatUnit
constexpr double kFloatUnit = 4096.0;
double unit_scale(const StatGridFloat& f);

// Progress line at every twentieth of a study's trials
void trial_progress(const char* study, uint64_t done, uint64_t total,
                    const std::chrono::steady_clock::time_point& start, std::mutex& lock);

// Values v of unquantized samples, requantized at a fixed gain
std::vector<Cint> quantize_raw(const std::vector<Cdouble>& raw, uint16_t gain);

// Ec/N0 at which a miss rate falls to the target, log-linear between grid points, NaN when the
// grid does not bracket it
double required_ec(const std::vector<double>& ec, const std::vector<double>& pmd, int trials,
                   double target);

// Candidates of the studies' peak path equal those of find_peaks on one job
bool candidates_match(const StatGrid& grid, uint32_t th, uint8_t sidelobe, uint64_t start_chip,
                      int nw);

// Distribution of the live contexts of independent carriers, from one carrier's histogram, with
// its mean and quantile
std::vector<double> carriers_live(const std::vector<uint64_t>& hist, int carriers);
double dist_mean(const std::vector<double>& d);
int dist_quantile(const std::vector<double>& d, double q);

// A 4.4 threshold factor as text
std::string xi_text(uint8_t x);

// Unquantized samples of one carrier, or of both branches of a pair, and their values v
// requantized at a fixed gain
class StudySamples {
 public:
  StudySamples(const ChannelConfig& cc, int branches, uint16_t gain);

  // Add a terminal to the one branch, or to both with gains drawn from a split
  void add(const Terminal& t);
  void add(const Terminal& t, const PowerSplit& split);

  // Draw more samples on every branch, or drop the oldest
  void draw(size_t count);
  void drop(size_t count);

  int branches() const { return dual_ ? 2 : 1; }
  size_t size() const { return raw_[0].size(); }
  const std::vector<Cint>& v(int b) const { return v_[b]; }
  const std::vector<Cdouble>& raw(int b) const { return raw_[b]; }

 private:
  uint16_t gain_;
  std::unique_ptr<Channel> single_;
  std::unique_ptr<DualChannel> dual_;
  std::vector<Cdouble> raw_[2];
  std::vector<Cint> v_[2];
};

// Noise alone on one carrier or a pair, a sample window that moves on by a slot. The search and
// the words of the current slot start at first().
class NoiseStream {
 public:
  NoiseStream(const StudyCarrier& carrier, uint64_t seed, uint16_t gain, int branches);

  // Move the window on by one slot
  void advance();

  size_t first() const { return size_t(2 * carrier_.base_chip); }
  const std::vector<Cint>& v(int b = 0) const { return samples_.v(b); }
  const std::vector<Cdouble>& raw(int b = 0) const { return samples_.raw(b); }

 private:
  StudyCarrier carrier_;
  StudySamples samples_;
};

// Float noise level in rule units, from the model's estimator on scaled float statistics of one
// carrier or a pair, the scale taken from the first job
struct FloatNoise {
  double scale = 0;
  std::vector<uint32_t> estimates;
};

FloatNoise float_noise(const StudyCarrier& carrier, uint64_t seed, int slots, bool pair,
                       const Codes& codes);

// Statistics a trial is acquired on: one carrier or the pair, fixed point or float at a scale
struct TrialMode {
  bool pair = false;
  bool fixed = true;
  double scale = 0;
};

// Search of a trial's slots 0 to R-1, the peaks and the largest statistic of each job
struct TrialSearch {
  std::vector<std::vector<Peak>> peaks;
  std::vector<uint32_t> tjob;
};

// One terminal's preamble on one carrier, or on both branches of a pair, at a random
// hypothesis, signature, timing fraction, offset and phase. Its search is taken near the true
// hypothesis, and its words are kept for every setting that reads them.
class PreambleTrial {
 public:
  PreambleTrial(const StudyCarrier& carrier, uint64_t seed, double level_db, double max_offset_hz,
                uint16_t gain, const Codes& codes, const PowerSplit* split = nullptr);

  TrialSearch search(const TrialMode& mode);
  const WordStats& word(int slot, int h, int sig, const TrialMode& mode);

  // Acquire the trial under one setting from its search; returns true on a miss
  bool missed(const TrialSearch& search, const Setting& setting, uint32_t noise,
              const TrialMode& mode, uint64_t* context_words = nullptr);

  // A report at the terminal's signature within two half-chips of its first chip
  bool correct(const Ended& e) const;

 private:
  std::vector<Peak> peaks(int slot, const TrialMode& mode, uint32_t& tjob);
  void extend(int slot);

  StudyCarrier carrier_;
  const Codes& codes_;
  StudySamples samples_;
  std::map<std::tuple<bool, bool, double, int>, WordStats> words_;
  int p_ = 0;
  int sig_ = 0;
  double frac_ = 0;
  int lo_ = 0;
  int hi_ = 0;
  int valid_lo_ = 0;
  int valid_hi_ = 0;
};

// Run the noise tasks 0 to count - 1 on worker threads. The tasks count their search jobs in
// done, and a progress line is printed at every tenth of the total.
void run_noise_tasks(const char* study, unsigned threads, int count, int total,
                     std::atomic<int>& done, const std::function<void(int)>& task,
                     const std::chrono::steady_clock::time_point& start);

// Run trials 0 to total - 1 on worker threads with a progress line. Each worker keeps the totals
// that start() makes, adds its trials to them with trial(), and hands them to finish() under
// one lock when no trial is left.
template <class Start, class Trial, class Finish>
void run_trials(const char* study, unsigned threads, uint64_t total,
                const std::chrono::steady_clock::time_point& start_time, Start start,
                Trial trial, Finish finish) {
  std::atomic<uint64_t> next{0};
  std::atomic<uint64_t> done{0};
  std::mutex lock;
  std::vector<std::thread> pool;
  for (unsigned w = 0; w < threads; ++w) {
    pool.emplace_back([&]() {
      auto mine = start();
      for (uint64_t k = next++; k < total; k = next++) {
        trial(mine, k);
        trial_progress(study, ++done, total, start_time, lock);
      }
      std::lock_guard<std::mutex> guard(lock);
      finish(mine);
    });
  }
  for (std::thread& th : pool) th.join();
}

// Strong-terminal study, nd_mc --strong
int run_strong_study(int argc, char** argv);

// Noise-only runs of the false-alarm test through the block model, written as a case file
int write_false_alarm_case(const std::string& path, unsigned threads, int runs, uint64_t seed);

}  // namespace nd

#endif
