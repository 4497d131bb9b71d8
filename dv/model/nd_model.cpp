// Noddy-RACH reference model

#include "nd_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace nd {

namespace {

constexpr int64_t kI32Min = -(int64_t(1) << 31);
constexpr int64_t kI32Max = (int64_t(1) << 31) - 1;
constexpr uint64_t kU32Max = 0xffffffffull;
constexpr int kAtan[16] = {8192, 4836, 2555, 1297, 651, 326, 163, 81,
                           41,   20,   10,   5,    3,    1,   1,   0};

// Walsh signs, [s][p]
struct WalshTable {
  int8_t sign[kNumSigs][16];
  WalshTable() {
    for (int s = 0; s < kNumSigs; ++s) {
      for (int p = 0; p < 16; ++p) sign[s][p] = int8_t(walsh(s, p));
    }
  }
};

const WalshTable& walsh_table() {
  static const WalshTable table;
  return table;
}

int64_t wrap36(int64_t x) {
  const int64_t mask = (int64_t(1) << 36) - 1;
  int64_t v = x & mask;
  if (v & (int64_t(1) << 35)) v -= (int64_t(1) << 36);
  return v;
}

}  // namespace

int64_t sat32(int64_t x) { return std::min(std::max(x, kI32Min), kI32Max); }

uint32_t sat_u32(uint64_t x) { return uint32_t(std::min<uint64_t>(x, kU32Max)); }

// Codes

uint16_t gold_a_step(uint16_t s) {
  const uint16_t fb = (s ^ (s >> 1) ^ (s >> 3) ^ (s >> 4)) & 1;
  return uint16_t((fb << 12) | (s >> 1));
}

uint16_t gold_b_step(uint16_t s) {
  const uint16_t fb = (s ^ (s >> 4) ^ (s >> 5) ^ (s >> 7) ^ (s >> 9) ^ (s >> 10)) & 1;
  return uint16_t((fb << 12) | (s >> 1));
}

uint16_t cover_step(uint16_t s) {
  const uint16_t fb = (s ^ (s >> 1) ^ (s >> 2) ^ (s >> 5)) & 1;
  return uint16_t((fb << 12) | (s >> 1));
}

CodeState code_step(const CodeState& s) {
  CodeState n;
  n.gold_a = gold_a_step(s.gold_a);
  n.gold_b = gold_b_step(s.gold_b);
  n.cover = cover_step(s.cover);
  return n;
}

CodeState code_start(uint16_t gold_code) {
  CodeState s;
  s.gold_a = 0x0001;
  s.gold_b = uint16_t(gold_code & 0x1fff);
  s.cover = 0x1fff;
  return s;
}

int gold_bit(const CodeState& s) { return (s.gold_a ^ s.gold_b) & 1; }

int cover_index(const CodeState& s) { return s.cover & 3; }

int walsh(int s, int p) { return (__builtin_popcount(unsigned(s & p)) & 1) ? -1 : 1; }

Codes make_codes(uint16_t gold_code) {
  Codes c;
  c.gold_code = gold_code;
  c.gold_bits.resize(kMaxWordChips);
  c.gold.resize(kMaxWordChips);
  c.cover.resize(kMaxWordChips);
  CodeState s = code_start(gold_code);
  for (int n = 0; n < kMaxWordChips; ++n) {
    if (n % kTableStride == 0 && n / kTableStride < kTableDepth) c.table[n / kTableStride] = s;
    c.gold_bits[n] = uint8_t(gold_bit(s));
    c.gold[n] = int8_t(1 - 2 * gold_bit(s));
    c.cover[n] = uint8_t(cover_index(s));
    s = code_step(s);
  }
  return c;
}

std::vector<uint8_t> gold_bits(uint16_t gold_code, int nw) {
  std::vector<uint8_t> bits(nw);
  CodeState s = code_start(gold_code);
  for (int n = 0; n < nw; ++n) {
    bits[n] = uint8_t(gold_bit(s));
    s = code_step(s);
  }
  return bits;
}

std::vector<uint8_t> cover_indices(int nw) {
  std::vector<uint8_t> k(nw);
  CodeState s = code_start(1);
  for (int n = 0; n < nw; ++n) {
    k[n] = uint8_t(cover_index(s));
    s = code_step(s);
  }
  return k;
}

std::array<CodeState, kTableDepth> segment_table(uint16_t gold_code) {
  return make_codes(gold_code).table;
}

Cint derotate(const Cint& x, int k) {
  switch (k & 3) {
    case 0: return x;
    case 1: return Cint{x.im, -x.re};
    case 2: return Cint{-x.re, -x.im};
    default: return Cint{-x.im, x.re};
  }
}

Cdouble derotate(const Cdouble& x, int k) {
  switch (k & 3) {
    case 0: return x;
    case 1: return Cdouble(x.imag(), -x.real());
    case 2: return -x;
    default: return Cdouble(-x.imag(), x.real());
  }
}

// Ingress

int requantize(int x, uint16_t gain) {
  const int64_t t = (int64_t(x) * int64_t(gain)) >> 13;
  return int(std::min<int64_t>(std::max<int64_t>(t, -8), 7));
}

void Agc::restart(uint16_t gain_init, uint8_t target, bool freeze) {
  gain_init_ = gain_init;
  gain_ = gain_init;
  target_ = target;
  freeze_ = freeze;
  acc_ = 0;
  count_ = 0;
}

void Agc::take(const Iq& x, int& u_i, int& u_q) {
  u_i = requantize(x.i, gain_);
  u_q = requantize(x.q, gain_);
  acc_ += uint32_t(std::abs(level_value(u_i)) + std::abs(level_value(u_q)));
  if (++count_ < kAgcBlock) return;

  // Apply the gain law at the block end
  const uint32_t tgt = uint32_t(target_) << 5;
  if (freeze_) {
    gain_ = gain_init_;
  } else if (acc_ > tgt + (tgt >> 3)) {
    gain_ = uint16_t(gain_ - (gain_ >> 4));
  } else if (acc_ < tgt - (tgt >> 3)) {
    gain_ = uint16_t(std::min<uint32_t>(uint32_t(gain_) + (gain_ >> 4), 65535));
  }
  acc_ = 0;
  count_ = 0;
}

uint16_t pack_chip(int even_i, int even_q, int odd_i, int odd_q) {
  return uint16_t((even_i & 15) | ((even_q & 15) << 4) | ((odd_i & 15) << 8) |
                  ((odd_q & 15) << 12));
}

void IngressCarrier::restart(uint16_t gain_init, uint8_t target, bool freeze, int nw) {
  agc_.restart(gain_init, target, freeze);
  nw_ = nw;
  odd_ = false;
  even_i_ = 0;
  even_q_ = 0;
  chips_ = 0;
  open_.fill(0);
}

bool IngressCarrier::beat(const Iq& x, RingWrite& write) {
  int u_i = 0;
  int u_q = 0;
  agc_.take(x, u_i, u_q);
  last_v_i = int8_t(level_value(u_i));
  last_v_q = int8_t(level_value(u_q));
  if (!odd_) {
    even_i_ = u_i;
    even_q_ = u_q;
    odd_ = true;
    return false;
  }

  // Close the chip and write its whole ring word
  odd_ = false;
  const uint32_t ring_chip = uint32_t(chips_ % uint64_t(ring_chips(nw_)));
  const int lane = int(ring_chip & 15);
  if (lane == 0) open_.fill(0);
  open_[lane] = pack_chip(even_i_, even_q_, u_i, u_q);
  write.word = ring_chip >> 4;
  write.chip = chips_;
  write.data = open_;
  ++chips_;
  return true;
}

// Block floating point, DPDI and magnitude

int bfp_exponent(const Cint* z, int count) {
  int64_t lo = 0;
  int64_t hi = 0;
  for (int i = 0; i < count; ++i) {
    lo = std::min({lo, z[i].re, z[i].im});
    hi = std::max({hi, z[i].re, z[i].im});
  }
  int e = 0;
  while (lo < -(int64_t(128) << e) || hi > (int64_t(127) << e)) ++e;
  return e;
}

int64_t bfp_mantissa(int64_t c, int e) {
  const int64_t round = e > 0 ? (int64_t(1) << (e - 1)) : 0;
  return (c + round) >> e;
}

Bfp normalize16(const std::array<Cint, kNumSigs>& z) {
  Bfp b;
  b.exp = bfp_exponent(z.data(), kNumSigs);
  for (int s = 0; s < kNumSigs; ++s) {
    b.mant[s].re = bfp_mantissa(z[s].re, b.exp);
    b.mant[s].im = bfp_mantissa(z[s].im, b.exp);
  }
  return b;
}

void normalize1(const Cint& z, Cint& mant, int& exp) {
  exp = bfp_exponent(&z, 1);
  mant.re = bfp_mantissa(z.re, exp);
  mant.im = bfp_mantissa(z.im, exp);
}

void dpdi_accumulate(Cint& sum, const Cint& cur, int e_cur, const Cint& prev, int e_prev) {
  const int64_t d_re = cur.re * prev.re + cur.im * prev.im;
  const int64_t d_im = cur.im * prev.re - cur.re * prev.im;
  const int shift = e_cur + e_prev;
  sum.re = sat32(sum.re + d_re * (int64_t(1) << shift));
  sum.im = sat32(sum.im + d_im * (int64_t(1) << shift));
}

uint32_t magnitude(const Cint& s) {
  const uint64_t a = uint64_t(std::llabs(s.re));
  const uint64_t b = uint64_t(std::llabs(s.im));
  const uint64_t hi = std::max(a, b);
  const uint64_t lo = std::min(a, b);
  return sat_u32(hi + (lo >> 2) + (lo >> 3));
}

// Search

void search_sums_hyp(const std::vector<Cint>& r, size_t first, int h, int nw, int m,
                     const Codes& codes, std::array<Cint, kNumSigs>& sum) {
  const WalshTable& wt = walsh_table();
  const int segments = nw / m;
  Bfp prev;
  for (int l = 0; l < segments; ++l) {
    // Accumulate the 16 phase sums of the segment
    int64_t a_re[16] = {0};
    int64_t a_im[16] = {0};
    for (int n = l * m; n < (l + 1) * m; ++n) {
      const size_t i = first + size_t(2 * n + h);
      const Cint x = pair_value(r[i], r[i + 1]);
      const int g = codes.gold[n];
      a_re[n & 15] += g * x.re;
      a_im[n & 15] += g * x.im;
    }

    // Transform to 16 signatures
    std::array<Cint, kNumSigs> z{};
    for (int s = 0; s < kNumSigs; ++s) {
      for (int p = 0; p < 16; ++p) {
        z[s].re += wt.sign[s][p] * a_re[p];
        z[s].im += wt.sign[s][p] * a_im[p];
      }
    }

    // Normalize and accumulate the differential products
    const Bfp cur = normalize16(z);
    if (l > 0) {
      for (int s = 0; s < kNumSigs; ++s) {
        dpdi_accumulate(sum[s], cur.mant[s], cur.exp, prev.mant[s], prev.exp);
      }
    }
    prev = cur;
  }
}

namespace {

// Statistics of the 16 signatures from their DPDI sums
std::array<uint32_t, kNumSigs> magnitudes(const std::array<Cint, kNumSigs>& sum) {
  std::array<uint32_t, kNumSigs> t{};
  for (int s = 0; s < kNumSigs; ++s) t[s] = magnitude(sum[s]);
  return t;
}

std::array<double, kNumSigs> magnitudes(const std::array<Cdouble, kNumSigs>& sum) {
  std::array<double, kNumSigs> t{};
  for (int s = 0; s < kNumSigs; ++s) t[s] = std::abs(sum[s]);
  return t;
}

}  // namespace

std::array<uint32_t, kNumSigs> search_stats_hyp(const std::vector<Cint>& r, size_t first,
                                                int h, int nw, int m, const Codes& codes) {
  std::array<Cint, kNumSigs> sum{};
  search_sums_hyp(r, first, h, nw, m, codes, sum);
  return magnitudes(sum);
}

std::array<uint32_t, kNumSigs> search_stats_hyp_pair(const std::vector<Cint>& primary,
                                                     size_t first_primary,
                                                     const std::vector<Cint>& secondary,
                                                     size_t first_secondary, int h, int nw,
                                                     int m, const Codes& codes) {
  // Continue the primary's sums with the secondary's pass
  std::array<Cint, kNumSigs> sum{};
  search_sums_hyp(primary, first_primary, h, nw, m, codes, sum);
  search_sums_hyp(secondary, first_secondary, h, nw, m, codes, sum);
  return magnitudes(sum);
}

StatGrid search_stats_pair(const std::vector<Cint>& primary, size_t first_primary,
                           const std::vector<Cint>& secondary, size_t first_secondary, int nw,
                           int m, const Codes& codes) {
  StatGrid t(kNumHyps);
  for (int h = 0; h < kNumHyps; ++h) {
    t[h] = search_stats_hyp_pair(primary, first_primary, secondary, first_secondary, h, nw, m,
                                 codes);
  }
  return t;
}

StatGrid search_stats(const std::vector<Cint>& r, size_t first, int nw, int m,
                      const Codes& codes) {
  StatGrid t(kNumHyps);
  for (int h = 0; h < kNumHyps; ++h) t[h] = search_stats_hyp(r, first, h, nw, m, codes);
  return t;
}

namespace {

// Exact DPDI sums of one hypothesis, added to sum
void search_sums_hyp_float(const std::vector<Cdouble>& r, size_t first, int h, int nw, int m,
                           const Codes& codes, std::array<Cdouble, kNumSigs>& sum) {
  const WalshTable& wt = walsh_table();
  const int segments = nw / m;
  std::array<Cdouble, kNumSigs> prev{};
  for (int l = 0; l < segments; ++l) {
    Cdouble a[16];
    for (int n = l * m; n < (l + 1) * m; ++n) {
      const size_t i = first + size_t(2 * n + h);
      a[n & 15] += double(codes.gold[n]) * pair_value(r[i], r[i + 1]);
    }
    std::array<Cdouble, kNumSigs> z{};
    for (int s = 0; s < kNumSigs; ++s) {
      for (int p = 0; p < 16; ++p) z[s] += double(wt.sign[s][p]) * a[p];
    }
    if (l > 0) {
      for (int s = 0; s < kNumSigs; ++s) sum[s] += z[s] * std::conj(prev[s]);
    }
    prev = z;
  }
}

}  // namespace

std::array<double, kNumSigs> search_stats_hyp_float(const std::vector<Cdouble>& r,
                                                    size_t first, int h, int nw, int m,
                                                    const Codes& codes) {
  std::array<Cdouble, kNumSigs> sum{};
  search_sums_hyp_float(r, first, h, nw, m, codes, sum);
  return magnitudes(sum);
}

std::array<double, kNumSigs> search_stats_hyp_pair_float(const std::vector<Cdouble>& primary,
                                                         size_t first_primary,
                                                         const std::vector<Cdouble>& secondary,
                                                         size_t first_secondary, int h, int nw,
                                                         int m, const Codes& codes) {
  std::array<Cdouble, kNumSigs> sum{};
  search_sums_hyp_float(primary, first_primary, h, nw, m, codes, sum);
  search_sums_hyp_float(secondary, first_secondary, h, nw, m, codes, sum);
  return magnitudes(sum);
}

StatGridFloat search_stats_pair_float(const std::vector<Cdouble>& primary, size_t first_primary,
                                      const std::vector<Cdouble>& secondary,
                                      size_t first_secondary, int nw, int m, const Codes& codes) {
  StatGridFloat t(kNumHyps);
  for (int h = 0; h < kNumHyps; ++h) {
    t[h] = search_stats_hyp_pair_float(primary, first_primary, secondary, first_secondary, h, nw,
                                       m, codes);
  }
  return t;
}

StatGridFloat search_stats_float(const std::vector<Cdouble>& r, size_t first, int nw, int m,
                                 const Codes& codes) {
  StatGridFloat t(kNumHyps);
  for (int h = 0; h < kNumHyps; ++h) t[h] = search_stats_hyp_float(r, first, h, nw, m, codes);
  return t;
}

// Verification

uint32_t WordStats::cpre() const { return std::max({t_early, t_ontime, t_late}); }

uint32_t WordStats::cuw() const { return std::max({u_early, u_ontime, u_late}); }

namespace {

// Correlate segment l at offset d with the word and CUW codes
void correlate_segment(const std::vector<Cint>& r, size_t first, int h, int d, int sig, int l,
                       int m, const Codes& codes, Cint& z_word, Cint& z_cuw) {
  const WalshTable& wt = walsh_table();
  z_word = Cint{};
  z_cuw = Cint{};
  for (int n = l * m; n < (l + 1) * m; ++n) {
    const size_t i = size_t(int64_t(first) + 2 * n + h + d);
    const Cint x = pair_value(r[i], r[i + 1]);
    const int c = codes.gold[n] * wt.sign[sig][n & 15];
    z_word.re += c * x.re;
    z_word.im += c * x.im;
    const Cint y = derotate(x, codes.cover[n]);
    z_cuw.re += c * y.re;
    z_cuw.im += c * y.im;
  }
}

// Shifted DPDI product of two normalized values, never saturated
Cint dpdi_product(const Cint& cur, int e_cur, const Cint& prev, int e_prev) {
  const int shift = e_cur + e_prev;
  return Cint{(cur.re * prev.re + cur.im * prev.im) * (int64_t(1) << shift),
              (cur.im * prev.re - cur.re * prev.im) * (int64_t(1) << shift)};
}

}  // namespace

std::vector<SegmentProducts> word_products(const std::vector<Cint>& r, size_t first, int h,
                                           int sig, int nw, int m, const Codes& codes) {
  const int segments = nw / m;
  std::vector<SegmentProducts> out(size_t(std::max(0, segments - 1)));
  for (int d = -1; d <= 1; ++d) {
    Cint prev_word;
    Cint prev_cuw;
    int e_prev_word = 0;
    int e_prev_cuw = 0;
    for (int l = 0; l < segments; ++l) {
      Cint z_word;
      Cint z_cuw;
      correlate_segment(r, first, h, d, sig, l, m, codes, z_word, z_cuw);
      Cint m_word;
      Cint m_cuw;
      int e_word = 0;
      int e_cuw = 0;
      normalize1(z_word, m_word, e_word);
      normalize1(z_cuw, m_cuw, e_cuw);
      if (l > 0) {
        out[size_t(l - 1)][size_t(d + 1)] = dpdi_product(m_word, e_word, prev_word, e_prev_word);
        out[size_t(l - 1)][size_t(d + 4)] = dpdi_product(m_cuw, e_cuw, prev_cuw, e_prev_cuw);
      }
      prev_word = m_word;
      prev_cuw = m_cuw;
      e_prev_word = e_word;
      e_prev_cuw = e_cuw;
    }
  }
  return out;
}

void WordSums::add(const SegmentProducts& p) {
  for (int k = 0; k < kWordSums; ++k) {
    sum[size_t(k)].re = sat32(sum[size_t(k)].re + p[size_t(k)].re);
    sum[size_t(k)].im = sat32(sum[size_t(k)].im + p[size_t(k)].im);
  }
}

WordStats WordSums::stats() const {
  const std::array<Cint, kWordSums>& s = sum;
  WordStats out;
  out.t_early = magnitude(s[0]);
  out.t_ontime = magnitude(s[1]);
  out.t_late = magnitude(s[2]);
  out.u_early = magnitude(s[3]);
  out.u_ontime = magnitude(s[4]);
  out.u_late = magnitude(s[5]);
  out.s_ontime = s[1];
  out.su_ontime = s[4];
  return out;
}

WordStats word_stats(const std::vector<Cint>& r, size_t first, int h, int sig, int nw, int m,
                     const Codes& codes) {
  WordSums sums;
  for (const SegmentProducts& p : word_products(r, first, h, sig, nw, m, codes)) sums.add(p);
  return sums.stats();
}

WordStats word_stats_pair(const std::vector<Cint>& primary, size_t first_primary,
                          const std::vector<Cint>& secondary, size_t first_secondary, int h,
                          int sig, int nw, int m, const Codes& codes) {
  WordSums sums;
  for (const SegmentProducts& p : word_products(primary, first_primary, h, sig, nw, m, codes)) {
    sums.add(p);
  }
  for (const SegmentProducts& p :
       word_products(secondary, first_secondary, h, sig, nw, m, codes)) {
    sums.add(p);
  }
  return sums.stats();
}

namespace {

// Exact sums of one word, early, on-time and late of the word code and then of the CUW code
std::array<Cdouble, kWordSums> word_sums_float(const std::vector<Cdouble>& r, size_t first,
                                               int h, int sig, int nw, int m,
                                               const Codes& codes) {
  const WalshTable& wt = walsh_table();
  const int segments = nw / m;
  std::array<Cdouble, kWordSums> sums{};
  for (int d = -1; d <= 1; ++d) {
    Cdouble sum_word;
    Cdouble sum_cuw;
    Cdouble prev_word;
    Cdouble prev_cuw;
    for (int l = 0; l < segments; ++l) {
      Cdouble z_word;
      Cdouble z_cuw;
      for (int n = l * m; n < (l + 1) * m; ++n) {
        const size_t i = size_t(int64_t(first) + 2 * n + h + d);
        const Cdouble x = pair_value(r[i], r[i + 1]);
        const double c = double(codes.gold[n] * wt.sign[sig][n & 15]);
        z_word += c * x;
        z_cuw += c * derotate(x, codes.cover[n]);
      }
      if (l > 0) {
        sum_word += z_word * std::conj(prev_word);
        sum_cuw += z_cuw * std::conj(prev_cuw);
      }
      prev_word = z_word;
      prev_cuw = z_cuw;
    }
    sums[size_t(d + 1)] = sum_word;
    sums[size_t(d + 4)] = sum_cuw;
  }
  return sums;
}

WordStatsFloat float_stats(const std::array<Cdouble, kWordSums>& s) {
  WordStatsFloat out;
  out.t_early = std::abs(s[0]);
  out.t_ontime = std::abs(s[1]);
  out.t_late = std::abs(s[2]);
  out.u_early = std::abs(s[3]);
  out.u_ontime = std::abs(s[4]);
  out.u_late = std::abs(s[5]);
  out.s_ontime = s[1];
  out.su_ontime = s[4];
  return out;
}

}  // namespace

WordStatsFloat word_stats_float(const std::vector<Cdouble>& r, size_t first, int h, int sig,
                                int nw, int m, const Codes& codes) {
  return float_stats(word_sums_float(r, first, h, sig, nw, m, codes));
}

WordStatsFloat word_stats_pair_float(const std::vector<Cdouble>& primary, size_t first_primary,
                                     const std::vector<Cdouble>& secondary,
                                     size_t first_secondary, int h, int sig, int nw, int m,
                                     const Codes& codes) {
  std::array<Cdouble, kWordSums> s = word_sums_float(primary, first_primary, h, sig, nw, m, codes);
  const std::array<Cdouble, kWordSums> t =
      word_sums_float(secondary, first_secondary, h, sig, nw, m, codes);
  for (int k = 0; k < kWordSums; ++k) s[size_t(k)] += t[size_t(k)];
  return float_stats(s);
}

// Noise estimator

uint32_t noise_mean(uint64_t sum) {
  const uint64_t sum44 = sum & ((uint64_t(1) << 44) - 1);
  return sat_u32((sum44 * 43691ull) >> 27);
}

uint32_t scale_4p4(uint32_t n, uint8_t factor) {
  return sat_u32((uint64_t(n) * factor) >> 4);
}

bool NoiseEstimator::update(const StatGrid& t, const NoiseParams& p) {
  const uint32_t limit = scale_4p4(noise_, p.exclusion);
  uint64_t censored = 0;
  uint64_t uncensored = 0;
  uint32_t excluded = 0;
  for (const auto& row : t) {
    for (uint32_t v : row) {
      uncensored += v;
      if (v > limit) {
        censored += noise_;
        ++excluded;
      } else {
        censored += v;
      }
    }
  }
  last_censored = censored;
  last_uncensored = uncensored;
  last_excluded = excluded;

  // Apply the three update cases in order
  if (!valid_) {
    noise_ = std::max(p.floor, noise_mean(uncensored));
    valid_ = true;
    return true;
  }
  if (excluded > uint32_t(kStatsPerJob / 2)) {
    noise_ = std::max(p.floor, noise_mean(uncensored));
    return true;
  }
  const int64_t diff = int64_t(noise_mean(censored)) - int64_t(noise_);
  const int64_t next = int64_t(noise_) + (diff >> p.shift);
  noise_ = std::max(p.floor, uint32_t(next));
  return false;
}

uint32_t NoiseEstimator::th_cpre(const NoiseParams& p) const {
  return scale_4p4(noise_, p.xi_cpre);
}

uint32_t NoiseEstimator::th_cuw(const NoiseParams& p) const { return scale_4p4(noise_, p.xi_cuw); }

uint32_t NoiseEstimator::th_ver(const NoiseParams& p) const { return scale_4p4(noise_, p.xi_ver); }

// Peak manager

uint32_t pos_distance(uint32_t a, uint32_t b, int nw) {
  const uint32_t span = uint32_t(2 * nw);
  const uint32_t d = (a + span - (b % span)) % span;
  return std::min(d, span - d);
}

PeakResult find_peaks(const StatGrid& t, uint32_t th_cpre, bool estimate_valid, uint8_t sidelobe,
                      int carrier, uint32_t slot, uint64_t start_chip, int nw,
                      const std::vector<Owner>& owners) {
  PeakResult out;
  if (!estimate_valid) return out;

  auto local_max = [&](int h, int s) {
    const uint32_t v = t[h][s];
    if (h > 0 && !(v > t[h - 1][s])) return false;
    if (h < kNumHyps - 1 && !(v >= t[h + 1][s])) return false;
    return true;
  };

  std::vector<Candidate> kept;
  const uint32_t span = uint32_t(2 * nw);
  for (int h = 0; h < kNumHyps; ++h) {
    // Strongest statistic within one half-chip, every signature
    uint32_t tmax = 0;
    for (int hh = std::max(0, h - 1); hh <= std::min(kNumHyps - 1, h + 1); ++hh) {
      for (int s = 0; s < kNumSigs; ++s) tmax = std::max(tmax, t[hh][s]);
    }
    const uint64_t side = (uint64_t(sidelobe) * tmax) >> 8;

    for (int s = 0; s < kNumSigs; ++s) {
      const uint32_t v = t[h][s];
      if (!(v > th_cpre)) continue;
      if (!local_max(h, s)) continue;
      if (uint64_t(v) < side) continue;
      if (h >= 2 && local_max(h - 2, s) && t[h - 2][s] >= v) continue;
      if (h + 2 < kNumHyps && local_max(h + 2, s) && t[h + 2][s] > v) continue;

      // Suppress a candidate that a live context or tombstone owns
      const uint32_t pos = uint32_t((2 * start_chip + uint64_t(h)) % span);
      int hit = -1;
      for (size_t i = 0; i < owners.size(); ++i) {
        const Owner& o = owners[i];
        if (o.valid && o.carrier == carrier && o.sig == s && pos_distance(pos, o.pos, nw) <= 2) {
          hit = int(i);
          break;
        }
      }
      if (hit >= 0) {
        out.owner_hits.push_back(hit);
        out.owner_orders.push_back(owners[size_t(hit)].order);
        continue;
      }

      Candidate c;
      c.carrier = carrier;
      c.sig = s;
      c.h = h;
      c.t = v;
      c.slot = slot;
      c.start_chip = start_chip;
      c.pos = pos;
      kept.push_back(c);
    }
  }

  // Release the eight strongest, ties to the lower h and then the lower s
  std::stable_sort(kept.begin(), kept.end(), [](const Candidate& a, const Candidate& b) {
    if (a.t != b.t) return a.t > b.t;
    if (a.h != b.h) return a.h < b.h;
    return a.sig < b.sig;
  });
  for (size_t i = 0; i < kept.size(); ++i) {
    if (i < size_t(kMaxCand)) {
      out.released.push_back(kept[i]);
    } else {
      ++out.dropped;
    }
  }
  return out;
}

// Estimator

int16_t cordic_freq(int64_t x, int64_t y) {
  x = wrap36(x);
  y = wrap36(y);
  const uint64_t mag = std::max(uint64_t(std::llabs(x)), uint64_t(std::llabs(y)));
  if (mag == 0) return 0;

  // Shift the leading one of the larger magnitude to bit 30
  const int msb = 63 - __builtin_clzll(mag);
  if (msb <= 30) {
    x = wrap36(x * (int64_t(1) << (30 - msb)));
    y = wrap36(y * (int64_t(1) << (30 - msb)));
  } else {
    x >>= msb - 30;
    y >>= msb - 30;
  }

  int64_t phi = 0;
  if (x < 0) {
    phi = (y >= 0) ? 32768 : -32768;
    x = wrap36(-x);
    y = wrap36(-y);
  }
  for (int i = 0; i < 16; ++i) {
    const int64_t xs = x >> i;
    const int64_t ys = y >> i;
    if (y >= 0) {
      x = wrap36(x + ys);
      y = wrap36(y - xs);
      phi += kAtan[i];
    } else {
      x = wrap36(x - ys);
      y = wrap36(y + xs);
      phi -= kAtan[i];
    }
  }
  return int16_t(uint16_t(phi & 0xffff));
}

int16_t timing_value(int h, uint32_t early, uint32_t ontime, uint32_t late) {
  const int64_t num = int64_t(late) - int64_t(early);
  const int64_t hi = std::max<int64_t>(early, late);
  const int64_t lo = std::min<int64_t>(early, late);
  const int64_t den = 2 * int64_t(ontime) + hi - 3 * lo;
  int64_t delta = 0;
  if (den > 0) {
    const int64_t mag = std::min<int64_t>(32, (32 * 3 * std::llabs(num)) / den);
    delta = num > 0 ? mag : (num < 0 ? -mag : 0);
  }
  return int16_t(uint16_t((int64_t(h) * 64 + delta) & 0xffff));
}

std::array<uint32_t, 8> pack_report(const ReportFields& f) {
  std::array<uint32_t, 8> w{};
  w[0] = uint32_t(f.seq) | (uint32_t(f.carrier & 15) << 16) | (uint32_t(f.sig & 15) << 20) |
         (uint32_t(uint8_t(f.ending) & 3) << 24) | (uint32_t(f.pair) << 26);
  w[1] = uint32_t(uint16_t(f.slot)) | (uint32_t(uint16_t(f.timing)) << 16);
  w[2] = uint32_t(uint16_t(f.freq)) | (uint32_t(f.pw & 31) << 16) | (uint32_t(f.md & 31) << 21) |
         (uint32_t(f.m_code & 3) << 26);
  w[3] = f.cpre;
  w[4] = f.cuw;
  w[5] = f.noise;
  w[6] = f.pos & 0x1fff;
  w[7] = 0;
  return w;
}

ReportFields unpack_report(const std::array<uint32_t, 8>& w) {
  ReportFields f;
  f.seq = uint16_t(w[0] & 0xffff);
  f.carrier = int((w[0] >> 16) & 15);
  f.sig = int((w[0] >> 20) & 15);
  f.ending = Ending((w[0] >> 24) & 3);
  f.pair = (w[0] >> 26) & 1;
  f.slot = uint16_t(w[1] & 0xffff);
  f.timing = int16_t(uint16_t(w[1] >> 16));
  f.freq = int16_t(uint16_t(w[2] & 0xffff));
  f.pw = int((w[2] >> 16) & 31);
  f.md = int((w[2] >> 21) & 31);
  f.m_code = int((w[2] >> 26) & 3);
  f.cpre = w[3];
  f.cuw = w[4];
  f.noise = w[5];
  f.pos = w[6] & 0x1fff;
  return f;
}

// Controller rules

namespace {
int cuw_shift = 0;
}  // namespace

void set_cuw_ratio_shift(int shift) { cuw_shift = shift; }

int cuw_ratio_shift() { return cuw_shift; }

WordDecision apply_word_rules(Context& c, int w, const WordStats& s, uint32_t th_ver,
                              uint32_t th_cuw, uint32_t th_cpre, uint8_t sidelobe,
                              uint16_t nearfar) {
  WordDecision d;
  const uint32_t cpre = s.cpre();
  const uint32_t cuw = s.cuw();
  c.words_done = w;
  c.last_cpre = cpre;
  c.side_cpre = uint32_t((uint64_t(sidelobe) * cpre) >> 8);
  c.cuw_level = cuw;

  auto add = [&](uint32_t e, uint32_t o, uint32_t l, const Cint& sum) {
    c.acc_early = sat_u32(uint64_t(c.acc_early) + e);
    c.acc_ontime = sat_u32(uint64_t(c.acc_ontime) + o);
    c.acc_late = sat_u32(uint64_t(c.acc_late) + l);
    c.acc_re = wrap36(c.acc_re + sum.re);
    c.acc_im = wrap36(c.acc_im + sum.im);
  };

  // An ordinary word of a strong preamble can pass Th_CUW on the CUW code, so PTI also needs the
  // CUW statistic above the word's own Cpre statistic
  if (cuw > th_cuw && (uint64_t(cuw) << cuw_shift) > cpre) {
    add(s.u_early, s.u_ontime, s.u_late, s.su_ontime);
    d.ended = true;
    d.ending = Ending::kPti;
  } else if (w >= c.r && cpre > th_cpre) {
    // A last word that passes Th_Cpre without its unique word belongs to a preamble still
    // running, so end with no report and no tombstone and let the search find the rest of it.
    // Th_ver would also take the noise of a missed unique word.
    d.ended = true;
    d.ending = Ending::kReject;
    d.reason = Reason::kRunning;
  } else if (w >= c.r) {
    d.ended = true;
    d.ending = Ending::kMdp;
  } else if (cpre > th_ver) {
    ++c.pw;
    c.cpre_level = cpre;
    set_cpre_level(c, cpre, nearfar);
    add(s.t_early, s.t_ontime, s.t_late, s.s_ontime);
    d.passed = true;
  } else {
    ++c.md;
    if (c.md > c.nmd) {
      d.ended = true;
      d.ending = Ending::kReject;
      d.reason = Reason::kMissed;
    }
  }
  return d;
}

uint32_t nearfar_scale(uint32_t x, uint16_t nearfar) {
  return uint32_t((uint64_t(nearfar) * x) >> 12);
}

double nearfar_scale(double x, uint16_t nearfar) { return double(nearfar) * x / 4096.0; }

uint32_t job_max(const StatGrid& t) {
  uint32_t most = 0;
  for (const auto& row : t) {
    for (uint32_t v : row) most = std::max(most, v);
  }
  return most;
}

double job_max(const StatGridFloat& t) {
  double most = 0;
  for (const auto& row : t) {
    for (double v : row) most = std::max(most, v);
  }
  return most;
}

uint32_t search_threshold(uint32_t th_cpre, uint16_t nearfar, uint32_t tprev, uint32_t lmax) {
  return std::max(th_cpre, nearfar_scale(std::max(tprev, lmax), nearfar));
}

double search_threshold(double th_cpre, uint16_t nearfar, double tprev, double lmax) {
  return std::max(th_cpre, nearfar_scale(std::max(tprev, lmax), nearfar));
}

void set_cpre_level(Context& c, uint32_t level, uint16_t nearfar) {
  c.live_cpre = level;
  c.near_cpre = nearfar_scale(level, nearfar);
}

int nearfar_check(const Context& a, const Context& b) {
  if (!a.live || !b.live || a.carrier != b.carrier) return 0;
  if (pos_distance(a.pos, b.pos, a.nw) > kNearFarSpan) return 0;
  return (a.live_cpre < b.near_cpre ? 1 : 0) | (b.live_cpre < a.near_cpre ? 2 : 0);
}

int nearfar_check(double level_a, double level_b, uint16_t nearfar) {
  return (level_a < nearfar_scale(level_b, nearfar) ? 1 : 0) |
         (level_b < nearfar_scale(level_a, nearfar) ? 2 : 0);
}

bool nearfar_turns_ending(const Context& x, const Context& y) {
  return (nearfar_check(x, y) & 1) != 0;
}

bool nearfar_turns_ending(double level_x, double level_y, uint16_t nearfar) {
  return level_x < nearfar_scale(level_y, nearfar);
}

int converge(const Context& a, int ia, const Context& b, int ib) {
  if (!a.live || !b.live || a.carrier != b.carrier || a.sig == b.sig) return -1;
  if (a.words_done < 1 || b.words_done < 1) return -1;
  if (pos_distance(a.pos, b.pos, a.nw) > 2) return -1;
  if (a.last_cpre < b.side_cpre) return ia;
  if (b.last_cpre < a.side_cpre) return ib;
  return -1;
}

bool displaceable(const Context& c) {
  return c.live && c.words_done >= 1 && c.pw == 1 && c.md >= 1;
}

int choose_context(const std::array<Context, kNumCtx>& ctx, bool& displace) {
  displace = false;
  for (int i = 0; i < kNumCtx; ++i) {
    if (!ctx[i].live) return i;
  }
  for (int i = 0; i < kNumCtx; ++i) {
    if (displaceable(ctx[i])) {
      displace = true;
      return i;
    }
  }
  return -1;
}

int context_weight(const Context& c) { return c.live ? (c.paired ? 2 : 1) : 0; }

int live_weight(const std::array<Context, kNumCtx>& ctx) {
  int weight = 0;
  for (const Context& c : ctx) weight += context_weight(c);
  return weight;
}

Allocation choose_by_weight(const std::array<Context, kNumCtx>& ctx, bool paired) {
  const int need = paired ? 2 : 1;
  int weight = live_weight(ctx);

  // Plan the displacements before making any, so that a candidate that cannot fit ends nothing
  std::vector<int> displaced;
  for (int i = 0; i < kNumCtx && weight + need > kMaxWeight; ++i) {
    if (!displaceable(ctx[i])) continue;
    displaced.push_back(i);
    weight -= context_weight(ctx[i]);
  }
  Allocation a;
  if (weight + need > kMaxWeight) return a;

  // Take the lowest-numbered context that is free once the displacements are made. Below
  // kMaxWeight some context is always free.
  for (int i = 0; i < kNumCtx && a.ctx < 0; ++i) {
    if (!ctx[i].live || std::find(displaced.begin(), displaced.end(), i) != displaced.end()) {
      a.ctx = i;
    }
  }
  a.displaced = displaced;
  return a;
}

// Tombstone table

int tomb_entry(const TombTable& tombs, const uint64_t* chips) {
  // Take a free entry first
  for (int t = 0; t < kNumTombs; ++t) {
    if (!tombs[t].live(chips[tombs[t].carrier])) return t;
  }

  // Replace the entry placed earliest
  int oldest = 0;
  for (int t = 1; t < kNumTombs; ++t) {
    if (tombs[t].order < tombs[oldest].order) oldest = t;
  }
  return oldest;
}

void renew_tombs(TombTable& tombs, const std::vector<int>& entries, uint64_t now) {
  std::vector<uint64_t> orders;
  for (int e : entries) orders.push_back(tombs[e].order);
  renew_tombs(tombs, entries, orders, now);
}

void renew_tombs(TombTable& tombs, const std::vector<int>& entries,
                 const std::vector<uint64_t>& orders, uint64_t now) {
  std::vector<bool> done(kNumTombs, false);
  for (size_t i = 0; i < entries.size(); ++i) {
    const int e = entries[i];
    if (done[e]) continue;
    done[e] = true;
    Tombstone& t = tombs[e];

    // Skip an entry that expired, was cleared or was placed anew before the release
    if (!t.live(now)) continue;
    if (i < orders.size() && orders[i] != t.order) continue;
    const uint64_t renewed =
        std::min(now + 2 * uint64_t(t.nw), t.created + uint64_t(t.r + 1) * uint64_t(t.nw));
    if (renewed > t.expiry) t.expiry = renewed;
  }
}

ReportFields ending_report(const Context& c, Ending e, uint32_t noise, uint16_t seq) {
  ReportFields f;
  f.seq = seq;
  f.carrier = c.carrier;
  f.sig = c.sig;
  f.ending = e;
  f.slot = uint16_t(c.slot);
  f.timing = timing_value(c.h, c.acc_early, c.acc_ontime, c.acc_late);
  f.freq = cordic_freq(c.acc_re, c.acc_im);
  f.pw = c.pw;
  f.md = c.md;
  f.m_code = c.m == 128 ? 0 : (c.m == 256 ? 1 : 2);
  f.cpre = c.cpre_level;
  f.cuw = c.cuw_level;
  f.noise = noise;
  f.pos = c.pos;
  f.pair = c.paired;
  return f;
}

// Register fields

CarrierConfig CarrierConfig::from_regs(uint32_t cfg0, uint32_t cfg1, uint32_t cfg2,
                                       uint32_t cfg3) {
  CarrierConfig c;
  c.enable = cfg0 & 1;
  c.rate = int((cfg0 >> 1) & 3);
  c.nw_code = int((cfg0 >> 3) & 3);
  c.m_code = int((cfg0 >> 5) & 3);
  c.r = int((cfg0 >> 7) & 31);
  c.nmd = int((cfg0 >> 12) & 15);
  c.pair = (cfg0 >> 16) & 1;
  c.xi_cpre = uint8_t(cfg1 & 0xff);
  c.xi_cuw = uint8_t((cfg1 >> 8) & 0xff);
  c.agc_target = uint8_t((cfg1 >> 16) & 0xff);
  c.agc_freeze = (cfg1 >> 24) & 1;
  c.agc_gain_init = uint16_t(cfg2 & 0xffff);
  c.window_offset = uint16_t((cfg2 >> 16) & 0xfff);
  c.xi_ver = uint8_t(cfg3 & 0xff);
  c.nearfar = uint16_t((cfg3 >> 16) & 0xfff);
  return c;
}

uint32_t CarrierConfig::cfg0() const {
  return uint32_t(enable) | (uint32_t(rate & 3) << 1) | (uint32_t(nw_code & 3) << 3) |
         (uint32_t(m_code & 3) << 5) | (uint32_t(r & 31) << 7) | (uint32_t(nmd & 15) << 12) |
         (uint32_t(pair) << 16);
}

uint32_t CarrierConfig::cfg1() const {
  return uint32_t(xi_cpre) | (uint32_t(xi_cuw) << 8) | (uint32_t(agc_target) << 16) |
         (uint32_t(agc_freeze) << 24);
}

uint32_t CarrierConfig::cfg2() const {
  return uint32_t(agc_gain_init) | (uint32_t(window_offset & 0xfff) << 16);
}

uint32_t CarrierConfig::cfg3() const {
  return uint32_t(xi_ver) | (uint32_t(nearfar & 0xfff) << 16);
}

// Commit checks

bool config_legal(const CarrierConfig& c) {
  if (c.rate < 0 || c.rate > 2 || c.nw_code < 0 || c.nw_code > 2) return false;
  if (c.m_code < 0 || c.m_code > 2) return false;
  if (c.r < 4 || c.r > 16) return false;
  if (c.window_offset >= c.nw()) return false;
  if (c.agc_gain_init < 16) return false;
  return c.xi_cpre >= 1 && c.xi_cuw >= 1 && c.xi_ver >= 1;
}

bool config_legal(const CarrierConfig& c, int carrier) {
  if (c.pair && (carrier & 1)) return false;
  return config_legal(c);
}

uint64_t admission_load(const std::vector<CarrierConfig>& cfgs, uint64_t* block_out) {
  std::vector<const CarrierConfig*> on;
  bool has_128 = false;
  bool has_other = false;
  for (size_t i = 0; i < cfgs.size(); ++i) {
    // Skip the secondary of a pair, whose own configuration is not used
    if ((i & 1) && cfgs[i - 1].pair) continue;
    const CarrierConfig& c = cfgs[i];
    if (!c.enable) continue;
    on.push_back(&c);
    if (c.m() == 128) {
      has_128 = true;
    } else {
      has_other = true;
    }
  }
  const uint64_t gap = (has_128 && has_other) ? 64 : 0;
  const size_t n = on.size();
  std::vector<uint64_t> job(n);
  std::vector<uint64_t> pass(n);
  std::vector<int> shift(n);
  std::vector<int> period(n);
  uint64_t load = 0;
  for (size_t j = 0; j < n; ++j) {
    // Charge a pair as two carriers, whose passes run in pairs that cannot be set aside
    const int log2_nw = 10 + on[j]->nw_code;
    const uint64_t branches = on[j]->pair ? 2 : 1;
    pass[j] = branches * (uint64_t(on[j]->nw()) + 25 + gap);
    job[j] = uint64_t(on[j]->m() == 128 ? 6 : 4) * pass[j];
    shift[j] = on[j]->rate + 16 - log2_nw;
    period[j] = log2_nw - on[j]->rate;
    load += job[j] << shift[j];
  }

  // Blocking by one longer job and one pass, per carrier
  uint64_t block = 0;
  for (size_t c = 0; c < n; ++c) {
    uint64_t job_c = 0;
    uint64_t pass_c = 0;
    for (size_t j = 0; j < n; ++j) {
      if (period[j] <= period[c]) continue;
      pass_c = std::max(pass_c, pass[j]);
      bool longer = false;
      for (size_t i = 0; i < n; ++i) longer = longer || period[i] > period[j];
      if (longer) job_c = std::max(job_c, job[j]);
    }
    block = std::max(block, (job_c + pass_c) << shift[c]);
  }
  if (block_out) *block_out = block;
  return load;
}

bool admission_check(const std::vector<CarrierConfig>& cfgs, uint16_t capacity) {
  uint64_t block = 0;
  const uint64_t load = admission_load(cfgs, &block);
  return load + block <= uint64_t(capacity) * 62259ull;
}

// Monte Carlo helpers

double q_quantile(std::vector<double> values, double upper_fraction) {
  if (values.empty()) return 0.0;
  std::sort(values.begin(), values.end());
  const double pos = (1.0 - upper_fraction) * double(values.size());
  size_t i = size_t(std::max(0.0, std::min(double(values.size() - 1), std::floor(pos))));
  return values[i];
}

void binomial_interval(uint64_t hits, uint64_t trials, double& low, double& high) {
  // Wilson score interval at 95 %
  if (trials == 0) {
    low = 0.0;
    high = 1.0;
    return;
  }
  const double z = 1.959964;
  const double n = double(trials);
  const double p = double(hits) / n;
  const double denom = 1.0 + z * z / n;
  const double centre = (p + z * z / (2 * n)) / denom;
  const double half = z * std::sqrt(p * (1 - p) / n + z * z / (4 * n * n)) / denom;
  low = std::max(0.0, centre - half);
  high = std::min(1.0, centre + half);
}

}  // namespace nd
