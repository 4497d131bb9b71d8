// Search path testbench

#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_search.h"
#include "nd_channel.h"
#include "nd_model.h"
#include "verilated.h"

namespace {

constexpr int kCarriers = 16;
constexpr int kSigs = 16;
constexpr int kHyps = 192;
constexpr int kWindow = 96;

// A new run's first job waits for N_W + 95 chips, far longer than this many cycles
constexpr uint64_t kOldRunSpan = 2000;

// Kinds of pass issued in the cycle of a restart
constexpr int kFirstPass = 1;
constexpr int kLaterPass = 2;
constexpr int kSecondaryPass = 4;

// Small deterministic generator
struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed * 0x9e3779b97f4a7c15ull + 1) {}
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  double uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }
  int below(int n) { return static_cast<int>(next() % static_cast<uint64_t>(n)); }
  double gauss() {
    double u1 = uniform();
    double u2 = uniform();
    if (u1 < 1e-300) u1 = 1e-300;
    return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
  }
};

// Independent golden of the search statistic
namespace golden {

struct Cx {
  int64_t re = 0;
  int64_t im = 0;
};

uint16_t step_a(uint16_t s) {
  uint16_t fb = (s ^ (s >> 1) ^ (s >> 3) ^ (s >> 4)) & 1;
  return static_cast<uint16_t>((s >> 1) | (fb << 12));
}

uint16_t step_b(uint16_t s) {
  uint16_t fb = (s ^ (s >> 4) ^ (s >> 5) ^ (s >> 7) ^ (s >> 9) ^ (s >> 10)) & 1;
  return static_cast<uint16_t>((s >> 1) | (fb << 12));
}

// Gold chips as +1 or -1 from chip 0
std::vector<int> gold_chips(uint16_t code, int count) {
  std::vector<int> g(count);
  uint16_t a = 1;
  uint16_t b = code;
  for (int n = 0; n < count; ++n) {
    g[n] = ((a ^ b) & 1) ? -1 : 1;
    a = step_a(a);
    b = step_b(b);
  }
  return g;
}

int walsh(int s, int p) { return (__builtin_popcount(s & p) & 1) ? -1 : 1; }

int64_t sat32(int64_t x) {
  if (x > 2147483647LL) return 2147483647LL;
  if (x < -2147483648LL) return -2147483648LL;
  return x;
}

int exponent(const std::array<Cx, kSigs>& z) {
  for (int e = 0;; ++e) {
    bool fits = true;
    int64_t hi = 127LL << e;
    int64_t lo = -(128LL << e);
    for (const Cx& v : z) {
      if (v.re > hi || v.re < lo || v.im > hi || v.im < lo) fits = false;
    }
    if (fits) return e;
  }
}

int64_t mantissa(int64_t c, int e) {
  int64_t half = e > 0 ? (1LL << (e - 1)) : 0;
  int64_t x = c + half;
  return x >= 0 ? (x >> e) : -((-x + (1LL << e) - 1) >> e);
}

uint32_t magnitude(const Cx& s) {
  uint64_t a = static_cast<uint64_t>(s.re < 0 ? -s.re : s.re);
  uint64_t b = static_cast<uint64_t>(s.im < 0 ? -s.im : s.im);
  uint64_t hi = a > b ? a : b;
  uint64_t lo = a > b ? b : a;
  uint64_t t = hi + (lo >> 2) + (lo >> 3);
  return t > 0xffffffffULL ? 0xffffffffu : static_cast<uint32_t>(t);
}

// Pair value of chip n at hypothesis h, exact because both samples are odd
Cx pair(const std::vector<Cx>& r, int n, int h) {
  const Cx& a = r[2 * n + h];
  const Cx& b = r[2 * n + h + 1];
  return Cx{(a.re + b.re) / 2, (a.im + b.im) / 2};
}

// r[i] is the sample value at half-chip 2 S_k + i. A pair gives two branches, whose DPDI
// products go into one sum with no product formed across them.
std::vector<std::array<uint32_t, kSigs>> stats(const std::vector<const std::vector<Cx>*>& branches,
                                               int nw, int m, const std::vector<int>& g) {
  std::vector<std::array<uint32_t, kSigs>> out(kHyps);
  int segments = nw / m;
  for (int h = 0; h < kHyps; ++h) {
    std::array<Cx, kSigs> sum{};
    for (const std::vector<Cx>* branch : branches) {
      const std::vector<Cx>& r = *branch;
      std::array<Cx, kSigs> prev_m{};
      int prev_e = 0;
      for (int l = 0; l < segments; ++l) {
        std::array<Cx, 16> phase{};
        for (int n = l * m; n < (l + 1) * m; ++n) {
          const Cx x = pair(r, n, h);
          phase[n % 16].re += x.re * g[n];
          phase[n % 16].im += x.im * g[n];
        }
        std::array<Cx, kSigs> z{};
        for (int s = 0; s < kSigs; ++s) {
          for (int p = 0; p < 16; ++p) {
            z[s].re += walsh(s, p) * phase[p].re;
            z[s].im += walsh(s, p) * phase[p].im;
          }
        }
        int e = exponent(z);
        std::array<Cx, kSigs> mant{};
        for (int s = 0; s < kSigs; ++s) {
          mant[s].re = mantissa(z[s].re, e);
          mant[s].im = mantissa(z[s].im, e);
        }
        if (l > 0) {
          for (int s = 0; s < kSigs; ++s) {
            int64_t a = mant[s].re, b = mant[s].im, c = prev_m[s].re, d = prev_m[s].im;
            int64_t dre = a * c + b * d;
            int64_t dim = b * c - a * d;
            int64_t scale = 1LL << (e + prev_e);
            sum[s].re = sat32(sum[s].re + dre * scale);
            sum[s].im = sat32(sum[s].im + dim * scale);
          }
        }
        prev_m = mant;
        prev_e = e;
      }
    }
    for (int s = 0; s < kSigs; ++s) out[h][s] = magnitude(sum[s]);
  }
  return out;
}

}  // namespace golden

// One preamble word placed in the sample stream
struct Preamble {
  int slot;
  int h;
  int sig;
  double amplitude;
  double freq;  // cycles per chip
};

struct CarrierSetup {
  bool enable = false;
  bool pair = false;           // on carrier 2k, pairs it with 2k+1
  int lag = 1;                 // cycles the secondary's chips follow the primary's
  double share = 0.5;          // mean share of a terminal's power on the primary
  int rate = 2;
  int nw_code = 0;
  int m_code = 1;
  int offset = 0;
  int chip_period = 16;  // simulation cycles per chip
  double noise = 3.0;
  std::vector<Preamble> preambles;
};

struct Carrier {
  CarrierSetup setup;
  bool secondary = false;
  int nw = 1024;
  int m = 256;
  int ring_len = 0;
  std::vector<uint16_t> chips;
  std::vector<uint16_t> ring;
  uint32_t written = 0;
  uint64_t next_due = 0;
  int next_slot = 0;
};

struct Job {
  bool live = false;
  int carrier = 0;
  int slot_num = 0;
  uint32_t start = 0;
  int seen = 0;
  bool stale = false;
  bool overrun = false;  // live while search reads were held off
  std::vector<std::array<uint32_t, kSigs>> expect;
};

// Slot start seen by the scheduler
struct SlotRecord {
  int carrier;
  int slot_num;
  uint32_t start;
  bool announced;
  uint64_t ready_primary = 0;    // cycle the carrier's ring held the window
  uint64_t ready_secondary = 0;  // the same for the secondary of a pair
  bool issued = false;
  bool expired = false;
};

// Restart delays swept, one of which must meet a pass of the given kinds in the restart's cycle
struct SweepRange {
  int from;
  int to;
  int kinds;
};

// Hypotheses dropped over a span of carrier 0's chip count
struct DropWindow {
  uint32_t from;
  uint32_t to;
  uint64_t expect;
  uint64_t seen = 0;
};

struct Options {
  std::string name;
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  int capacity = 332;
  uint16_t gold_code = 0x0a5b;
  double grant_rate = 0.75;
  double verify_noise = 0.1;
  bool check_stats = true;
  int min_jobs = 1;
  bool expect_drops = false;
  bool measure = false;
  bool check_lanes = false;
  bool check_peaks = false;
  int restart_carrier = -1;
  int restart_after_job = 2;
  int restart_delay = 1500;
  int solo_lead = 0;  // cycles by which a secondary's restart alone leads its pair's restart
  std::vector<SweepRange> restart_sweep;
  uint64_t table_low_from = 0;
  uint64_t table_low_to = 0;
  uint64_t realign_at = 0;
  std::vector<uint32_t> realign_chips;  // carrier 0 chip counts that raise a realignment
  uint32_t stall_from_chip = 0;         // no search read granted from this chip of carrier 0
  uint32_t stall_to_chip = 0;           // up to this one
  std::vector<DropWindow> drop_windows;
  std::vector<int> searched_slots;      // slots of carrier 0 whose job must end in full
  uint64_t expect_drop_total = 0;
  int min_aborts = 0;
  int min_set_asides = 0;
  int min_pair_set_asides = 0;
  int min_slow_ring_jobs = 0;
  int min_gap_pairs = 0;
  int min_pair_cuts = 0;
  int pair_restart_lag = 30;
  uint32_t secondary_stop = 0;  // chip count at which the secondaries' beats stop, 0 for never
  int min_expired = 0;
  uint64_t quiet_tail = 30000;
  int hold_after = -1;      // passes of carrier 0 let through before the pass handshake is held
  uint64_t release_at = 0;  // cycle the hold ends, 0 for 64 cycles after the sweep's visit
  int release_span = 0;     // release cycles swept each side of the visit that drops the job
};

int level_of(double x) {
  int u = static_cast<int>(std::floor((x - 1.0) / 2.0 + 0.5));
  if (u < -8) u = -8;
  if (u > 7) u = 7;
  return u & 0xf;
}

int value_of(int level) {
  int u = (level & 0x8) ? (level | ~0xf) : level;
  return 2 * u + 1;
}

class Bench {
 public:
  Bench(const Options& options, const std::vector<CarrierSetup>& setups, Vtb_search* model)
      : opt_(options), rng_(options.seed), dut_(model) {
    gold_ = golden::gold_chips(opt_.gold_code, 4096);
    codes_ = nd::make_codes(opt_.gold_code);
    for (int c = 0; c < kCarriers; ++c) {
      Carrier& car = carriers_[c];
      if (c < static_cast<int>(setups.size())) car.setup = setups[c];

      // Give a secondary the primary's configuration, its chips following the primary's
      if ((c & 1) && carriers_[c - 1].setup.pair) {
        car.setup = carriers_[c - 1].setup;
        car.setup.preambles.clear();
        car.secondary = true;
      }
      car.nw = 1024 << car.setup.nw_code;
      car.m = 128 << car.setup.m_code;
      car.ring_len = 2 * car.nw + kWindow;
      car.ring.assign(car.ring_len, 0);
      car.next_due = 50 + static_cast<uint64_t>(c) * 3;
      if (car.secondary) {
        car.next_due = carriers_[c - 1].next_due + static_cast<uint64_t>(car.setup.lag);
      } else if (car.setup.enable && !car.setup.pair) {
        build_stream(car, c);
      }
    }
    for (int c = 0; c + 1 < kCarriers; c += 2) {
      if (carriers_[c].setup.enable && carriers_[c].setup.pair) build_pair_streams(c);
    }
  }

  int run();
  uint64_t restart_cycle() const { return cut_at_; }
  int restart_pass_kinds() const { return restart_pass_kinds_; }
  uint64_t visit_cycle() const { return visit_at_; }
  uint64_t held_issue_cycle() const { return held_issue_at_; }
  bool offered_at_visit() const { return offered_at_visit_; }
  bool issued_at_visit() const { return issued_at_visit_; }
  int held_searched() const { return held_searched_ < 0 ? 0 : held_searched_; }
  uint64_t carrier_drops(int carrier) const { return drops_of_[carrier]; }

 private:
  void build_stream(Carrier& car, int index);
  void build_pair_streams(int primary);
  void check_issue();
  void discard_jobs(int owner);
  void note_ready(int carrier);
  int job_carrier(int carrier) const {
    return carriers_[carrier].secondary ? carrier - 1 : carrier;
  }
  void drive_inputs();
  void check_outputs();
  void tick();
  void check_pins();
  void check_expiry(int carrier);
  bool pass_held(uint64_t cycle) const;
  void check_held_job();
  void check_terminals(const Job& job);
  int check_lane_coverage();

  Options opt_;
  Rng rng_;
  Vtb_search* dut_;
  std::vector<int> gold_;
  nd::Codes codes_;
  int models_checked_ = 0;
  std::array<Carrier, kCarriers> carriers_;
  std::array<Job, 2> jobs_;
  std::map<uint64_t, std::pair<uint8_t, std::array<uint32_t, 8>>> read_bus_;
  uint64_t cycle_ = 0;
  uint64_t restart_at_ = 0;
  uint64_t solo_at_ = 0;
  uint64_t cut_at_ = 0;  // first restart that discards the restarted carrier's jobs
  uint64_t last_first_pass_ = 0;
  uint64_t last_owner_pass_ = 0;
  int last_owner_kind_ = 0;
  int restart_pass_kinds_ = 0;
  int stale_live_ = 0;
  int restart_jobs_ = 0;
  int errors_ = 0;
  int jobs_checked_ = 0;
  int jobs_aborted_ = 0;
  int stats_checked_ = 0;
  uint64_t drops_ = 0;
  std::vector<uint64_t> issue_cycles_;
  std::vector<int> issue_carriers_;
  std::vector<int> issue_h0_;
  std::deque<int> pending_h0_;
  std::deque<int> pending_carriers_;
  std::vector<SlotRecord> slots_;
  std::array<std::vector<size_t>, kCarriers> records_of_;
  std::array<size_t, kCarriers> ready_cursor_{};
  uint64_t expect_drops_ = 0;
  int last_issue_carrier_ = -1;
  int last_issue_h0_ = 0;
  int set_asides_ = 0;
  int last_issue_branch_ = 0;
  int pair_set_asides_ = 0;
  int pair_passes_ = 0;
  int gap_pairs_ = 0;
  int slow_ring_jobs_ = 0;
  int pair_jobs_checked_ = 0;
  uint64_t slow_ring_wait_ = 0;
  bool cut_allowed_ = false;
  int pair_cuts_ = 0;
  int expired_ = 0;
  size_t next_realign_ = 0;
  bool stalled_ = false;
  std::set<int> searched_;
  uint64_t restart_secondary_at_ = 0;
  int max_interval_seen_ = 0;
  std::array<std::vector<bool>, kCarriers> lanes_hit_;
  int owner_passes_ = 0;  // passes of carrier 0 issued
  uint64_t visit_at_ = 0;  // first sweep visit that drops carrier 0's slot 0 job
  bool offered_at_visit_ = false;
  bool issued_at_visit_ = false;
  uint64_t held_issue_at_ = 0;
  int held_searched_ = -1;  // hypotheses searched by carrier 0's slot 0 job
  std::array<int, 2> later_jobs_{};  // other jobs announced in each job state after the visit
  std::array<uint64_t, kCarriers> drops_of_{};
};

void Bench::build_stream(Carrier& car, int index) {
  const CarrierSetup& s = car.setup;
  size_t total = static_cast<size_t>(opt_.cycles / s.chip_period) + 4 * car.nw;
  std::vector<double> re(2 * total), im(2 * total);
  Rng noise(opt_.seed * 131 + static_cast<uint64_t>(index));
  for (size_t i = 0; i < re.size(); ++i) {
    re[i] = s.noise * noise.gauss();
    im[i] = s.noise * noise.gauss();
  }
  for (const Preamble& p : s.preambles) {
    size_t base = 2 * (static_cast<size_t>(s.offset) + static_cast<size_t>(p.slot) * car.nw);
    for (int i = 0; i < 2 * car.nw; ++i) {
      size_t at = base + static_cast<size_t>(p.h) + static_cast<size_t>(i);
      if (at >= re.size()) break;
      int n = i / 2;
      double chip = gold_[n] * golden::walsh(p.sig, n % 16);
      double phase = 2.0 * M_PI * p.freq * (p.h + i) / 2.0;
      re[at] += p.amplitude * chip * std::cos(phase);
      im[at] += p.amplitude * chip * std::sin(phase);
    }
  }
  car.chips.resize(total);
  for (size_t n = 0; n < total; ++n) {
    int ei = level_of(re[2 * n]), eq = level_of(im[2 * n]);
    int oi = level_of(re[2 * n + 1]), oq = level_of(im[2 * n + 1]);
    car.chips[n] = static_cast<uint16_t>(ei | (eq << 4) | (oi << 8) | (oq << 12));
  }
}

// Streams of a pair from the two-branch channel generator, requantized at a fixed gain. A
// terminal has one timing and frequency and an independent complex gain on each branch.
void Bench::build_pair_streams(int primary) {
  Carrier& first = carriers_[primary];
  Carrier& second = carriers_[primary + 1];
  const CarrierSetup& s = first.setup;
  const double chip_rate = 5.12e6;
  const uint16_t gain = 192;
  size_t total = static_cast<size_t>(opt_.cycles / s.chip_period) + 4 * first.nw;
  nd::ChannelConfig cc;
  cc.chip_rate = chip_rate;
  cc.noise_rms = 64.0;
  cc.gold_code = opt_.gold_code;
  cc.nw = first.nw;
  cc.seed = opt_.seed * 131 + static_cast<uint64_t>(primary);
  nd::DualChannel channel(cc);
  std::mt19937_64 draw(cc.seed + 7);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (const Preamble& p : s.preambles) {
    if (p.amplitude <= 0.0) continue;
    nd::Terminal t;
    t.sig = p.sig;
    t.start_half = 2.0 * (s.offset + static_cast<double>(p.slot) * first.nw) + p.h;
    t.ec_n0_db = 20.0 * std::log10(p.amplitude / 3.0);
    t.freq_hz = p.freq * chip_rate;
    t.phase = 2.0 * M_PI * unit(draw);
    t.words = 1;
    t.cuw = false;
    nd::PowerSplit split;
    split.primary_share = s.share;
    const nd::BranchGains g = channel.add(t, split);
    std::printf("pair %d: terminal slot %d h %d s %d, branch gains %.2f and %.2f\n", primary,
                p.slot, p.h, p.sig, std::abs(g.gain[0]), std::abs(g.gain[1]));
  }
  std::vector<nd::Iq> x[2];
  channel.next(2 * total, x[0], x[1]);
  Carrier* branch[2] = {&first, &second};
  for (int b = 0; b < 2; ++b) {
    branch[b]->chips.resize(total);
    for (size_t n = 0; n < total; ++n) {
      const nd::Iq& e = x[b][2 * n];
      const nd::Iq& o = x[b][2 * n + 1];
      int ei = nd::requantize(e.i, gain) & 0xf, eq = nd::requantize(e.q, gain) & 0xf;
      int oi = nd::requantize(o.i, gain) & 0xf, oq = nd::requantize(o.q, gain) & 0xf;
      branch[b]->chips[n] = static_cast<uint16_t>(ei | (eq << 4) | (oi << 8) | (oq << 12));
    }
  }
}

// Note the cycle at which a carrier's ring first holds the window of each slot
void Bench::note_ready(int carrier) {
  const Carrier& car = carriers_[carrier];
  int owner = job_carrier(carrier);
  const std::vector<size_t>& list = records_of_[owner];
  size_t& next = ready_cursor_[carrier];
  while (next < list.size()) {
    SlotRecord& rec = slots_[list[next]];
    if (car.written < rec.start + car.nw + kWindow) break;
    uint64_t& ready = car.secondary ? rec.ready_secondary : rec.ready_primary;
    if (ready == 0) ready = cycle_;
    next++;
  }
}

// Ring writer, memory port and slot events
void Bench::drive_inputs() {
  Vtb_search& d = *dut_;
  d.i_slot_valid = 0;
  d.i_pass_hold = pass_held(cycle_ + 1);
  for (int c = 0; c < kCarriers; ++c) {
    d.i_restart[c] = 0;
    d.i_realign[c] = (c == 0 && opt_.realign_at != 0 && cycle_ == opt_.realign_at) ? 1 : 0;
  }
  if (next_realign_ < opt_.realign_chips.size() &&
      carriers_[0].written >= opt_.realign_chips[next_realign_]) {
    d.i_realign[0] = 1;
    next_realign_++;
  }
  for (int c = 0; c < kCarriers; ++c) d.i_realign_drop[c] = d.i_realign[c];

  // A realignment drops the job of the slot in progress, whose hypotheses count once
  if (d.i_realign[0]) {
    for (auto it = slots_.rbegin(); it != slots_.rend(); ++it) {
      if (it->carrier == 0) {
        std::printf("cycle %8lu: realignment at chip %u in slot %d, %s\n",
                    static_cast<unsigned long>(cycle_), carriers_[0].written, it->slot_num,
                    it->announced ? "nothing more expected" : "192 hypotheses expected once");
        if (!it->announced) {
          it->announced = true;
          expect_drops_ += kHyps;
        }
        break;
      }
    }
  }

  // Hold off search reads over the chosen chips of carrier 0. A job live across the hold can
  // read its window after the ring has overwritten it, so its statistics are not compared.
  const uint32_t reached = carriers_[0].written;
  const bool stall = reached >= opt_.stall_from_chip && reached < opt_.stall_to_chip;
  if (stall != stalled_) {
    std::printf("cycle %8lu: search reads %s at chip %u\n", static_cast<unsigned long>(cycle_),
                stall ? "held off" : "granted again", reached);
    for (Job& job : jobs_) {
      if (job.live && stall) job.overrun = true;
    }
    stalled_ = stall;
  }

  // Restart a pair's secondary alone, ahead of the pair's own restart
  if (solo_at_ != 0 && cycle_ == solo_at_) {
    Carrier& car = carriers_[opt_.restart_carrier + 1];
    std::printf("cycle %8lu: restart carrier %d alone\n", static_cast<unsigned long>(cycle_),
                opt_.restart_carrier + 1);
    d.i_restart[opt_.restart_carrier + 1] = 1;
    car.written = 0;
    std::fill(car.ring.begin(), car.ring.end(), 0);
    cut_allowed_ = true;
    discard_jobs(opt_.restart_carrier);
  }

  // Restart the secondary of a restarted pair a little later, as its next beat does
  if (restart_secondary_at_ != 0 && cycle_ == restart_secondary_at_) {
    Carrier& car = carriers_[opt_.restart_carrier + 1];
    std::printf("cycle %8lu: restart carrier %d\n", static_cast<unsigned long>(cycle_),
                opt_.restart_carrier + 1);
    d.i_restart[opt_.restart_carrier + 1] = 1;
    car.written = 0;
    car.next_due = carriers_[opt_.restart_carrier].next_due + static_cast<uint64_t>(car.setup.lag);
    std::fill(car.ring.begin(), car.ring.end(), 0);
  }

  // Restart a carrier while its job is in flight, its ring and chip count start again
  if (restart_at_ != 0 && cycle_ == restart_at_) {
    Carrier& car = carriers_[opt_.restart_carrier];
    std::printf("cycle %8lu: restart carrier %d\n", static_cast<unsigned long>(cycle_),
                opt_.restart_carrier);
    d.i_restart[opt_.restart_carrier] = 1;
    car.written = 0;
    car.next_slot = 0;
    car.next_due = cycle_ + static_cast<uint64_t>(car.setup.chip_period);
    std::fill(car.ring.begin(), car.ring.end(), 0);
    if (car.setup.pair) {
      restart_secondary_at_ = cycle_ + static_cast<uint64_t>(opt_.pair_restart_lag);
      carriers_[opt_.restart_carrier + 1].next_due = restart_secondary_at_ + 1;
      cut_allowed_ = true;
    }
    discard_jobs(opt_.restart_carrier);
    ready_cursor_[opt_.restart_carrier] = records_of_[opt_.restart_carrier].size();
    if (car.setup.pair) {
      ready_cursor_[opt_.restart_carrier + 1] = records_of_[opt_.restart_carrier].size();
    }
  }

  // Write at most one chip a cycle, as the ingress does
  for (int k = 0; k < kCarriers; ++k) {
    int c = static_cast<int>((cycle_ + static_cast<uint64_t>(k)) % kCarriers);
    Carrier& car = carriers_[c];
    if (!car.setup.enable || cycle_ < car.next_due || car.written >= car.chips.size() ||
        cycle_ + opt_.quiet_tail > opt_.cycles) {
      continue;
    }
    if (car.secondary && opt_.secondary_stop != 0 && car.written >= opt_.secondary_stop) continue;
    uint32_t pos = car.written % static_cast<uint32_t>(car.ring_len);

    car.ring[pos] = car.chips[car.written];
    if ((pos & 15) == 0) {
      for (uint32_t j = pos + 1; j < (pos | 15) + 1; ++j) car.ring[j] = 0;
    }
    car.written++;
    car.next_due += static_cast<uint64_t>(car.setup.chip_period);
    note_ready(c);
    if (car.secondary) break;
    uint32_t slot_start = static_cast<uint32_t>(car.setup.offset) +
                          static_cast<uint32_t>(car.next_slot) * static_cast<uint32_t>(car.nw);
    if (car.written == slot_start + 1) {
      d.i_slot_valid = 1;
      d.i_slot_carrier = static_cast<uint8_t>(c);
      d.i_slot_num = static_cast<uint16_t>(car.next_slot);
      d.i_slot_start = slot_start;
      records_of_[c].push_back(slots_.size());
      slots_.push_back({c, car.next_slot, slot_start, false});
      car.next_slot++;
    }
    break;
  }
  for (int c = 0; c < kCarriers; ++c) {
    Carrier& car = carriers_[c];
    d.i_enable[c] = car.setup.enable;
    d.i_rate[c] = static_cast<uint8_t>(car.setup.rate);
    d.i_nw[c] = static_cast<uint8_t>(car.setup.nw_code);
    d.i_m[c] = static_cast<uint8_t>(car.setup.m_code);
    d.i_pair[c] = car.setup.pair;
    d.i_active[c] = car.setup.enable;
    d.i_wr_chip[c] = car.written;
    d.i_wr_ring[c] = static_cast<uint16_t>(car.written % static_cast<uint32_t>(car.ring_len));
  }

  // Grant search reads at random, data three cycles later. Nothing is granted or drawn while
  // reset is held, because the request then comes from flops not yet reset and would tie the
  // grant pattern to their power-up state.
  d.i_sgnt = 0;
  if (d.i_rst_n && d.o_sreq_valid && rng_.uniform() < opt_.grant_rate && !stalled_) {
    d.i_sgnt = 1;
    const Carrier& car = carriers_[d.o_sreq_carrier];
    std::array<uint32_t, 8> data{};
    for (int j = 0; j < 16; ++j) {
      uint32_t chip = car.ring[(d.o_sreq_word * 16 + j) % car.ring_len];
      data[j / 2] |= static_cast<uint32_t>(chip) << (16 * (j % 2));
    }
    read_bus_[cycle_ + 3] = {d.o_sreq_tag, data};
  }
  auto it = read_bus_.find(cycle_);
  if (it != read_bus_.end()) {
    d.i_rd_valid = 1;
    d.i_rd_verify = 0;
    d.i_rd_tag = it->second.first;
    for (int w = 0; w < 8; ++w) d.i_rd_data[w] = it->second.second[w];
    read_bus_.erase(it);
  } else if (rng_.uniform() < opt_.verify_noise) {
    d.i_rd_valid = 1;
    d.i_rd_verify = 1;
    d.i_rd_tag = static_cast<uint8_t>(rng_.below(256));
    for (int w = 0; w < 8; ++w) d.i_rd_data[w] = static_cast<uint32_t>(rng_.next());
  } else {
    d.i_rd_valid = 0;
    d.i_rd_verify = 0;
  }
}

// Mark the jobs of a restarted carrier stale and its slots as never to be searched
void Bench::discard_jobs(int owner) {
  // Note a pass of the carrier in this cycle, which was checked before the restart was driven
  if (cut_at_ == 0) {
    cut_at_ = cycle_;
    if (last_owner_pass_ == cycle_) {
      restart_pass_kinds_ |= last_owner_kind_;
      std::printf("cycle %8lu: pass of kind %d in the restart's cycle\n",
                  static_cast<unsigned long>(cycle_), last_owner_kind_);
    }
  }
  for (Job& job : jobs_) {
    if (job.live && job.carrier == owner && !job.stale) {
      job.stale = true;
      stale_live_++;
    }
  }
  for (SlotRecord& rec : slots_) {
    if (rec.carrier == owner) {
      rec.announced = true;
      rec.issued = true;
    }
  }
}

// Passes of a pair come in pass pairs, and a job starts only once its rings hold its window
void Bench::check_issue() {
  Vtb_search& d = *dut_;
  const int carrier = d.o_pass_carrier;
  const int branch = d.o_pass_branch;
  const int owner = job_carrier(carrier);
  const Carrier& car = carriers_[owner];
  const bool paired = car.setup.pair;
  pending_carriers_.push_back(carrier);
  pending_h0_.push_back(d.o_pass_h0);

  // Show the passes around a restart
  if (restart_at_ != 0 && cycle_ + 3000 > restart_at_ && cycle_ < restart_at_ + 3000) {
    std::printf("cycle %8lu: pass of carrier %d h0 %d branch %d\n",
                static_cast<unsigned long>(cycle_), carrier, d.o_pass_h0, branch);
  }

  // Allow no pass of a restarted carrier's old run after the restart
  const int kind = branch == 2 ? kSecondaryPass : d.o_pass_h0 == 0 ? kFirstPass : kLaterPass;
  if (owner == opt_.restart_carrier && cut_at_ != 0) {
    if (cycle_ > cut_at_ && cycle_ <= cut_at_ + kOldRunSpan) {
      std::printf("ERROR cycle %lu: pass of carrier %d h0 %d branch %d issued after the restart "
                  "at cycle %lu\n",
                  static_cast<unsigned long>(cycle_), carrier, d.o_pass_h0, branch,
                  static_cast<unsigned long>(cut_at_));
      errors_++;
    }
  }

  // Note the held pass of carrier 0's slot 0 job, which can only issue up to the visit
  if (owner == 0 && opt_.hold_after >= 0) {
    if (owner_passes_ == opt_.hold_after && (visit_at_ == 0 || visit_at_ == cycle_)) {
      held_issue_at_ = cycle_;
      std::printf("cycle %8lu: held pass of carrier 0 h0 %d branch %d issued\n",
                  static_cast<unsigned long>(cycle_), d.o_pass_h0, branch);
    }
    owner_passes_++;
  }
  if (owner == opt_.restart_carrier) {
    last_owner_pass_ = cycle_;
    last_owner_kind_ = kind;
    if (kind == kFirstPass) last_first_pass_ = cycle_;
  }

  // Check the branch against the carrier
  const int want_branch = !paired ? 0 : carriers_[carrier].secondary ? 2 : 1;
  if (branch != want_branch) {
    std::printf("ERROR cycle %lu: pass of carrier %d has branch %d, expected %d\n",
                static_cast<unsigned long>(cycle_), carrier, branch, want_branch);
    errors_++;
  }

  // Follow a primary's pass at once with the secondary's pass over the same hypotheses
  if (last_issue_branch_ == 1) {
    bool follows = branch == 2 && carrier == last_issue_carrier_ + 1 && d.o_pass_h0 == last_issue_h0_;
    if (!follows && cut_allowed_) {
      std::printf("cycle %8lu: pass pair of carrier %d h0 %d cut by the restart\n",
                  static_cast<unsigned long>(cycle_), last_issue_carrier_, last_issue_h0_);
      pair_cuts_++;
    } else if (!follows) {
      std::printf("ERROR cycle %lu: pass pair of carrier %d h0 %d split by carrier %d h0 %d\n",
                  static_cast<unsigned long>(cycle_), last_issue_carrier_, last_issue_h0_,
                  carrier, d.o_pass_h0);
      errors_++;
    }
  } else if (branch == 2) {
    std::printf("ERROR cycle %lu: secondary pass of carrier %d without its primary pass\n",
                static_cast<unsigned long>(cycle_), carrier);
    errors_++;
  }
  if (branch == 2) {
    pair_passes_++;
    cut_allowed_ = false;
  }

  // Count jobs set aside between passes, or between pass pairs
  if (last_issue_carrier_ >= 0 && last_issue_branch_ != 1) {
    int last_owner = job_carrier(last_issue_carrier_);
    int lanes = carriers_[last_owner].m == 128 ? 32 : 48;
    if (owner != last_owner && last_issue_h0_ + lanes < kHyps) {
      set_asides_++;
      if (carriers_[last_owner].setup.pair) pair_set_asides_++;
      std::printf("cycle %8lu: carrier %d set aside after h0 %d for carrier %d\n",
                  static_cast<unsigned long>(cycle_), last_owner, last_issue_h0_, owner);
    }

    // Count pass pairs that meet a pass of another M
    if (owner != last_owner && (carriers_[last_owner].setup.pair || paired) &&
        carriers_[last_owner].m != car.m) {
      gap_pairs_++;
    }
  }

  // Check that the job's rings hold its window at its first pass
  if (d.o_pass_h0 == 0 && branch != 2) {
    SlotRecord* found = nullptr;
    for (auto it = slots_.rbegin(); it != slots_.rend(); ++it) {
      if (it->carrier == owner && car.written - it->start < static_cast<uint32_t>(car.ring_len) &&
          it->start % static_cast<uint32_t>(car.ring_len) == d.o_pass_ring) {
        found = &*it;
        break;
      }
    }
    if (found == nullptr) {
      std::printf("ERROR cycle %lu: first pass of carrier %d at ring chip %d matches no slot\n",
                  static_cast<unsigned long>(cycle_), owner, d.o_pass_ring);
      errors_++;
    } else {
      found->issued = true;
      if (found->ready_primary == 0 || (paired && found->ready_secondary == 0)) {
        std::printf("ERROR cycle %lu: carrier %d slot %d (chip %u) starts before its rings hold "
                    "the window, chips written %u and %u\n",
                    static_cast<unsigned long>(cycle_), owner, found->slot_num, found->start,
                    car.written, carriers_[owner + (paired ? 1 : 0)].written);
        errors_++;
      } else if (paired && found->ready_secondary > found->ready_primary) {
        slow_ring_jobs_++;
        slow_ring_wait_ = std::max(slow_ring_wait_, found->ready_secondary - found->ready_primary);
      }
    }
  }
  last_issue_carrier_ = carrier;
  last_issue_h0_ = d.o_pass_h0;
  last_issue_branch_ = branch;
}

void Bench::check_outputs() {
  Vtb_search& d = *dut_;

  // Note the sweep's first visit that drops carrier 0's slot 0 job, and the pass handshake then
  if (opt_.hold_after >= 0 && visit_at_ == 0 && d.o_sweep_drop && d.o_sweep_carrier == 0) {
    visit_at_ = cycle_;
    offered_at_visit_ = d.o_sweep_offer;
    issued_at_visit_ = d.o_pass_issue && job_carrier(d.o_pass_carrier) == 0;
    std::printf("cycle %8lu: sweep drops the job of carrier 0, pass hold %s, pass %s, %s\n",
                static_cast<unsigned long>(cycle_), pass_held(cycle_) ? "on" : "off",
                offered_at_visit_ ? "offered" : "not offered",
                issued_at_visit_ ? "issued" : "not issued");
  }
  if (d.o_pass_issue) check_issue();
  if (d.o_pass_begin) {
    issue_cycles_.push_back(cycle_);
    issue_carriers_.push_back(pending_carriers_.front());
    pending_carriers_.pop_front();
    issue_h0_.push_back(pending_h0_.front());
    pending_h0_.pop_front();
  }
  if (d.o_job_evt_valid) {
    Job& job = jobs_[d.o_job_evt_slot];
    if (job.live) {
      std::printf("ERROR cycle %lu: job state %d announced while live\n",
                  static_cast<unsigned long>(cycle_), d.o_job_evt_slot);
      errors_++;
    }
    job.live = true;
    const bool held = d.o_job_evt_carrier == 0 && d.o_job_evt_slot_num == 0;
    if (visit_at_ != 0 && cycle_ > visit_at_ && !held) later_jobs_[d.o_job_evt_slot]++;
    if (d.o_job_evt_carrier == opt_.restart_carrier && ++restart_jobs_ == opt_.restart_after_job) {
      restart_at_ = cycle_ + static_cast<uint64_t>(opt_.restart_delay + opt_.solo_lead);
      if (opt_.solo_lead != 0) solo_at_ = cycle_ + static_cast<uint64_t>(opt_.restart_delay);
    }
    job.carrier = d.o_job_evt_carrier;
    job.slot_num = d.o_job_evt_slot_num;
    job.start = d.o_job_evt_start;
    for (SlotRecord& rec : slots_) {
      if (rec.carrier == job.carrier && rec.slot_num == job.slot_num && rec.start == job.start &&
          !rec.announced) {
        rec.announced = true;
        break;
      }
    }
    job.seen = 0;
    job.stale = false;
    job.overrun = stalled_;

    // Expect a job of the old run announced after its carrier's restart to end
    if (job.carrier == opt_.restart_carrier && cut_at_ != 0 && cycle_ > cut_at_ &&
        cycle_ <= cut_at_ + kOldRunSpan) {
      if (last_first_pass_ <= cut_at_) {
        std::printf("cycle %8lu: job of carrier %d slot %d announced after the restart, its first "
                    "pass at cycle %lu\n",
                    static_cast<unsigned long>(cycle_), job.carrier, job.slot_num,
                    static_cast<unsigned long>(last_first_pass_));
      } else {
        std::printf("ERROR cycle %lu: job of carrier %d slot %d announced from a pass after the "
                    "restart at cycle %lu\n",
                    static_cast<unsigned long>(cycle_), job.carrier, job.slot_num,
                    static_cast<unsigned long>(cut_at_));
        errors_++;
      }
      job.stale = true;
      stale_live_++;
    }
    job.expect.clear();
    if (opt_.check_stats) {
      const Carrier& car = carriers_[job.carrier];
      const int branches = car.setup.pair ? 2 : 1;
      std::vector<golden::Cx> r[2];
      std::vector<nd::Cint> model_r[2];
      for (int b = 0; b < branches; ++b) {
        const Carrier& source = carriers_[job.carrier + b];
        r[b].resize(2 * car.nw + kHyps);
        model_r[b].resize(r[b].size());
        for (size_t i = 0; i < r[b].size(); ++i) {
          uint16_t chip = source.chips[job.start + i / 2];
          int sample = (i & 1) ? (chip >> 8) : (chip & 0xff);
          r[b][i].re = value_of(sample & 0xf);
          r[b][i].im = value_of((sample >> 4) & 0xf);
          model_r[b][i].re = r[b][i].re;
          model_r[b][i].im = r[b][i].im;
        }
      }

      // Take a pair's expected values from the reference model and cross-check the golden
      nd::StatGrid model;
      if (car.setup.pair) {
        model = nd::search_stats_pair(model_r[0], 0, model_r[1], 0, car.nw, car.m, codes_);
        job.expect = model;
        std::vector<std::array<uint32_t, kSigs>> gold = golden::stats({&r[0], &r[1]}, car.nw,
                                                                      car.m, gold_);
        int differ = 0;
        for (int h = 0; h < kHyps; ++h) {
          for (int s = 0; s < kSigs; ++s) differ += gold[h][s] != model[h][s];
        }
        if (differ != 0) {
          std::printf("ERROR pair %d slot %d: reference model and golden differ in %d values\n",
                      job.carrier, job.slot_num, differ);
          errors_++;
        }
      } else {
        job.expect = golden::stats({&r[0]}, car.nw, car.m, gold_);
        model = nd::search_stats(model_r[0], 0, car.nw, car.m, codes_);
      }
      int differ = 0;
      for (int h = 0; h < kHyps; ++h) {
        for (int s = 0; s < kSigs; ++s) differ += model[h][s] != job.expect[h][s];
      }
      if (differ != 0) {
        std::printf("ERROR carrier %d slot %d: reference model and golden differ in %d values\n",
                    job.carrier, job.slot_num, differ);
        errors_++;
      } else {
        models_checked_++;
      }
    }
  }
  if (d.o_stat_valid) {
    Job& job = jobs_[d.o_stat_slot];
    int h = d.o_stat_h;
    int group = d.o_stat_group;
    if (!job.live) {
      std::printf("ERROR cycle %lu: statistic for idle job state %d\n",
                  static_cast<unsigned long>(cycle_), d.o_stat_slot);
      errors_++;
    } else {
      int expect_h = job.seen / 4;
      int expect_group = job.seen % 4;
      if (h != expect_h || group != expect_group) {
        if (errors_ < 20) {
          std::printf("ERROR cycle %lu: carrier %d slot %d order h %d group %d, expected %d %d\n",
                      static_cast<unsigned long>(cycle_), job.carrier, job.slot_num, h, group,
                      expect_h, expect_group);
        }
        errors_++;
      }
      if (opt_.check_stats && !job.stale && !job.overrun && h < kHyps) {
        for (int q = 0; q < 4; ++q) {
          uint32_t want = job.expect[h][4 * group + q];
          uint32_t got = d.o_stat_t[q];
          if (want != got) {
            if (errors_ < 20) {
              std::printf("ERROR carrier %d slot %d h %d s %d: T %u, expected %u\n", job.carrier,
                          job.slot_num, h, 4 * group + q, got, want);
            }
            errors_++;
          }
          stats_checked_++;
        }
      }
      job.seen++;
    }
  }
  if (d.o_job_end_valid) {
    Job& job = jobs_[d.o_job_end_slot];
    if (!job.live || job.seen != kHyps * 4) {
      std::printf("ERROR cycle %lu: job end with %d of %d statistic beats\n",
                  static_cast<unsigned long>(cycle_), job.seen, kHyps * 4);
      errors_++;
    } else {
      if (job.stale) stale_live_--;
      jobs_checked_++;
      if (job.carrier == 0 && !job.stale && !job.overrun) searched_.insert(job.slot_num);
      if (carriers_[job.carrier].setup.pair) pair_jobs_checked_++;
      if (opt_.check_stats) {
        uint32_t best = 0;
        int best_h = 0, best_s = 0;
        for (int h = 0; h < kHyps; ++h) {
          for (int s = 0; s < kSigs; ++s) {
            if (job.expect[h][s] > best) {
              best = job.expect[h][s];
              best_h = h;
              best_s = s;
            }
          }
        }
        std::printf("cycle %8lu: carrier %2d slot %3d checked, peak T %u at h %d s %d\n",
                    static_cast<unsigned long>(cycle_), job.carrier, job.slot_num, best, best_h,
                    best_s);
        if ((opt_.check_lanes || opt_.check_peaks) && !job.stale) check_terminals(job);
      } else if (jobs_checked_ % 50 == 0) {
        std::printf("cycle %8lu: %d jobs ended\n", static_cast<unsigned long>(cycle_),
                    jobs_checked_);
      }
    }
    if (job.live && job.carrier == 0 && job.slot_num == 0) held_searched_ = job.seen / 4;
    job.live = false;
  }
  if (d.o_job_abort_valid) {
    Job& job = jobs_[d.o_job_abort_slot];
    std::printf("cycle %8lu: carrier %2d slot %3d aborted after %d beats\n",
                static_cast<unsigned long>(cycle_), job.carrier, job.slot_num, job.seen);
    if (!job.live) {
      std::printf("ERROR cycle %lu: abort of idle job state %d\n",
                  static_cast<unsigned long>(cycle_), d.o_job_abort_slot);
      errors_++;
    }
    if (job.live && job.stale) stale_live_--;
    if (!job.stale) expect_drops_ += static_cast<uint64_t>(kHyps - job.seen / 4);
    if (job.live && job.carrier == 0 && job.slot_num == 0) held_searched_ = job.seen / 4;
    jobs_aborted_++;
    job.live = false;
  }
  if (d.o_drop_valid) {
    if (opt_.secondary_stop != 0) check_expiry(d.o_drop_carrier);
    drops_ += d.o_drop_amount;
    drops_of_[d.o_drop_carrier] += d.o_drop_amount;
    const uint32_t reached = carriers_[0].written;
    for (DropWindow& window : opt_.drop_windows) {
      if (reached >= window.from && reached < window.to) window.seen += d.o_drop_amount;
    }
    if (opt_.expect_drops) {
      std::printf("cycle %8lu: carrier %d dropped %d hypotheses\n",
                  static_cast<unsigned long>(cycle_), d.o_drop_carrier, d.o_drop_amount);
    }
    if (!opt_.expect_drops) {
      std::printf("ERROR cycle %lu: carrier %d dropped %d hypotheses\n",
                  static_cast<unsigned long>(cycle_), d.o_drop_carrier, d.o_drop_amount);
      errors_++;
    }
  }
}

// A job that never ran is dropped once the primary's ring reopens its window, chip
// S_k + 2 N_W + 81, within one sweep of 64 cycles and the few cycles of the drop path
void Bench::check_expiry(int carrier) {
  const Carrier& car = carriers_[carrier];
  const uint32_t slack = static_cast<uint32_t>(80 / car.setup.chip_period + 1);
  for (size_t index : records_of_[carrier]) {
    SlotRecord& rec = slots_[index];
    if (rec.announced || rec.expired) continue;
    const uint32_t due = rec.start + 2 * static_cast<uint32_t>(car.nw) + 81;
    std::printf("cycle %8lu: carrier %d slot %d dropped at chip %u, due at chip %u\n",
                static_cast<unsigned long>(cycle_), carrier, rec.slot_num, car.written, due);
    if (car.written < due || car.written > due + slack) {
      std::printf("ERROR cycle %lu: carrier %d slot %d dropped at primary chip %u, expected %u to "
                  "%u\n",
                  static_cast<unsigned long>(cycle_), carrier, rec.slot_num, car.written, due,
                  due + slack);
      errors_++;
    }
    rec.expired = true;
    expired_++;
    return;
  }
  std::printf("ERROR cycle %lu: carrier %d dropped hypotheses with no job left to expire\n",
              static_cast<unsigned long>(cycle_), carrier);
  errors_++;
}

// Hold the pass handshake from the chosen pass of carrier 0 to the release
bool Bench::pass_held(uint64_t cycle) const {
  if (opt_.hold_after < 0 || owner_passes_ < opt_.hold_after) return false;
  if (opt_.release_at != 0) return cycle < opt_.release_at;
  return visit_at_ == 0 || cycle < visit_at_ + 64;
}

// Count for carrier 0's slot 0 job exactly the hypotheses it did not search, drop nothing else,
// and start jobs in both job states after the sweep's visit
void Bench::check_held_job() {
  for (const Job& job : jobs_) {
    if (job.live && job.carrier == 0 && job.slot_num == 0) held_searched_ = job.seen / 4;
  }
  const int lanes = carriers_[0].m == 128 ? 32 : 48;
  const int searched = held_searched();
  std::printf("%s: held job searched %d hypotheses, carrier 0 dropped %lu, other jobs started "
              "after the visit in job states 0 and 1: %d and %d\n",
              opt_.name.c_str(), searched, static_cast<unsigned long>(drops_of_[0]),
              later_jobs_[0], later_jobs_[1]);
  if (visit_at_ == 0) {
    std::printf("ERROR the sweep never dropped the held job of carrier 0\n");
    errors_++;
  }
  if (searched % lanes != 0) {
    std::printf("ERROR the held job searched %d hypotheses, not whole passes of %d\n", searched,
                lanes);
    errors_++;
  }
  if (drops_of_[0] != static_cast<uint64_t>(kHyps - searched)) {
    std::printf("ERROR carrier 0 dropped %lu hypotheses, the held job left %d unsearched\n",
                static_cast<unsigned long>(drops_of_[0]), kHyps - searched);
    errors_++;
  }
  for (int c = 1; c < kCarriers; ++c) {
    if (drops_of_[c] != 0) {
      std::printf("ERROR carrier %d dropped %lu hypotheses\n", c,
                  static_cast<unsigned long>(drops_of_[c]));
      errors_++;
    }
  }
  for (int s = 0; s < 2; ++s) {
    if (later_jobs_[s] == 0) {
      std::printf("ERROR no job started in job state %d after the visit\n", s);
      errors_++;
    }
  }
}

// Every announced job keeps its unread chips pinned
void Bench::check_pins() {
  Vtb_search& d = *dut_;
  for (const Job& job : jobs_) {
    if (!job.live || job.carrier == opt_.restart_carrier) continue;
    uint32_t limit = job.start + static_cast<uint32_t>(job.seen / 8);
    int branches = carriers_[job.carrier].setup.pair ? 2 : 1;
    for (int b = 0; b < branches; ++b) {
      int c = job.carrier + b;
      if (!d.o_pin_valid[c] || static_cast<int32_t>(limit - d.o_pin_chip[c]) < 0) {
        if (errors_ < 20) {
          std::printf("ERROR cycle %lu: carrier %d pin %u beyond chip %u of a live job\n",
                      static_cast<unsigned long>(cycle_), c, d.o_pin_chip[c], limit);
        }
        errors_++;
      }
    }
  }
}

// Every terminal of the slot gives the largest statistic of its signature at its own hypothesis
void Bench::check_terminals(const Job& job) {
  const Carrier& car = carriers_[job.carrier];
  int lanes = car.m == 128 ? 32 : 48;
  if (lanes_hit_[job.carrier].empty()) lanes_hit_[job.carrier].assign(lanes, false);
  for (const Preamble& p : car.setup.preambles) {
    if (p.slot != job.slot_num || p.amplitude <= 0.0) continue;
    int best_h = 0;
    for (int h = 1; h < kHyps; ++h) {
      if (job.expect[h][p.sig] > job.expect[best_h][p.sig]) best_h = h;
    }
    if (best_h != p.h) {
      std::printf("ERROR carrier %d slot %d: terminal at h %d s %d peaks at h %d\n", job.carrier,
                  job.slot_num, p.h, p.sig, best_h);
      errors_++;
      continue;
    }
    lanes_hit_[job.carrier][p.h % lanes] = true;
    std::printf("  terminal at h %3d s %2d: pass %d lane %2d, T %u\n", p.h, p.sig, p.h / lanes,
                p.h % lanes, job.expect[p.h][p.sig]);
  }
}

// Count the lane positions of each checked carrier that no terminal reached
int Bench::check_lane_coverage() {
  int missing = 0;
  for (int c = 0; c < kCarriers; ++c) {
    const Carrier& car = carriers_[c];
    if (!car.setup.enable) continue;
    int lanes = car.m == 128 ? 32 : 48;
    int hit = 0;
    for (bool b : lanes_hit_[c]) hit += b ? 1 : 0;
    std::printf("%s: carrier %d at M %d, terminals seen on %d of %d lanes\n", opt_.name.c_str(), c,
                car.m, hit, lanes);
    missing += lanes - hit;
  }
  return missing;
}

void Bench::tick() {
  dut_->i_clk = 1;
  dut_->eval();
  dut_->i_clk = 0;
  dut_->eval();
  cycle_++;
}

int Bench::run() {
  Vtb_search& d = *dut_;
  d.i_clk = 0;
  d.i_rst_n = 0;
  d.i_capacity = static_cast<uint16_t>(opt_.capacity);
  d.i_gold_code = opt_.gold_code;
  d.i_table_ready = 0;
  for (int i = 0; i < 8; ++i) {
    drive_inputs();
    tick();
  }
  d.i_rst_n = 1;
  std::printf("%s: reset done, running %lu cycles\n", opt_.name.c_str(),
              static_cast<unsigned long>(opt_.cycles));
  while (cycle_ < opt_.cycles && !Verilated::gotFinish()) {
    d.i_table_ready = cycle_ > 100 && !(cycle_ >= opt_.table_low_from && cycle_ < opt_.table_low_to);
    check_pins();
    drive_inputs();
    tick();
    check_outputs();
    if (errors_ > 50 || Verilated::threadContextp()->errorCount() > 20) break;
  }

  // Measure pass spacing while the correlator is busy
  if (opt_.measure) {
    std::map<int64_t, std::pair<uint64_t, int>> by_lanes;
    bool busy = false;
    for (size_t i = 1; i < issue_cycles_.size(); ++i) {
      uint64_t gap = issue_cycles_[i] - issue_cycles_[i - 1];
      int prev_m = carriers_[issue_carriers_[i - 1]].m;
      int this_m = carriers_[issue_carriers_[i]].m;
      int nw = carriers_[issue_carriers_[i - 1]].nw;
      bool was_busy = busy;
      busy = gap <= static_cast<uint64_t>(nw + 200);

      // Skip the first pass after an idle spell, it waits for its first word
      if (!busy || !was_busy) continue;
      int64_t key = static_cast<int64_t>(nw) * 1000000 + prev_m * 1000 + this_m;
      by_lanes[key].first += gap;
      by_lanes[key].second += 1;
    }
    for (const auto& kv : by_lanes) {
      int nw = static_cast<int>(kv.first / 1000000);
      int prev_m = static_cast<int>(kv.first / 1000 % 1000), this_m = static_cast<int>(kv.first % 1000);
      int passes = prev_m == 128 ? 6 : 4;
      double mean = static_cast<double>(kv.second.first) / kv.second.second;
      std::printf("measure: N_W %d, %d busy passes at M %d followed by M %d, mean %.1f cycles a "
                  "pass (N_W + %.1f), carrier-slot %.0f against 4 x (N_W + 25) = %d\n",
                  nw, kv.second.second, prev_m, this_m, mean, mean - nw, passes * mean,
                  4 * (nw + 25));
      if (opt_.grant_rate >= 1.0 && prev_m == this_m && prev_m != 128 && mean > nw + 25) {
        std::printf("ERROR pass cost above N_W + 25\n");
        errors_++;
      }
    }

    // Measure the cycles of a pair job from the starts of its first passes while busy
    std::map<int, std::pair<uint64_t, int>> pair_jobs;
    int64_t previous = -1;
    int previous_nw = 0;
    for (size_t i = 0; i < issue_cycles_.size(); ++i) {
      int c = issue_carriers_[i];
      const Carrier& car = carriers_[c];
      if (!car.setup.pair || car.secondary || issue_h0_[i] != 0) continue;

      // Skip a job whose first pass came after an idle spell
      bool busy = i > 0 && issue_cycles_[i] - issue_cycles_[i - 1] <= static_cast<uint64_t>(car.nw + 200);
      if (!busy) {
        previous = -1;
      }
      if (previous >= 0) {
        uint64_t span = issue_cycles_[i] - static_cast<uint64_t>(previous);
        int passes = 2 * (car.m == 128 ? 6 : 4);
        if (span <= static_cast<uint64_t>(passes * (previous_nw + 200))) {
          pair_jobs[car.nw].first += span;
          pair_jobs[car.nw].second += 1;
        }
      }
      previous = busy ? static_cast<int64_t>(issue_cycles_[i]) : -1;
      previous_nw = car.nw;
    }
    bool any_pair = false;
    for (const Carrier& car : carriers_) any_pair = any_pair || (car.setup.enable && car.setup.pair);
    if (any_pair && pair_jobs.empty()) {
      std::printf("ERROR no pair job ran while the correlator was busy\n");
      errors_++;
    }
    for (const auto& kv : pair_jobs) {
      double mean = static_cast<double>(kv.second.first) / kv.second.second;
      std::printf("measure: N_W %d, %d busy pair jobs, mean %.1f cycles a pair job against "
                  "2 x 4 x (N_W + 25) = %d\n",
                  kv.first, kv.second.second, mean, 8 * (kv.first + 25));
      if (opt_.grant_rate >= 1.0 && mean > 8 * (kv.first + 25)) {
        std::printf("ERROR pair job cost above 8 x (N_W + 25)\n");
        errors_++;
      }
    }
  }

  // Leave no job state live, and end every job of a restarted carrier's old run exactly once
  if (opt_.restart_carrier >= 0 || opt_.hold_after >= 0) {
    for (int s = 0; s < 2; ++s) {
      if (jobs_[s].live) {
        std::printf("ERROR job state %d still live at the end, carrier %d slot %d with %d beats\n",
                    s, jobs_[s].carrier, jobs_[s].slot_num, jobs_[s].seen);
        errors_++;
      }
    }
    if (stale_live_ != 0) {
      std::printf("ERROR %d jobs of the restarted carrier's old run never ended\n", stale_live_);
      errors_++;
    }
  }

  std::printf("%s: %d jobs ended, %d aborted, %d statistics compared, %lu hypotheses dropped\n",
              opt_.name.c_str(), jobs_checked_, jobs_aborted_, stats_checked_,
              static_cast<unsigned long>(drops_));
  std::printf("%s: golden agreed with the reference model on %d jobs\n", opt_.name.c_str(),
              models_checked_);
  // Every hypothesis that missed its deadline is counted once
  for (const SlotRecord& rec : slots_) {
    const Carrier& car = carriers_[rec.carrier];
    if (!rec.announced && car.written >= rec.start + 2 * car.nw + 81) expect_drops_ += kHyps;
  }
  std::printf("%s: %lu hypotheses dropped, %lu expected from the missed deadlines\n",
              opt_.name.c_str(), static_cast<unsigned long>(drops_),
              static_cast<unsigned long>(expect_drops_));
  if (drops_ != expect_drops_) {
    std::printf("ERROR dropped hypotheses differ from the missed deadlines\n");
    errors_++;
  }
  std::printf("%s: %d jobs set aside between passes\n", opt_.name.c_str(), set_asides_);
  std::printf("%s: %d pair jobs checked, %d pass pairs, %d pair jobs set aside between pass pairs, "
              "%d pass pairs beside another M\n",
              opt_.name.c_str(), pair_jobs_checked_, pair_passes_, pair_set_asides_, gap_pairs_);
  std::printf("%s: %d pass pairs cut by a restart\n", opt_.name.c_str(), pair_cuts_);
  std::printf("%s: %d pair jobs whose secondary ring was the slower, waiting up to %lu cycles\n",
              opt_.name.c_str(), slow_ring_jobs_, static_cast<unsigned long>(slow_ring_wait_));
  if (pair_set_asides_ < opt_.min_pair_set_asides) {
    std::printf("ERROR expected at least %d pair jobs set aside\n", opt_.min_pair_set_asides);
    errors_++;
  }
  if (slow_ring_jobs_ < opt_.min_slow_ring_jobs) {
    std::printf("ERROR expected at least %d jobs waiting for the secondary ring\n",
                opt_.min_slow_ring_jobs);
    errors_++;
  }
  if (opt_.secondary_stop != 0) {
    std::printf("%s: %d jobs expired on the primary's ring\n", opt_.name.c_str(), expired_);
  }
  if (expired_ < opt_.min_expired) {
    std::printf("ERROR expected at least %d jobs to expire\n", opt_.min_expired);
    errors_++;
  }
  if (pair_cuts_ < opt_.min_pair_cuts) {
    std::printf("ERROR expected at least %d pass pairs cut by a restart\n", opt_.min_pair_cuts);
    errors_++;
  }
  if (gap_pairs_ < opt_.min_gap_pairs) {
    std::printf("ERROR expected at least %d pass pairs beside another M\n", opt_.min_gap_pairs);
    errors_++;
  }
  if (set_asides_ < opt_.min_set_asides) {
    std::printf("ERROR expected at least %d set-asides\n", opt_.min_set_asides);
    errors_++;
  }
  if (jobs_checked_ < opt_.min_jobs) {
    std::printf("ERROR only %d jobs ended, expected at least %d\n", jobs_checked_, opt_.min_jobs);
    errors_++;
  }
  if (opt_.expect_drop_total != 0 && drops_ != opt_.expect_drop_total) {
    std::printf("ERROR %lu hypotheses dropped, expected %lu\n", static_cast<unsigned long>(drops_),
                static_cast<unsigned long>(opt_.expect_drop_total));
    errors_++;
  }
  for (const DropWindow& window : opt_.drop_windows) {
    std::printf("%s: %lu hypotheses dropped from chip %u to chip %u of carrier 0, %lu expected\n",
                opt_.name.c_str(), static_cast<unsigned long>(window.seen), window.from, window.to,
                static_cast<unsigned long>(window.expect));
    if (window.seen != window.expect) {
      std::printf("ERROR hypotheses dropped over those chips differ\n");
      errors_++;
    }
  }
  if (!opt_.searched_slots.empty()) {
    std::printf("%s: carrier 0 slots searched in full:", opt_.name.c_str());
    for (int slot : searched_) std::printf(" %d", slot);
    std::printf("\n");
  }
  for (int slot : opt_.searched_slots) {
    if (searched_.count(slot) == 0) {
      std::printf("ERROR the job of carrier 0 slot %d was not searched in full\n", slot);
      errors_++;
    }
  }
  if (jobs_aborted_ < opt_.min_aborts) {
    std::printf("ERROR %d jobs aborted, expected at least %d\n", jobs_aborted_, opt_.min_aborts);
    errors_++;
  }
  if (opt_.check_lanes && check_lane_coverage() != 0) {
    std::printf("ERROR some lane positions saw no terminal\n");
    errors_++;
  }
  if (opt_.expect_drops && drops_ == 0) {
    std::printf("ERROR no hypothesis was dropped\n");
    errors_++;
  }
  if (opt_.hold_after >= 0) check_held_job();
  if (errors_ != 0) {
    std::printf("%s: FAILED with %d errors\n", opt_.name.c_str(), errors_);
    return 1;
  }
  std::printf("%s: PASSED\n", opt_.name.c_str());
  return 0;
}

// Preambles on many hypotheses, signatures and offsets
std::vector<Preamble> preambles(Rng& rng, int slots, int nw, bool edges) {
  std::vector<Preamble> list;
  for (int k = 0; k < slots; ++k) {
    Preamble p;
    p.slot = k;
    if (edges && k == 0) {
      p.h = 0;
    } else if (edges && k == 1) {
      p.h = 191;
    } else {
      p.h = rng.below(kHyps);
    }
    p.sig = rng.below(kSigs);
    p.amplitude = (k % 3 == 2) ? 0.0 : 1.0 + 2.0 * rng.uniform();
    p.freq = (rng.uniform() - 0.5) * 0.8 / (2.0 * 128) * (k % 2 ? 1.0 : 0.3);
    (void)nw;
    list.push_back(p);
  }
  return list;
}

// Terminals of slots 0 to 3 placed so that every lane position of a pass gets one. Slot k holds
// the lanes k, k + 4, ... with a signature each, spread over the passes.
std::vector<Preamble> lane_terminals(int lanes, int passes) {
  std::vector<Preamble> list;
  for (int k = 0; k < 4; ++k) {
    for (int i = 0; i < lanes / 4; ++i) {
      Preamble p;
      p.slot = k;
      p.h = lanes * ((i + k) % passes) + k + 4 * i;
      p.sig = (i + 5 * k) % kSigs;
      p.amplitude = 2.0;
      p.freq = 0.0;
      list.push_back(p);
    }
  }
  return list;
}

CarrierSetup carrier(int nw_code, int m_code, int offset, int chip_period, int rate = 2) {
  CarrierSetup s;
  s.enable = true;
  s.nw_code = nw_code;
  s.m_code = m_code;
  s.offset = offset;
  s.chip_period = chip_period;
  s.rate = rate;
  return s;
}

// What one release of the held pass gave
struct ReleasePoint {
  int result = 0;
  uint64_t visit = 0;
  uint64_t issued = 0;
  bool offered_at_visit = false;
  bool issued_at_visit = false;
  int searched = 0;
  uint64_t dropped = 0;
};

// Release the held pass at every cycle from the span before the sweep's visit that drops its
// job to the span after it, each from reset on a new model. A first run releases it 64 cycles
// after the visit and finds the visit's cycle. Assertions are counted rather than fatal here, so
// that every release runs to its checks and a failing one does not end the sweep.
int run_release_sweep(const Options& opt, const std::vector<CarrierSetup>& setups) {
  VerilatedContext& context = *Verilated::threadContextp();
  const int seed = context.randSeed();
  context.errorLimit(1000000);
  std::vector<std::unique_ptr<Vtb_search>> models;

  // Run one release, 0 for the first run
  auto run_point = [&](uint64_t release_at) {
    Options point = opt;
    point.release_at = release_at;
    context.randSeed(seed);
    context.errorCount(0);
    models.emplace_back(new Vtb_search);
    Bench bench(point, setups, models.back().get());
    ReleasePoint out;
    out.result = bench.run();
    if (context.errorCount() != 0) {
      std::printf("ERROR %d assertion failures\n", context.errorCount());
      out.result = 1;
    }
    out.visit = bench.visit_cycle();
    out.issued = bench.held_issue_cycle();
    out.offered_at_visit = bench.offered_at_visit();
    out.issued_at_visit = bench.issued_at_visit();
    out.searched = bench.held_searched();
    out.dropped = bench.carrier_drops(0);
    return out;
  };

  // Show one release and whether it met the hazard
  int failed = 0;
  int held_at_visit = 0;
  int issued_before = 0;
  int never_issued = 0;
  auto report = [&](const ReleasePoint& p, uint64_t release_at, uint64_t visit) {
    const long offset = static_cast<long>(release_at) - static_cast<long>(visit);
    char issued[64] = "not issued";
    if (p.issued != 0) {
      std::snprintf(issued, sizeof(issued), "issued at visit %+ld",
                    static_cast<long>(p.issued) - static_cast<long>(visit));
    }
    std::printf("%s: release at visit %+ld, held pass %s, %s in the visit cycle, %d searched, "
                "%lu dropped, %s\n",
                opt.name.c_str(), offset, issued,
                p.offered_at_visit ? (p.issued_at_visit ? "offered and issued" : "offered and held")
                                   : "not offered",
                p.searched, static_cast<unsigned long>(p.dropped),
                p.result == 0 ? "passed" : "FAILED");
    if (p.result != 0) failed++;
    if (p.offered_at_visit && !p.issued_at_visit) held_at_visit++;
    if (p.issued != 0 && p.issued < p.visit) issued_before++;
    if (p.issued == 0) never_issued++;
    if (p.visit != visit) {
      std::printf("%s: this run's visit came at cycle %lu, not %lu\n", opt.name.c_str(),
                  static_cast<unsigned long>(p.visit), static_cast<unsigned long>(visit));
    }
  };

  std::printf("%s: release 64 cycles after the sweep's visit\n", opt.name.c_str());
  const ReleasePoint first = run_point(0);
  const uint64_t visit = first.visit;
  report(first, visit + 64, visit);
  if (visit == 0) {
    std::printf("ERROR the first run found no visit to sweep around\n");
    failed++;
  } else {
    std::printf("%s: sweep's visit at cycle %lu, releases from %d cycles before to %d after\n",
                opt.name.c_str(), static_cast<unsigned long>(visit), opt.release_span,
                opt.release_span);
    for (long offset = -opt.release_span; offset <= opt.release_span; ++offset) {
      const uint64_t release_at = static_cast<uint64_t>(static_cast<long>(visit) + offset);
      std::printf("%s: release at cycle %lu\n", opt.name.c_str(),
                  static_cast<unsigned long>(release_at));
      report(run_point(release_at), release_at, visit);
    }
  }
  for (std::unique_ptr<Vtb_search>& model : models) model->final();

  // Require the hazard itself, and releases on both sides of it
  std::printf("%s: %d releases held the offered pass in the visit cycle, %d issued it before, %d "
              "never issued it\n",
              opt.name.c_str(), held_at_visit, issued_before, never_issued);
  if (held_at_visit == 0) {
    std::printf("ERROR no release offered the held pass in the visit cycle and held it\n");
    failed++;
  }
  if (issued_before == 0 || never_issued == 0) {
    std::printf("ERROR the releases do not reach both sides of the visit\n");
    failed++;
  }
  if (failed != 0) {
    std::printf("%s: FAILED at %d points\n", opt.name.c_str(), failed);
    return 1;
  }
  std::printf("%s: PASSED\n", opt.name.c_str());
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options opt;
  const char* arg = Verilated::commandArgsPlusMatch("test=");
  opt.name = (arg && std::strlen(arg) > 6) ? std::string(arg + 6) : "m256";
  Rng rng(7);
  std::vector<CarrierSetup> setups;

  if (opt.name == "m256") {
    CarrierSetup a = carrier(0, 1, 37, 8);
    a.preambles = preambles(rng, 8, 1024, true);
    setups = {a};
    opt.cycles = 8 * 1024 * 8 + 30000;
    opt.min_jobs = 7;
  } else if (opt.name == "m128") {
    CarrierSetup a = carrier(1, 0, 205, 12);
    a.preambles = preambles(rng, 4, 2048, true);
    setups = {a};
    opt.cycles = 5 * 2048 * 12 + 30000;
    opt.min_jobs = 4;
  } else if (opt.name == "m512") {
    CarrierSetup a = carrier(2, 2, 1000, 5);
    a.preambles = preambles(rng, 4, 4096, true);
    setups = {a};
    opt.cycles = 5 * 4096 * 5 + 30000;
    opt.min_jobs = 4;
  } else if (opt.name == "mixed") {
    // M = 256 and M = 128 passes back to back, and N_W of all three sizes
    CarrierSetup a = carrier(0, 1, 10, 32);
    CarrierSetup b = carrier(0, 0, 15, 32);
    CarrierSetup c = carrier(1, 2, 700, 32);
    CarrierSetup e = carrier(2, 0, 300, 32);
    a.preambles = preambles(rng, 6, 1024, true);
    b.preambles = preambles(rng, 6, 1024, true);
    c.preambles = preambles(rng, 3, 2048, false);
    e.preambles = preambles(rng, 2, 4096, false);
    setups = {a, b, c, e};
    opt.cycles = 6 * 1024 * 32 + 20000;
    opt.min_jobs = 10;
    opt.measure = true;
  } else if (opt.name == "lanes_all") {
    // A terminal on every lane position, 48 lanes at M = 256 and 32 at M = 128
    CarrierSetup a = carrier(0, 1, 29, 16);
    CarrierSetup b = carrier(0, 0, 410, 16);
    a.preambles = lane_terminals(48, 4);
    b.preambles = lane_terminals(32, 6);
    setups = {a, b};
    opt.cycles = (410 + 6 * 1024) * 16 + 10000;
    opt.min_jobs = 8;
    opt.check_lanes = true;
  } else if (opt.name == "cycles") {
    // Four carriers in phase keep the correlator busy
    for (int c = 0; c < 4; ++c) setups.push_back(carrier(0, 1, 0, 18));
    for (auto& s : setups) s.noise = 4.0;
    opt.cycles = 6 * 1024 * 18;
    opt.min_jobs = 16;
    opt.measure = true;
    opt.grant_rate = 1.0;
    opt.verify_noise = 0.0;
  } else if (opt.name == "review") {
    // 15 carriers at 5.12 Mcps, N_W 1024, and one at 1.28 Mcps, N_W 4096, M 128
    Rng offsets(3);
    for (int c = 0; c < 15; ++c) {
      CarrierSetup s = carrier(0, 1, offsets.below(1024), 83, 2);
      s.preambles = preambles(rng, 40, 1024, false);
      setups.push_back(s);
    }
    CarrierSetup slow = carrier(2, 0, 517, 332, 0);
    slow.preambles = preambles(rng, 3, 4096, false);
    setups.push_back(slow);
    opt.cycles = 4ull * 4096 * 332 + 100000;
    opt.grant_rate = 0.6;
    opt.min_jobs = 15 * 40;
  } else if (opt.name == "overload") {
    // Six carriers at 5.12 Mcps and N_W 4096 need more than the correlator has
    for (int c = 0; c < 6; ++c) setups.push_back(carrier(2, 1, 200 * c, 11));
    opt.cycles = 4 * 4096 * 11;
    opt.quiet_tail = 60000;
    opt.expect_drops = true;
    opt.min_jobs = 4;
  } else if (opt.name == "restart" || opt.name == "restart_issue") {
    // Restart one carrier in mid-job, and hold the table low while jobs are ready
    CarrierSetup a = carrier(0, 1, 50, 10);
    CarrierSetup b = carrier(0, 1, 300, 10);
    a.preambles = preambles(rng, 8, 1024, true);
    b.preambles = preambles(rng, 8, 1024, true);
    setups = {a, b};
    opt.cycles = 10 * 1024 * 10;
    opt.restart_carrier = 1;
    opt.table_low_from = 40000;
    opt.table_low_to = 41500;
    opt.min_jobs = 10;
    opt.min_aborts = 1;

    // Sweep the restart over the first pass of the slot 2 job and over a later pass of slot 1
    if (opt.name == "restart_issue") {
      opt.restart_sweep = {{10228, 10246, kFirstPass}, {1036, 1054, kLaterPass}};
      opt.min_aborts = 0;
    }
  } else if (opt.name == "realign") {
    // A realignment drops the job of the slot in progress
    CarrierSetup a = carrier(0, 1, 50, 8);
    a.preambles = preambles(rng, 8, 1024, true);
    setups = {a};
    opt.cycles = 8 * 1024 * 8;
    opt.realign_at = (50 + 3 * 1024 + 500) * 8;
    opt.expect_drops = true;
    opt.expect_drop_total = 192;
    opt.min_jobs = 5;
  } else if (opt.name == "realign_again") {
    // A second realignment in slot 3 finds its job already dropped
    CarrierSetup a = carrier(0, 1, 50, 8);
    a.preambles = preambles(rng, 8, 1024, true);
    setups = {a};
    opt.cycles = 8 * 1024 * 8;
    opt.realign_chips = {50 + 3 * 1024 + 500, 50 + 3 * 1024 + 700};
    opt.expect_drops = true;
    opt.expect_drop_total = kHyps;
    opt.searched_slots = {0, 1, 2, 4, 5, 6};
    opt.min_jobs = 6;
  } else if (opt.name == "realign_full") {
    // Search reads are held off from inside slot 1's job until after slot 3's job is ready.
    // Slot 1's job keeps a pass in flight past its deadline and slot 2's job waits, so slot 4
    // finds the three entries of carrier 0 held and counts 192 at its start. The realignment
    // in slot 4 comes before slot 3's job is ready at chip S_3 + N_W + 96, so it must count
    // nothing and leave that job to run.
    CarrierSetup a = carrier(0, 1, 50, 8);
    a.preambles = preambles(rng, 8, 1024, true);
    setups = {a};
    opt.cycles = 8 * 1024 * 8;
    opt.stall_from_chip = 50 + 2 * 1024 + 160;
    opt.stall_to_chip = 50 + 4 * 1024 + 150;
    opt.realign_chips = {50 + 4 * 1024 + 34};
    opt.drop_windows = {{50 + 4 * 1024, 50 + 4 * 1024 + 34, kHyps},
                        {50 + 4 * 1024 + 34, 50 + 4 * 1024 + 60, 0}};
    opt.expect_drops = true;
    opt.searched_slots = {0, 3, 5, 6};
    opt.min_jobs = 4;
    opt.min_aborts = 1;
  } else if (opt.name == "sizes") {
    // Every word length with every segment length
    int offset = 11;
    for (int nw = 0; nw < 3; ++nw) {
      for (int m = 0; m < 3; ++m) {
        CarrierSetup s = carrier(nw, m, offset, 60);
        s.preambles = preambles(rng, 2, 1024 << nw, false);
        setups.push_back(s);
        offset += 137;
      }
    }
    opt.cycles = 2 * 4096 * 60 + 40000;
    opt.min_jobs = 9 + 6 + 3;
  } else if (opt.name == "review_aligned") {
    // The slow carrier's job becomes ready 536 to 578 cycles before the fast jobs of one slot
    for (int c = 0; c < 15; ++c) setups.push_back(carrier(0, 1, 0, 83, 2));
    CarrierSetup slow = carrier(2, 0, 183, 332, 0);
    setups.push_back(slow);
    opt.cycles = 3ull * 4096 * 332 + 100000;
    opt.grant_rate = 0.6;
    opt.min_jobs = 15 * 40;
    opt.min_set_asides = 2;
  } else if (opt.name == "pair_m256") {
    // One pair at M 256, a terminal on both branches in most slots
    CarrierSetup a = carrier(0, 1, 37, 12);
    a.pair = true;
    a.share = 0.7;
    a.preambles = preambles(rng, 8, 1024, true);
    setups = {a, CarrierSetup()};
    opt.cycles = 8 * 1024 * 12 + 30000;
    opt.min_jobs = 7;
    opt.check_peaks = true;
  } else if (opt.name == "pair_m128") {
    // One pair at M 128, 32 lanes and six pass pairs
    CarrierSetup a = carrier(1, 0, 205, 16);
    a.pair = true;
    a.share = 0.3;
    a.preambles = preambles(rng, 4, 2048, true);
    setups = {a, CarrierSetup()};
    opt.cycles = 5 * 2048 * 16 + 40000;
    opt.min_jobs = 4;
    opt.check_peaks = true;
  } else if (opt.name == "pair_mixed") {
    // A pair at N_W 2048 and M 256 beside a faster single carrier at M 128, whose jobs set the
    // pair's job aside between pass pairs and meet its passes across the M change
    CarrierSetup a = carrier(1, 1, 90, 16);
    a.pair = true;
    a.preambles = preambles(rng, 5, 2048, false);
    CarrierSetup b = carrier(0, 0, 400, 20);
    b.preambles = preambles(rng, 8, 1024, true);
    setups = {a, CarrierSetup(), b};
    opt.cycles = (90 + 5 * 2048) * 16 + 20000;
    opt.min_jobs = 4 + 7;
    opt.min_pair_set_asides = 1;
    opt.min_gap_pairs = 4;
    opt.check_peaks = true;
  } else if (opt.name == "pair_overload") {
    // Three pairs at N_W 4096 need more than the correlator has, so pass pairs meet deadlines
    for (int c = 0; c < 3; ++c) {
      CarrierSetup a = carrier(2, 1, 300 * c, 11);
      a.pair = true;
      setups.push_back(a);
      setups.push_back(CarrierSetup());
    }

    // Give the deadlines the bench's chip period of 11 cycles
    opt.capacity = 44;
    opt.cycles = 4 * 4096 * 11;
    opt.quiet_tail = 60000;
    opt.expect_drops = true;
    opt.min_jobs = 3;
  } else if (opt.name == "pair_restart" || opt.name == "pair_restart_issue" ||
             opt.name == "pair_solo_restart_issue") {
    // Restart a pair in mid-job, the secondary a little after the primary
    CarrierSetup a = carrier(0, 1, 50, 16);
    a.pair = true;
    a.preambles = preambles(rng, 8, 1024, true);
    CarrierSetup b = carrier(0, 1, 300, 16);
    b.preambles = preambles(rng, 8, 1024, true);
    setups = {a, CarrierSetup(), b};
    opt.cycles = 9 * 1024 * 16;
    opt.restart_carrier = 0;
    opt.restart_after_job = 2;
    opt.restart_delay = 2500;
    opt.min_pair_cuts = 1;
    opt.min_jobs = 10;
    opt.min_aborts = 1;

    // Sweep the primary's restart over the secondary's pass of a pass pair, or restart the
    // secondary alone over its own pass and its primary's, the pair 30 cycles later
    if (opt.name != "pair_restart") {
      opt.restart_sweep = {{3088, 3106, kSecondaryPass}, {2032, 2050, kLaterPass}};
      opt.min_pair_cuts = 0;
      opt.min_aborts = 0;
    }
    if (opt.name == "pair_solo_restart_issue") opt.solo_lead = 30;
  } else if (opt.name == "pair_slow_ring") {
    // The secondary's chips come 40 chips after the primary's, so every job waits for them
    CarrierSetup a = carrier(0, 1, 37, 12);
    a.pair = true;
    a.lag = 40 * 12;
    a.preambles = preambles(rng, 8, 1024, true);
    setups = {a, CarrierSetup()};
    opt.cycles = 8 * 1024 * 12 + 30000;
    opt.min_jobs = 6;
    opt.min_slow_ring_jobs = 6;
  } else if (opt.name == "pair_stalled_ring") {
    // The secondary's beats stop at chip 2585, inside slot 2, and its count stays there. The
    // jobs of slots 0 and 1 run, and every later job must wait and expire on the primary's ring.
    CarrierSetup a = carrier(0, 1, 37, 12);
    a.pair = true;
    a.preambles = preambles(rng, 8, 1024, true);
    setups = {a, CarrierSetup()};
    opt.cycles = 8 * 1024 * 12 + 30000;
    opt.secondary_stop = 37 + 2 * 1024 + 500;
    opt.expect_drops = true;
    opt.expect_drop_total = 7 * kHyps;
    opt.min_jobs = 2;
    opt.min_expired = 7;
  } else if (opt.name == "pair_cycles") {
    // Three pairs in phase keep the correlator busy, a pair job costs eight passes
    CarrierSetup a = carrier(0, 1, 0, 26);
    a.pair = true;
    setups = {a, CarrierSetup(), a, CarrierSetup(), a, CarrierSetup()};
    opt.cycles = 6 * 1024 * 26;
    opt.min_jobs = 12;
    opt.measure = true;
    opt.grant_rate = 1.0;
    opt.verify_noise = 0.0;
  } else if (opt.name == "expire_first" || opt.name == "expire_second") {
    // Hold carrier 0's slot 0 job before its first pass, or after it at M 128, and release the
    // next pass around the sweep's visit that finds the deadline passed. Carrier 1's first job
    // is ready after that visit and overlaps carrier 0's next job, so both take job states.
    const bool second = opt.name == "expire_second";
    const int period = second ? 12 : 10;
    CarrierSetup a = carrier(0, second ? 0 : 1, 50, period);
    CarrierSetup b = carrier(0, 1, second ? 1280 : 1250, period);
    a.preambles = preambles(rng, 3, 1024, true);
    b.preambles = preambles(rng, 2, 1024, false);
    setups = {a, b};
    opt.hold_after = second ? 1 : 0;
    opt.release_span = 36;
    opt.cycles = second ? 38000 : 31000;
    opt.quiet_tail = second ? 1500 : 2000;
    opt.expect_drops = true;
    opt.min_jobs = 2;
  } else if (opt.name == "pair_expire_lead") {
    // Hold a pair's slot 0 job and release its first pass pair around the sweep's visit that
    // finds the job at its lead of 2 N_W + 306 cycles. CAPACITY 64 gives the deadlines the
    // bench's 16 cycles a chip, so the lead comes before the ring's expiry.
    CarrierSetup a = carrier(0, 1, 50, 16);
    a.pair = true;
    a.preambles = preambles(rng, 3, 1024, true);
    CarrierSetup b = carrier(0, 1, 1280, 16);
    b.preambles = preambles(rng, 2, 1024, false);
    setups = {a, CarrierSetup(), b};
    opt.capacity = 64;
    opt.hold_after = 0;
    opt.release_span = 36;
    opt.cycles = 48500;
    opt.quiet_tail = 1500;
    opt.expect_drops = true;
    opt.min_jobs = 2;
  } else {
    std::printf("unknown test %s\n", opt.name.c_str());
    return 2;
  }
  opt.cycles += opt.quiet_tail;
  if (opt.release_span != 0) return run_release_sweep(opt, setups);
  const int seed = Verilated::threadContextp()->randSeed();
  std::vector<std::unique_ptr<Vtb_search>> models;
  models.emplace_back(new Vtb_search);

  // Take one restart delay from the command line in place of a sweep
  if (const char* delay = Verilated::commandArgsPlusMatch("restart_delay=")) {
    if (std::strlen(delay) > 15) {
      opt.restart_delay = std::atoi(delay + 15);
      opt.restart_sweep.clear();
    }
  }
  if (opt.restart_sweep.empty()) {
    Bench bench(opt, setups, models.back().get());
    int result = bench.run();
    models.back()->final();
    return result;
  }

  // Run every delay of the sweep on a new model with the same initial state, so that the timing
  // up to the restart repeats. The models are kept to the end because the coverage file is
  // written from their counters.
  int failed = 0;
  for (const SweepRange& range : opt.restart_sweep) {
    int met = -1;
    for (int delay = range.from; delay <= range.to; ++delay) {
      Options point = opt;
      point.restart_delay = delay;
      std::printf("%s: restart delay %d\n", opt.name.c_str(), delay);
      if (models.back() == nullptr) {
        Verilated::threadContextp()->randSeed(seed);
        models.back().reset(new Vtb_search);
      }
      Bench bench(point, setups, models.back().get());
      int result = bench.run();
      if ((bench.restart_pass_kinds() & range.kinds) != 0 && delay > range.from && met < 0) {
        met = delay;
      }
      std::printf("%s: restart delay %d at cycle %lu, pass kinds %d in its cycle, %s\n",
                  opt.name.c_str(), delay, static_cast<unsigned long>(bench.restart_cycle()),
                  bench.restart_pass_kinds(), result == 0 ? "passed" : "FAILED");
      if (result != 0) failed++;
      models.emplace_back(nullptr);
    }

    // Check that the sweep held the delay one cycle before such a pass
    if (met < 0) {
      std::printf("ERROR no restart delay from %d to %d met a pass of kinds %d in its cycle\n",
                  range.from + 1, range.to, range.kinds);
      failed++;
    } else {
      std::printf("%s: delay %d met a pass of kinds %d in the restart's cycle, delay %d restarts "
                  "a cycle before it\n",
                  opt.name.c_str(), met, range.kinds, met - 1);
    }
  }
  for (std::unique_ptr<Vtb_search>& model : models) {
    if (model != nullptr) model->final();
  }
  if (failed != 0) {
    std::printf("%s: FAILED at %d sweep points\n", opt.name.c_str(), failed);
    return 1;
  }
  std::printf("%s: PASSED\n", opt.name.c_str());
  return 0;
}
