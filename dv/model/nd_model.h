// Noddy-RACH reference model

#ifndef ND_MODEL_H
#define ND_MODEL_H

#include <array>
#include <complex>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <utility>
#include <vector>

namespace nd {

// Block sizes
constexpr int kNumCarriers = 16;
constexpr int kNumSigs = 16;
constexpr int kNumCtx = 64;
constexpr int kNumTombs = 64;
constexpr int kNumHyps = 192;
// Cycles from a search job start to its first statistic, beyond N_W: the pass overhead of 25
// and up to 188 steps of lane stagger, with the FHT and DPDI pipeline
constexpr uint32_t kFirstStatCycles = 25 + 188 + 64;
constexpr int kWindowChips = 96;
constexpr int kMaxCand = 8;
constexpr int kMaxWordChips = 4096;
constexpr int kTableDepth = 32;
constexpr int kTableStride = 128;
constexpr int kAgcBlock = 256;
constexpr int kStatsPerJob = kNumHyps * kNumSigs;

// Complex integer and raw sample
struct Cint {
  int64_t re = 0;
  int64_t im = 0;
};

struct Iq {
  int16_t i = 0;
  int16_t q = 0;
};

using Cdouble = std::complex<double>;

// Statistics of one search job, indexed [h][s]
using StatGrid = std::vector<std::array<uint32_t, kNumSigs>>;
using StatGridFloat = std::vector<std::array<double, kNumSigs>>;

// Integer helpers
int64_t sat32(int64_t x);
uint32_t sat_u32(uint64_t x);

// Generator states at one chip
struct CodeState {
  uint16_t gold_a = 0;
  uint16_t gold_b = 0;
  uint16_t cover = 0;
};

uint16_t gold_a_step(uint16_t s);
uint16_t gold_b_step(uint16_t s);
uint16_t cover_step(uint16_t s);
CodeState code_step(const CodeState& s);
CodeState code_start(uint16_t gold_code);
int gold_bit(const CodeState& s);
int cover_index(const CodeState& s);

// Walsh chip of signature s at phase p, +1 or -1
int walsh(int s, int p);

// Codes of one gateway code, chips 0 to 4095 of a word
struct Codes {
  uint16_t gold_code = 1;
  std::vector<uint8_t> gold_bits;  // b[n], 1 means -1
  std::vector<int8_t> gold;        // g[n] = 1 - 2 b[n]
  std::vector<uint8_t> cover;      // k[n], chip is j^k
  std::array<CodeState, kTableDepth> table{};
};

Codes make_codes(uint16_t gold_code);

// Gold bits of N_W chips for a gateway code
std::vector<uint8_t> gold_bits(uint16_t gold_code, int nw);

// Cover indices of N_W chips
std::vector<uint8_t> cover_indices(int nw);

// Segment-start table, entry j is the state at chip 128 j
std::array<CodeState, kTableDepth> segment_table(uint16_t gold_code);

// Multiply a sample by conj(j^k)
Cint derotate(const Cint& x, int k);
Cdouble derotate(const Cdouble& x, int k);

// Requantization, level u in -8..7 and value v = 2u + 1
int requantize(int x, uint16_t gain);
inline int level_value(int u) { return 2 * u + 1; }

// Pair value, the mean of two sample values, exact for odd parts
inline Cint pair_value(const Cint& a, const Cint& b) {
  return Cint{(a.re + b.re) >> 1, (a.im + b.im) >> 1};
}
inline Cdouble pair_value(const Cdouble& a, const Cdouble& b) { return 0.5 * (a + b); }

// Per-carrier AGC fed one sample at a time
class Agc {
 public:
  void restart(uint16_t gain_init, uint8_t target, bool freeze);

  // Quantize one sample with the gain in force and update the block measure
  void take(const Iq& x, int& u_i, int& u_q);

  uint16_t gain() const { return gain_; }

 private:
  uint16_t gain_ = 0x1000;
  uint16_t gain_init_ = 0x1000;
  uint8_t target_ = 0x50;
  bool freeze_ = false;
  uint32_t acc_ = 0;
  int count_ = 0;
};

// Chip of 16 bits from the four 4-bit levels
uint16_t pack_chip(int even_i, int even_q, int odd_i, int odd_q);

// Ring word write produced by one completed chip
struct RingWrite {
  uint32_t word = 0;                   // ring word index
  uint64_t chip = 0;                   // chip count from the restart
  std::array<uint16_t, 16> data{};     // chip c in entry c
};

// Ring length in chips for a word length
inline int ring_chips(int nw) { return 2 * nw + kWindowChips; }

// One carrier's ingress: AGC, chip packing and ring words
class IngressCarrier {
 public:
  void restart(uint16_t gain_init, uint8_t target, bool freeze, int nw);

  // Take one beat; returns true and fills the write when it completes a chip
  bool beat(const Iq& x, RingWrite& write);

  uint64_t chips() const { return chips_; }
  uint16_t gain() const { return agc_.gain(); }
  bool odd_next() const { return odd_; }

  // Last half-chip values v, index 2a and 2a+1 for chip a
  int8_t last_v_i = 1;
  int8_t last_v_q = 1;

 private:
  Agc agc_;
  int nw_ = 4096;
  bool odd_ = false;
  int even_i_ = 0;
  int even_q_ = 0;
  uint64_t chips_ = 0;
  std::array<uint16_t, 16> open_{};
};

// Block floating point of one hypothesis and segment
struct Bfp {
  std::array<Cint, kNumSigs> mant{};
  int exp = 0;
};

int bfp_exponent(const Cint* z, int count);
int64_t bfp_mantissa(int64_t c, int e);
Bfp normalize16(const std::array<Cint, kNumSigs>& z);
void normalize1(const Cint& z, Cint& mant, int& exp);

// DPDI step S += m_l conj(m_(l-1)) << (e_l + e_(l-1)), saturating
void dpdi_accumulate(Cint& sum, const Cint& cur, int e_cur, const Cint& prev, int e_prev);

// Magnitude approximation, T = hi + lo/4 + lo/8
uint32_t magnitude(const Cint& s);

// Search statistics of one slot, r[first + i] at half-chip 2 S_k + i, read up to
// r[first + 2 N_W + 190]
StatGrid search_stats(const std::vector<Cint>& r, size_t first, int nw, int m,
                      const Codes& codes);

// Statistics of one hypothesis, all 16 signatures
std::array<uint32_t, kNumSigs> search_stats_hyp(const std::vector<Cint>& r, size_t first,
                                                int h, int nw, int m, const Codes& codes);

// DPDI sums of one hypothesis for all 16 signatures, added to sum with the saturation of every
// add. A pass pair runs this on the primary from zero and then on the secondary from the
// primary's sums.
void search_sums_hyp(const std::vector<Cint>& r, size_t first, int h, int nw, int m,
                     const Codes& codes, std::array<Cint, kNumSigs>& sum);

// Search statistics of a pair, |S_primary + S_secondary| with all of the primary's products
// added before the secondary's; each branch reads its own samples from its first
StatGrid search_stats_pair(const std::vector<Cint>& primary, size_t first_primary,
                           const std::vector<Cint>& secondary, size_t first_secondary, int nw,
                           int m, const Codes& codes);
std::array<uint32_t, kNumSigs> search_stats_hyp_pair(const std::vector<Cint>& primary,
                                                     size_t first_primary,
                                                     const std::vector<Cint>& secondary,
                                                     size_t first_secondary, int h, int nw,
                                                     int m, const Codes& codes);

// Verification statistics of one word
struct WordStats {
  uint32_t t_early = 0;
  uint32_t t_ontime = 0;
  uint32_t t_late = 0;
  uint32_t u_early = 0;
  uint32_t u_ontime = 0;
  uint32_t u_late = 0;
  Cint s_ontime;   // word code, on-time DPDI sum
  Cint su_ontime;  // CUW code, on-time DPDI sum
  uint32_t cpre() const;
  uint32_t cuw() const;
};

// r[first + i] at half-chip 2 B_w + i, first must be at least 1, read up to
// r[first + 2 N_W + h]
WordStats word_stats(const std::vector<Cint>& r, size_t first, int h, int sig, int nw, int m,
                     const Codes& codes);

// The six DPDI sums of a word, in the order early, on-time, late of the word code and then of
// the CUW code
constexpr int kWordSums = 6;
using SegmentProducts = std::array<Cint, kWordSums>;

// Shifted products z_l conj(z_(l-1)) of segments 1 to L-1 of one branch's word, in segment order
std::vector<SegmentProducts> word_products(const std::vector<Cint>& r, size_t first, int h,
                                           int sig, int nw, int m, const Codes& codes);

// DPDI sums of a word, taking the products of its one branch or of both with the saturating add
// of the DPDI rule. No reachable partial sum of a pair meets the clamp, so any order of the
// segment ends gives one result.
struct WordSums {
  std::array<Cint, kWordSums> sum{};
  void add(const SegmentProducts& p);
  WordStats stats() const;
};

// Statistics of a paired word, both branches at the same B_w, h and signature
WordStats word_stats_pair(const std::vector<Cint>& primary, size_t first_primary,
                          const std::vector<Cint>& secondary, size_t first_secondary, int h,
                          int sig, int nw, int m, const Codes& codes);

// Floating-point mode, exact arithmetic on unquantized samples
StatGridFloat search_stats_float(const std::vector<Cdouble>& r, size_t first, int nw, int m,
                                 const Codes& codes);
std::array<double, kNumSigs> search_stats_hyp_float(const std::vector<Cdouble>& r,
                                                    size_t first, int h, int nw, int m,
                                                    const Codes& codes);

struct WordStatsFloat {
  double t_early = 0;
  double t_ontime = 0;
  double t_late = 0;
  double u_early = 0;
  double u_ontime = 0;
  double u_late = 0;
  Cdouble s_ontime;
  Cdouble su_ontime;
};

WordStatsFloat word_stats_float(const std::vector<Cdouble>& r, size_t first, int h, int sig,
                                int nw, int m, const Codes& codes);

// Floating-point pairs, the exact sums of both branches added before the magnitude
StatGridFloat search_stats_pair_float(const std::vector<Cdouble>& primary, size_t first_primary,
                                      const std::vector<Cdouble>& secondary,
                                      size_t first_secondary, int nw, int m, const Codes& codes);
std::array<double, kNumSigs> search_stats_hyp_pair_float(const std::vector<Cdouble>& primary,
                                                         size_t first_primary,
                                                         const std::vector<Cdouble>& secondary,
                                                         size_t first_secondary, int h, int nw,
                                                         int m, const Codes& codes);
WordStatsFloat word_stats_pair_float(const std::vector<Cdouble>& primary, size_t first_primary,
                                     const std::vector<Cdouble>& secondary,
                                     size_t first_secondary, int h, int sig, int nw, int m,
                                     const Codes& codes);

// Noise estimate of one carrier
struct NoiseParams {
  uint8_t exclusion = 0x30;   // 4.4
  uint32_t floor = 1;
  int shift = 4;              // NOISE_SHIFT
  uint8_t xi_cpre = 0x30;     // 4.4
  uint8_t xi_cuw = 0x30;      // 4.4
  uint8_t xi_ver = 0x30;      // 4.4
};

class NoiseEstimator {
 public:
  void restart() {
    valid_ = false;
    noise_ = 0;
  }

  // Update with the 3,072 statistics of a job; returns true when the job is quiet
  bool update(const StatGrid& t, const NoiseParams& p);

  bool valid() const { return valid_; }
  uint32_t noise() const { return noise_; }
  uint32_t th_cpre(const NoiseParams& p) const;
  uint32_t th_cuw(const NoiseParams& p) const;
  uint32_t th_ver(const NoiseParams& p) const;

  // Sums of the last update
  uint64_t last_censored = 0;
  uint64_t last_uncensored = 0;
  uint32_t last_excluded = 0;

 private:
  bool valid_ = false;
  uint32_t noise_ = 0;
};

uint32_t noise_mean(uint64_t sum);
uint32_t scale_4p4(uint32_t n, uint8_t factor);

// Ownership entry, a live context or a tombstone
struct Owner {
  bool valid = false;
  int carrier = 0;
  int sig = 0;
  uint32_t pos = 0;
  uint64_t order = 0;         // placement count of a tombstone
};

struct Candidate {
  int carrier = 0;
  int sig = 0;
  int h = 0;
  uint32_t t = 0;
  uint32_t slot = 0;
  uint64_t start_chip = 0;
  uint32_t pos = 0;
};

struct PeakResult {
  std::vector<Candidate> released;  // in release order
  uint32_t dropped = 0;             // beyond eight
  std::vector<int> owner_hits;      // index into the owner list, one per suppression
  std::vector<uint64_t> owner_orders;  // the owner's placement count, one per suppression
};

// Circular distance of two half-chip positions modulo 2 N_W
uint32_t pos_distance(uint32_t a, uint32_t b, int nw);

// Peak rules 1 to 5 and the release order of one job
PeakResult find_peaks(const StatGrid& t, uint32_t th_cpre, bool estimate_valid, uint8_t sidelobe,
                      int carrier, uint32_t slot, uint64_t start_chip, int nw,
                      const std::vector<Owner>& owners);

// Estimator, x and y the 36-bit on-time sum
int16_t cordic_freq(int64_t x, int64_t y);
int16_t timing_value(int h, uint32_t early, uint32_t ontime, uint32_t late);

enum class Ending : uint8_t { kReject = 0, kPti = 1, kMdp = 2 };
enum class Reason : uint8_t {
  kNone = 0,
  kMissed = 1,
  kTimeout = 2,
  kReconfigured = 3,
  kDisabled = 4,
  kDuplicate = 5,
  kDisplaced = 6,
  kNearFar = 7,
  kRunning = 8
};

struct ReportFields {
  uint16_t seq = 0;
  int carrier = 0;
  int sig = 0;
  Ending ending = Ending::kPti;
  uint16_t slot = 0;
  int16_t timing = 0;
  int16_t freq = 0;
  int pw = 0;
  int md = 0;
  int m_code = 0;
  uint32_t cpre = 0;
  uint32_t cuw = 0;
  uint32_t noise = 0;
  uint32_t pos = 0;
  bool pair = false;          // a pair's report, carrier is the primary
};

std::array<uint32_t, 8> pack_report(const ReportFields& f);
ReportFields unpack_report(const std::array<uint32_t, 8>& w);

// Controller context and its word rules
struct Context {
  bool live = false;
  int carrier = 0;
  int sig = 0;
  int h = 0;
  uint32_t slot = 0;
  uint64_t start_chip = 0;    // S_k
  uint64_t created_chip = 0;
  uint32_t pos = 0;
  int nw = 4096;
  int m = 256;
  int r = 8;
  int nmd = 1;
  int pw = 1;
  int md = 0;
  int words_done = 0;
  uint32_t last_cpre = 0;     // latest Cpre statistic, for convergence
  uint32_t cpre_level = 0;
  uint32_t cuw_level = 0;
  uint32_t acc_early = 0;
  uint32_t acc_ontime = 0;
  uint32_t acc_late = 0;
  int64_t acc_re = 0;         // 36-bit signed
  int64_t acc_im = 0;
  uint32_t side_cpre = 0;     // (SIDELOBE * last_cpre) >> 8 at the latest word end
  uint32_t live_cpre = 0;     // Cpre level of the near-far rules, search statistic at first
  uint32_t near_cpre = 0;     // (NEARFAR * live_cpre) >> 12 when the level was set
  uint32_t race = 0;          // race flags its report inherits
  bool paired = false;        // verifies both branches of a pair, carrier is the primary
};

struct WordDecision {
  bool ended = false;
  Ending ending = Ending::kReject;
  Reason reason = Reason::kNone;
  bool passed = false;        // rule 4
};

// Apply rules 1 to 5 for verification word w, update the accumulators and scale the word's
// Cpre statistic by the SIDELOBE in force at the word end. A word that passes rule 4 also sets
// the context's Cpre level, scaled by the NEARFAR in force.
WordDecision apply_word_rules(Context& c, int w, const WordStats& s, uint32_t th_ver,
                              uint32_t th_cuw, uint32_t th_cpre, uint8_t sidelobe,
                              uint16_t nearfar = 0);

// Study option of rule 1, never set by a test. At shift n > 0 rule 1 takes the CUW statistic
// times 2^n against the word's Cpre statistic instead of the CUW statistic itself. Set it before
// any thread starts.
void set_cuw_ratio_shift(int shift);
int cuw_ratio_shift();

// Near-far ratio, (NEARFAR * x) >> 12 in fixed point and NEARFAR * x / 4096 in floating point
uint32_t nearfar_scale(uint32_t x, uint16_t nearfar);
double nearfar_scale(double x, uint16_t nearfar);

// Largest statistic of a search job, Tjob
uint32_t job_max(const StatGrid& t);
double job_max(const StatGridFloat& t);

// Th_search = max(Th_Cpre, NEARFAR-scaled max(Tprev, Lmax))
uint32_t search_threshold(uint32_t th_cpre, uint16_t nearfar, uint32_t tprev, uint32_t lmax);
double search_threshold(double th_cpre, uint16_t nearfar, double tprev, double lmax);

// Set a context's Cpre level and its near-far scaled value, at creation with the search
// statistic
void set_cpre_level(Context& c, uint32_t level, uint16_t nearfar);

// Near-far check of two live contexts of one carrier within 192 half-chips, any signatures;
// bit 0 is set when a ends and bit 1 when b ends
constexpr uint32_t kNearFarSpan = 192;
int nearfar_check(const Context& a, const Context& b);

// The same on floating-point levels
int nearfar_check(double level_a, double level_b, uint16_t nearfar);

// Comparison before a PTI or MDP ending of x: x's level below the near-far value of a live y of
// its carrier within 192 half-chips, which turns the ending into a near-far reject and ends no y
bool nearfar_turns_ending(const Context& x, const Context& y);
bool nearfar_turns_ending(double level_x, double level_y, uint16_t nearfar);

// Convergence of two live contexts after a word end, each scaled at its own latest word end;
// returns the weaker index or -1
int converge(const Context& a, int ia, const Context& b, int ib);

// A context that has missed a word and never passed one
bool displaceable(const Context& c);

// Context for a released candidate: the lowest-numbered free one, else the lowest-numbered
// displaceable one with displace set, else -1
int choose_context(const std::array<Context, kNumCtx>& ctx, bool& displace);

// Live weight, one per single and two per paired context, never above kMaxWeight
constexpr int kMaxWeight = 64;
int context_weight(const Context& c);
int live_weight(const std::array<Context, kNumCtx>& ctx);

// Allocation by weight of a single or paired candidate. When the candidate does not fit, the
// displaceable contexts are displaced lowest-numbered first until it fits, and the candidate
// takes the lowest-numbered free context that results. ctx is -1, with nothing displaced, when
// it cannot fit.
struct Allocation {
  int ctx = -1;
  std::vector<int> displaced;   // in displacement order
};
Allocation choose_by_weight(const std::array<Context, kNumCtx>& ctx, bool paired);

// Tombstone table entry
struct Tombstone {
  bool valid = false;
  int carrier = 0;
  int sig = 0;
  uint32_t pos = 0;
  uint64_t expiry = 0;
  uint64_t created = 0;       // context creation chip
  uint64_t order = 0;         // placement count
  int nw = 4096;
  int r = 8;
  bool live(uint64_t chips) const { return valid && chips <= expiry; }
};

using TombTable = std::array<Tombstone, kNumTombs>;

// Entry for a new tombstone, chips holding each carrier's chip count
int tomb_entry(const TombTable& tombs, const uint64_t* chips);

// Renew each tombstone of a job once, entries given as indices into the table
void renew_tombs(TombTable& tombs, const std::vector<int>& entries, uint64_t now);

// The same, skipping an entry whose placement count is no longer the one that the ownership
// check read (a new tombstone has been placed there since)
void renew_tombs(TombTable& tombs, const std::vector<int>& entries,
                 const std::vector<uint64_t>& orders, uint64_t now);

// Report fields of a PTI or MDP ending
ReportFields ending_report(const Context& c, Ending e, uint32_t noise, uint16_t seq);

// Register fields
struct CarrierConfig {
  bool enable = false;
  int rate = 0;       // 0, 1, 2 for 1.28, 2.56, 5.12 Mcps
  int nw_code = 2;    // 0, 1, 2 for 1024, 2048, 4096
  int m_code = 0;     // 0, 1, 2 for 128, 256, 512
  int r = 8;
  int nmd = 1;
  uint8_t xi_cpre = 0x30;
  uint8_t xi_cuw = 0x30;
  uint8_t xi_ver = 0x30;
  uint8_t agc_target = 0x50;
  bool agc_freeze = false;
  uint16_t agc_gain_init = 0x1000;
  uint16_t window_offset = 0;
  uint16_t nearfar = 0;   // units of 2^-12
  bool pair = false;      // PAIR, this even carrier and the next one form a pair

  int nw() const { return 1024 << nw_code; }
  int m() const { return 128 << m_code; }
  static CarrierConfig from_regs(uint32_t cfg0, uint32_t cfg1, uint32_t cfg2,
                                 uint32_t cfg3 = 0x30);
  uint32_t cfg0() const;
  uint32_t cfg1() const;
  uint32_t cfg2() const;
  uint32_t cfg3() const;
};

// Field legality of a commit; the second form also refuses PAIR on an odd carrier
bool config_legal(const CarrierConfig& c);
bool config_legal(const CarrierConfig& c, int carrier);

// Admission check over the enabled carriers that would result from a commit, cfgs[c] the
// configuration of carrier c. An entry at an even index with PAIR set stands for its pair, one
// carrier of that configuration with the cycles of a pass doubled, and the entry after it, the
// secondary's own configuration, is not used. An unpairing commit is checked with the
// secondary's entry disabled.
bool admission_check(const std::vector<CarrierConfig>& cfgs, uint16_t capacity);
uint64_t admission_load(const std::vector<CarrierConfig>& cfgs, uint64_t* block = nullptr);

struct GlobalConfig {
  bool enable = false;
  uint16_t gold_code = 1;
  uint8_t exclusion = 0x30;
  uint8_t sidelobe = 0x40;
  int noise_shift = 4;
  uint32_t noise_floor = 1;
  uint16_t capacity = 332;
};

// Race flags on model outputs
enum RaceFlag : uint32_t {
  kRaceNone = 0,
  kRaceThreshold = 1u << 0,   // a noise update near the word end could change the decision
  kRaceNoise = 1u << 1,       // the noise field could hold the value before or after a job
  kRaceOrder = 1u << 2,       // order against another carrier's event is not fixed
  kRaceOwnership = 1u << 3,   // a candidate met an ending or tombstone expiry near its release
  kRaceContext = 1u << 4,     // context exhaustion, a displacement near a word end, or a context
                              // number freed near the allocation
  kRaceTimeout = 1u << 5,     // the timeout falls near a word end
  kRaceConverge = 1u << 6,    // a word end of a converging neighbour, or of a context within
                              // the near-far span whose check could go either way, falls near
                              // this one
  kRaceSearch = 1u << 7       // the search reference could take another value: a context event
                              // of the carrier, or the completion or drop of its previous job,
                              // falls near the job start
};

// Records of the transaction-level model
struct JobRecord {
  int carrier = 0;
  uint32_t slot = 0;
  uint64_t start_chip = 0;    // S_k
  uint64_t ready_chip = 0;    // chip count at which the job is complete in the model
  uint64_t beat = 0;          // input beat count at the release
  bool estimate_valid = false;
  uint32_t th_cpre = 0;       // in force at the job start
  uint64_t begin_chip = 0;    // chip count at which the model starts the job
  uint32_t tjob = 0;          // largest statistic of the job
  uint32_t tprev = 0;         // in force at the job start
  uint32_t lmax = 0;          // largest live Cpre level of the carrier at the job start
  uint32_t th_search = 0;     // threshold of peak rule 1
  uint32_t search_moves = 0;  // candidates and owned cells that another reference changes
  uint32_t noise_after = 0;
  bool quiet = false;
  StatGrid t;
  PeakResult peaks;
  uint32_t race = 0;
};

struct WordRecord {
  int ctx = 0;
  int carrier = 0;
  int word = 0;
  uint64_t end_chip = 0;
  WordStats stats;
  uint32_t th_cpre = 0;
  uint32_t th_cuw = 0;
  uint32_t th_ver = 0;        // rule 4
  WordDecision decision;
  uint32_t race = 0;
};

struct EndingRecord {
  int ctx = 0;
  uint64_t beat = 0;
  int carrier = 0;
  int sig = 0;
  uint32_t pos = 0;
  uint64_t chip = 0;
  Ending ending = Ending::kReject;
  Reason reason = Reason::kNone;
  Context context;
  uint32_t race = 0;
};

struct ReportRecord {
  std::array<uint32_t, 8> words{};
  ReportFields fields;
  int ctx = 0;
  uint64_t chip = 0;
  uint64_t beat = 0;          // input beat count at the ending
  uint32_t race = 0;
};

struct CarrierCounters {
  uint32_t detects = 0;
  uint32_t mdps = 0;
  uint32_t rejects = 0;
  uint32_t dropped_hyps = 0;
  uint32_t dropped_cands = 0;
  uint32_t discards = 0;
};

// Transaction-level model of nd_rach_top, driven in the order the block sees its inputs
class Model {
 public:
  Model();

  // Global registers; a new gold code restarts every enabled carrier
  void set_global(const GlobalConfig& g);

  // Commit of one carrier; false when refused for an illegal field, for pairing or by
  // admission. An admitted commit takes effect at the next slot boundary of a running carrier.
  // A restart of a pair takes effect for the primary after its restart beat and for the
  // secondary after its next beat.
  bool commit(int carrier, const CarrierConfig& cfg);
  bool pending(int carrier) const { return carrier_[carrier].pending; }

  // ACTIVE_CFG0[16]: PAIR in force on a primary, or a secondary that has restarted into its pair
  bool paired(int carrier) const { return carrier_[carrier].pair_active; }

  // PAIR_ORDERk of the pair of carriers 2k and 2k+1, ERROR.PAIR_ORDER, and their clears
  uint32_t pair_order(int pair) const { return check_[pair].order; }
  bool pair_order_error() const { return pair_order_error_; }
  void clear_pair_order(int pair) { check_[pair].order = 0; }
  void clear_pair_order_error() { pair_order_error_ = false; }

  // One sample beat and one frame tick, in the block's input order
  void beat(int carrier, const Iq& x);
  void beat_tdata(int carrier, uint32_t tdata);
  void frame_tick();

  // Event timing; a search job completes this many chips after its samples are in
  void set_search_latency(int carrier, uint32_t chips);

  uint32_t search_latency(int carrier) const { return carrier_[carrier].search_latency; }

  // Chip at which the latest job whose samples are in completes, zero when none waits
  uint64_t search_due(int carrier) const;

  // Events closer than this many cycles (counted in beats across carriers) are races.
  // Chips are converted to cycles with GlobalConfig::capacity.
  void set_race_margin(uint32_t cycles) { race_margin_ = cycles; }

  // Outputs in model order
  std::vector<JobRecord> jobs;
  std::vector<WordRecord> words;
  std::vector<EndingRecord> endings;
  std::vector<ReportRecord> reports;
  std::vector<RingWrite> ring_writes[kNumCarriers];
  struct Restart {
    uint64_t beat = 0;  // beats of the carrier before the restart, discarded ones included
    CarrierConfig cfg;
    bool running = false;
  };
  std::vector<Restart> restarts[kNumCarriers];
  bool keep_ring_writes = false;
  bool keep_job_stats = true;

  // State readback
  const CarrierConfig& config(int carrier) const { return carrier_[carrier].cfg; }
  uint32_t noise(int carrier) const { return carrier_[carrier].noise.noise(); }
  bool noise_valid(int carrier) const { return carrier_[carrier].noise.valid(); }
  uint16_t gain(int carrier) const { return carrier_[carrier].ingress.gain(); }
  uint64_t chips(int carrier) const { return carrier_[carrier].ingress.chips(); }
  uint32_t tprev(int carrier) const { return carrier_[carrier].tprev; }
  uint32_t live_max(int carrier) const;
  const CarrierCounters& counters(int carrier) const { return carrier_[carrier].counters; }
  const std::array<Context, kNumCtx>& contexts() const { return ctx_; }
  std::vector<Owner> owners() const;
  const TombTable& tombstones() const { return tomb_; }
  const Codes& codes() const { return codes_; }

  // Apply the renewals of a completed job and allocate its candidates in release order
  void release(int carrier, JobRecord& job);

  // Backdoor loads of controller state for unit tests
  void load_context(int i, const Context& x) {
    const int old = ctx_[i].carrier;
    ctx_[i] = x;
    note_level(old);
    note_level(x.carrier);
  }
  void load_tombstone(int i, const Tombstone& t) { tomb_[i] = t; }

  // Cycles that the passes of one search job of a configuration take, a pair in pass pairs
  uint64_t search_job_cycles(const CarrierConfig& cfg) const;

 private:
  struct PendingJob {
    uint32_t slot = 0;
    uint64_t start_chip = 0;
    bool estimate_valid = false;
    uint32_t th_cpre = 0;
  };

  struct Carrier {
    CarrierConfig cfg;
    bool pending = false;
    CarrierConfig pending_cfg;
    bool running = false;
    IngressCarrier ingress;
    NoiseEstimator noise;
    std::vector<Cint> v;            // half-chip values since the restart
    uint64_t anchor = 0;
    uint32_t next_slot = 0;         // slot whose start is next
    bool slot_in_progress = false;  // cleared by a moved tick
    std::deque<PendingJob> jobs;    // started, waiting for their samples
    uint32_t search_latency = 0;
    bool latency_set = false;
    uint64_t beats = 0;             // every beat of the carrier, discarded ones included
    bool noise_updated = false;
    uint64_t last_noise_chip = 0;   // chip of the latest noise update
    NoiseEstimator prev_noise;
    CarrierCounters counters;

    // Search reference: Tprev with the value it replaced, and Lmax after each change
    uint32_t tprev = 0;
    uint32_t tprev_before = 0;
    uint64_t tprev_chip = 0;
    std::vector<std::pair<uint64_t, uint32_t>> levels;

    // Pairs: ACTIVE_CFG0[16], a restart that waits for the carrier's next beat, and on a
    // primary whether that restart takes the pending commit
    bool pair_active = false;
    bool restart_waits = false;
    bool commit_waits = false;
  };

  // Order-check state of one pair
  enum class Branch : uint8_t { kNone, kPrimary, kSecondary };
  struct PairCheck {
    bool checking = false;
    Branch last = Branch::kNone;
    uint64_t n_primary = 0;
    uint64_t n_secondary = 0;
    uint32_t order = 0;
  };

  void restart_carrier(int c);
  void restart_primary(int c, bool take_commit);
  void restart_secondary(int c);
  bool pair_restart(int c, bool take_commit) const;
  bool in_pair(int c) const;
  uint64_t ready_chips(int c) const;
  void beat_primary(int c, const Iq& x);
  void beat_secondary(int c, const Iq& x);
  void take_beat(int c, const Iq& x);
  void on_chip(int c);
  void run_due(int c);
  void run_job(int c);
  void run_word(int ctx);
  void run_due_words(int c);
  void run_timeouts(int c);
  void end_context(int ctx, Ending e, Reason reason, uint32_t race);
  void note_level(int c);
  uint32_t level_at(int c, uint64_t chip) const;
  uint64_t job_begin(int c, const PendingJob& job) const;
  void search_race(int c, const StatGrid& t, JobRecord& job);
  uint32_t nearfar_race(int i, uint32_t old_level, bool ending);
  bool nearfar_turned(int i) const;
  void run_nearfar(int i, uint32_t race);
  void allocate(int c, const Candidate& cand, JobRecord& job);
  uint32_t displace_race(int chosen) const;
  void flag_recent_releases();
  void flag_job_contexts(const JobRecord& job);
  uint64_t slot_start(const Carrier& k, uint32_t slot) const;
  uint64_t job_due(int c, const PendingJob& job) const;
  uint64_t word_due(const Context& x) const;
  uint32_t margin_chips(int c) const;
  bool tomb_live(const Tombstone& t) const;
  NoiseParams noise_params(int c) const;

  GlobalConfig glb_;
  Codes codes_;
  Carrier carrier_[kNumCarriers];
  PairCheck check_[kNumCarriers / 2];
  bool pair_order_error_ = false;
  bool suppress_commit_ = false;
  bool restart_beat_ = false;
  std::array<Context, kNumCtx> ctx_{};
  TombTable tomb_{};
  std::vector<Candidate> dropped_;   // candidates dropped for want of a context
  uint64_t tomb_order_ = 0;
  uint16_t seq_ = 0;
  uint32_t race_margin_ = 4000;
  uint64_t beat_index_ = 0;
  uint64_t last_end_beat_ = 0;
  bool any_end_ = false;

  // Unexpired tombstones replaced by a new one, with the beat of the replacement
  std::vector<std::pair<Tombstone, uint64_t>> evicted_;
};

// Monte Carlo helpers
double q_quantile(std::vector<double> values, double upper_fraction);
void binomial_interval(uint64_t hits, uint64_t trials, double& low, double& high);

}  // namespace nd

#endif
