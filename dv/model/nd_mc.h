// Monte Carlo study helpers

#ifndef ND_MC_H
#define ND_MC_H

#include <chrono>
#include <cstdint>
#include <mutex>
#include <string>
#include <vector>

#include "nd_model.h"

namespace nd {

// Two-sided Clopper-Pearson interval of a binomial proportion
void clopper_pearson(uint64_t hits, uint64_t trials, double confidence, double& low,
                     double& high);

// Gain that the AGC settles at on noise for a target
uint16_t settled_gain(uint8_t target, uint64_t seed);

// Float statistics in the integer units of the rules, at scale units per float statistic
uint32_t to_units(double t, double scale);
WordStats scale_word(const WordStatsFloat& f, double scale);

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

// Strong-terminal study, nd_mc --strong
int run_strong_study(int argc, char** argv);

// Noise-only runs of the false-alarm test through the block model, written as a case file
int write_false_alarm_case(const std::string& path, unsigned threads, int runs, uint64_t seed);

}  // namespace nd

#endif
