// Reference model self-tests

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <initializer_list>
#include <map>
#include <random>
#include <set>
#include <string>

#include "nd_channel.h"
#include "nd_model.h"

using namespace nd;

namespace {

int failures = 0;

void check(bool ok, const char* what) {
  if (!ok) {
    ++failures;
    std::printf("  FAIL %s\n", what);
  }
}

constexpr double kPi = 3.14159265358979323846;

// Samples of a channel as values v, quantized with a fixed gain
std::vector<Cint> quantize(const std::vector<Iq>& x, uint16_t gain) {
  std::vector<Cint> v(x.size());
  for (size_t i = 0; i < x.size(); ++i) {
    v[i].re = level_value(requantize(x[i].i, gain));
    v[i].im = level_value(requantize(x[i].q, gain));
  }
  return v;
}

// Gain that the AGC settles at on a noise level
uint16_t settle_gain(double noise_rms, uint8_t target, uint64_t seed) {
  ChannelConfig cc;
  cc.noise_rms = noise_rms;
  cc.seed = seed;
  Channel ch(cc);
  Agc agc;
  agc.restart(0x1000, target, false);
  const std::vector<Iq> x = ch.next(256 * 400);
  int ui = 0;
  int uq = 0;
  for (const Iq& s : x) agc.take(s, ui, uq);
  return agc.gain();
}

void test_gold() {
  // Check the period of each generator
  std::printf("gold: generator periods\n");
  auto period = [](uint16_t (*step)(uint16_t), uint16_t start) {
    uint16_t s = step(start);
    int n = 1;
    while (s != start && n < 9000) {
      s = step(s);
      ++n;
    }
    return n;
  };
  check(period(gold_a_step, 1) == 8191, "gold A period 8191");
  check(period(gold_b_step, 1) == 8191, "gold B period 8191");
  check(period(cover_step, 0x1fff) == 8191, "cover period 8191");

  // Cross-correlate A and B over a full period at every shift
  std::printf("gold: cross-correlation of A and B over 8191 shifts\n");
  std::vector<int> a(8191);
  std::vector<int> b(8191);
  uint16_t sa = 1;
  uint16_t sb = 1;
  for (int n = 0; n < 8191; ++n) {
    a[n] = 1 - 2 * (sa & 1);
    b[n] = 1 - 2 * (sb & 1);
    sa = gold_a_step(sa);
    sb = gold_b_step(sb);
  }
  std::set<int> values;
  for (int shift = 0; shift < 8191; ++shift) {
    int sum = 0;
    for (int n = 0; n < 8191; ++n) sum += a[n] * b[(n + shift) % 8191];
    values.insert(sum);
  }
  std::printf("  values:");
  for (int v : values) std::printf(" %d", v);
  std::printf("\n");
  check(values == std::set<int>({-129, -1, 127}), "three-valued cross-correlation");

  // Compare the table with direct stepping
  std::printf("gold: segment-start table\n");
  const Codes c = make_codes(0x0abc);
  CodeState s = code_start(0x0abc);
  for (int n = 0; n < 3968; ++n) s = code_step(s);
  check(c.table[31].gold_a == s.gold_a && c.table[31].gold_b == s.gold_b &&
            c.table[31].cover == s.cover,
        "table entry 31 after 3,968 steps");
  check(c.table[0].gold_a == 1 && c.table[0].gold_b == 0x0abc && c.table[0].cover == 0x1fff,
        "table entry 0");
  const std::vector<uint8_t> bits = gold_bits(0x0abc, 4096);
  check(std::equal(bits.begin(), bits.end(), c.gold_bits.begin()), "gold bits");
}

void test_walsh() {
  std::printf("walsh: orthogonality of the 16 rows\n");
  for (int s = 0; s < 16; ++s) {
    for (int t = 0; t < 16; ++t) {
      int sum = 0;
      for (int p = 0; p < 16; ++p) sum += walsh(s, p) * walsh(t, p);
      check(sum == (s == t ? 16 : 0), "row product");
    }
  }
  check(walsh(0, 7) == 1 && walsh(3, 1) == -1 && walsh(3, 3) == 1, "row values");
}

void test_arith() {
  std::printf("arith: requantization, block floating point, magnitude\n");
  check(requantize(0, 0x1000) == 0 && level_value(requantize(0, 0x1000)) == 1, "zero gives v=+1");
  check(requantize(-1, 0x1000) == -1, "floor of -1/2");
  check(requantize(2047, 0x1000) == 7 && requantize(-2048, 0x1000) == -8, "clamp");
  check(requantize(6, 0x1000) == 3 && requantize(-6, 0x1000) == -3, "half of x at unit gain");

  Cint z{127, -128};
  check(bfp_exponent(&z, 1) == 0, "exponent 0 at the range ends");
  z = Cint{128, 0};
  check(bfp_exponent(&z, 1) == 1, "128 needs exponent 1");
  z = Cint{0, -129};
  check(bfp_exponent(&z, 1) == 1, "-129 needs exponent 1");
  z = Cint{8128, -8192};
  check(bfp_exponent(&z, 1) == 6, "largest segment sum");
  check(bfp_mantissa(254, 1) == 127 && bfp_mantissa(-256, 1) == -128, "mantissa range");
  check(bfp_mantissa(3, 1) == 2 && bfp_mantissa(-3, 1) == -1, "mantissa rounds half up");

  Cint s{-(int64_t(1) << 31), 0};
  check(magnitude(s) == (1u << 31), "magnitude of -2^31");
  s = Cint{8, -16};
  check(magnitude(s) == 16 + 2 + 1, "hi + lo/4 + lo/8");
  s = Cint{-(int64_t(1) << 31), -(int64_t(1) << 31)};
  check(magnitude(s) == (1u << 31) + (1u << 29) + (1u << 28), "largest magnitude");

  Cint sum{(int64_t(1) << 31) - 10, 0};
  dpdi_accumulate(sum, Cint{127, 0}, 6, Cint{127, 0}, 6);
  check(sum.re == (int64_t(1) << 31) - 1, "DPDI saturates");
  sum = Cint{0, 0};
  dpdi_accumulate(sum, Cint{1, 2}, 1, Cint{3, 4}, 2);
  check(sum.re == (3 + 8) * 8 && sum.im == (6 - 4) * 8, "DPDI product and shift");

  std::printf("arith: AGC gain law\n");
  Agc agc;
  agc.restart(0x1000, 0x50, false);
  int ui = 0;
  int uq = 0;
  for (int i = 0; i < 256; ++i) agc.take(Iq{2047, 2047}, ui, uq);
  check(agc.gain() == 0x1000 - 0x100, "loud block lowers the gain by 1/16");
  for (int i = 0; i < 256; ++i) agc.take(Iq{0, 0}, ui, uq);
  check(agc.gain() == 0xf00 + 0xf0, "quiet block raises the gain by 1/16");
  agc.restart(0xffff, 0x50, false);
  for (int i = 0; i < 256; ++i) agc.take(Iq{0, 0}, ui, uq);
  check(agc.gain() == 0xffff, "gain stays at 65535");
  agc.restart(0x1234, 0x50, true);
  for (int i = 0; i < 512; ++i) agc.take(Iq{2047, 2047}, ui, uq);
  check(agc.gain() == 0x1234, "frozen gain");

  std::printf("arith: chip packing and ring words\n");
  IngressCarrier ing;
  ing.restart(0x1000, 0x50, true, 1024);
  RingWrite w;
  check(!ing.beat(Iq{2, -2}, w), "even beat completes no chip");
  check(ing.beat(Iq{-4, 4}, w), "odd beat completes a chip");
  check(w.word == 0 && w.data[0] == pack_chip(1, -1, -2, 2) && w.data[1] == 0, "chip 0 word");
  check(pack_chip(1, -1, -2, 2) == 0x2ef1, "chip bit layout");
  for (int n = 1; n < 2 * 1024 + 96; ++n) {
    ing.beat(Iq{0, 0}, w);
    ing.beat(Iq{0, 0}, w);
  }
  ing.beat(Iq{14, 14}, w);
  ing.beat(Iq{14, 14}, w);
  check(w.word == 0 && w.data[0] == 0x7777 && w.data[1] == 0, "ring wraps at 2 N_W + 96");
}

void test_pair() {
  std::printf("pair: mean of two samples\n");
  check(pair_value(Cint{3, -5}, Cint{1, 7}).re == 2 && pair_value(Cint{3, -5}, Cint{1, 7}).im == 1,
        "(3 + 1)/2 = 2, (-5 + 7)/2 = 1");
  check(pair_value(Cint{-15, 15}, Cint{-13, 13}).re == -14 &&
            pair_value(Cint{-15, 1}, Cint{-1, -1}).im == 0,
        "even values and zero");
  const Cdouble fp = pair_value(Cdouble(1.0, 2.0), Cdouble(2.0, -3.0));
  check(fp.real() == 1.5 && fp.imag() == -0.5, "float mean of the unquantized samples");

  // r[2n] = 3 g[n] + j and r[2n+1] = g[n] - j give the pair value 2 g[n] at h = 0. A segment
  // of 128 chips gives z = 256 at s = 0, exponent 2, mantissa 64, and seven products of
  // 64*64 << 4.
  std::printf("pair: search and verification statistics at h = 0, N_W 1024, M 128\n");
  const Codes codes = make_codes(0x0155);
  const int nw = 1024;
  std::vector<Cint> r(size_t(2 * nw + 200), Cint{1, 1});
  const size_t first = 2;
  for (int n = 0; n < nw; ++n) {
    r[first + size_t(2 * n)] = Cint{3 * codes.gold[n], 1};
    r[first + size_t(2 * n + 1)] = Cint{codes.gold[n], -1};
  }
  const auto t0 = search_stats_hyp(r, first, 0, nw, 128, codes);
  std::printf("  T(0,0) %u, T(0,1) %u\n", t0[0], t0[1]);
  check(t0[0] == 7 * 64 * 64 * 16, "T(0,0) = 458,752 from the pair value 2 g[n]");
  bool others = true;
  for (int s = 1; s < kNumSigs; ++s) others = others && t0[s] == 0;
  check(others, "other signatures zero");
  std::vector<Cdouble> rf(r.size());
  for (size_t i = 0; i < r.size(); ++i) rf[i] = Cdouble(double(r[i].re), double(r[i].im));
  const auto f0 = search_stats_hyp_float(rf, first, 0, nw, 128, codes);
  check(std::fabs(f0[0] - 7.0 * 256 * 256) < 1e-6, "float T(0,0) = 7 * 256^2");
  const WordStats ws = word_stats(r, first, 0, 0, nw, 128, codes);
  check(ws.t_ontime == 7 * 64 * 64 * 16 && ws.s_ontime.re == 7 * 64 * 64 * 16 &&
            ws.s_ontime.im == 0,
        "verification on-time statistic and sum equal the search");
  const WordStatsFloat wf = word_stats_float(rf, first, 0, 0, nw, 128, codes);
  check(std::fabs(wf.t_ontime - 7.0 * 256 * 256) < 1e-6, "float verification on-time");

  // The search at h = 191 reads r[2 N_W + 190] last, and the late statistic at h reads
  // r'[2 N_W + h] last
  std::printf("pair: samples read at the window ends\n");
  std::vector<Cint> noise = quantize(Channel(ChannelConfig()).next(r.size()), 0x198);
  const StatGrid base = search_stats(noise, first, nw, 128, codes);
  std::vector<Cint> edit = noise;
  edit[first + size_t(2 * nw + 191)] = Cint{15, -15};
  check(search_stats(edit, first, nw, 128, codes) == base, "r[2 N_W + 191] is not read");
  edit[first + size_t(2 * nw + 190)] = Cint{15, -15};
  const StatGrid moved = search_stats(edit, first, nw, 128, codes);
  check(moved[191] != base[191] && moved[190] == base[190], "r[2 N_W + 190] is read at h = 191");
  const WordStats wb = word_stats(noise, first, 6, 3, nw, 128, codes);
  edit = noise;
  edit[first + size_t(2 * nw + 7)] = Cint{15, -15};
  const WordStats we = word_stats(edit, first, 6, 3, nw, 128, codes);
  check(we.t_late == wb.t_late && we.u_late == wb.u_late, "r'[2 N_W + h + 1] is not read");
  edit[first + size_t(2 * nw + 6)] = Cint{15, -15};
  const WordStats wl = word_stats(edit, first, 6, 3, nw, 128, codes);
  check(wl.t_late != wb.t_late && wl.t_ontime == wb.t_ontime && wl.t_early == wb.t_early,
        "r'[2 N_W + h] is read by the late statistic alone");
  edit = noise;
  edit[first + 5] = Cint{15, -15};
  const WordStats wz = word_stats(edit, first, 6, 3, nw, 128, codes);
  check(wz.t_early != wb.t_early && wz.t_ontime == wb.t_ontime, "r'[h - 1] is read by early alone");
}

void test_cordic() {
  std::printf("cordic: angle against atan2 over 4,096 angles\n");
  int worst = 0;
  for (int i = 0; i < 4096; ++i) {
    const double theta = -kPi + (2 * kPi * (i + 0.5)) / 4096.0;
    const double radius = (i % 3 == 0) ? 2.0e9 : (i % 3 == 1 ? 1.0e6 : 3.0e4);
    const int64_t x = int64_t(std::llround(radius * std::cos(theta)));
    const int64_t y = int64_t(std::llround(radius * std::sin(theta)));
    const int16_t f = cordic_freq(x, y);
    const double expect = std::atan2(double(y), double(x)) / kPi * 32768.0;
    double err = std::fabs(double(f) - expect);
    if (err > 32768.0) err = 65536.0 - err;
    worst = std::max(worst, int(std::ceil(err)));
  }
  std::printf("  worst error %d LSB of pi/32768\n", worst);
  check(worst <= 8, "CORDIC within 8 LSB");
  check(std::abs(cordic_freq(1000000, 0)) <= 4, "zero angle");
  check(std::abs(cordic_freq(-1000000, 0)) >= 32764, "angle pi");

  std::printf("cordic: frequency of a zero sum and of sums past 32 bits\n");
  check(cordic_freq(0, 0) == 0, "zero sum gives frequency 0");
  const int64_t big = (int64_t(1) << 34) + 12345;
  check(std::abs(cordic_freq(big, big) - 8192) <= 4, "2^34 on the diagonal keeps 45 degrees");
  check(std::abs(cordic_freq(-big, 0) - 32767) <= 4 || std::abs(cordic_freq(-big, 0) + 32768) <= 4,
        "-2^34 on the real axis keeps pi");
  const int64_t most = -(int64_t(1) << 35);
  check(std::abs(cordic_freq(0, most) + 16384) <= 4, "most negative 36-bit y");
  check(std::abs(cordic_freq(3, -1) - cordic_freq(3 << 20, -(1 << 20))) <= 1 &&
            std::abs(cordic_freq(int64_t(3) << 33, -(int64_t(1) << 33)) -
                     cordic_freq(3 << 20, -(1 << 20))) <= 1,
        "left and right shifts give the same angle");

  // Peak shape at a first chip starting at p + f: statistics (1-f)^2/4, (1-f/2)^2, (1+f)^2/4
  std::printf("cordic: timing from early, on-time and late\n");
  check(timing_value(10, 1000, 4000, 1000) == 640, "f = 0, E = L = O/4 gives delta 0");
  check(timing_value(10, 1000, 9000, 9000) == 640 + 32, "f = 1/2 gives delta 32");
  check(timing_value(10, 900, 4900, 2500) == 640 + 16, "f = 1/4 gives delta 16");
  check(timing_value(10, 2500, 4900, 900) == 640 - 16, "mirrored f = 1/4 gives delta -16");
  check(timing_value(10, 10, 100, 20) == 640 + 5, "96*10/190 = 5.05 rounds down");
  check(timing_value(10, 20, 100, 10) == 640 - 5, "negative delta rounds toward zero");
  check(timing_value(10, 0, 10, 100) == 640 + 32, "late side clamps at 32");
  check(timing_value(10, 100, 10, 0) == 640 - 32, "early side clamps at -32");
  check(timing_value(10, 100, 50, 100) == 640, "den = -100 gives zero");
  check(timing_value(0, 300, 100, 100) == -32, "den = 200 + 300 - 300, delta -32 at h = 0");

  std::printf("cordic: report packing\n");
  ReportFields f;
  f.seq = 0x1234;
  f.carrier = 9;
  f.sig = 13;
  f.ending = Ending::kMdp;
  f.slot = 77;
  f.timing = -300;
  f.freq = -12345;
  f.pw = 16;
  f.md = 3;
  f.m_code = 2;
  f.cpre = 0xdeadbeef;
  f.cuw = 7;
  f.noise = 99;
  f.pos = 0x1fff;
  const auto w = pack_report(f);
  check(w[0] == (0x1234u | (9u << 16) | (13u << 20) | (2u << 24)), "word 0");
  check(w[1] == (77u | (uint32_t(uint16_t(-300)) << 16)), "word 1");
  check(w[2] == (uint32_t(uint16_t(-12345)) | (16u << 16) | (3u << 21) | (2u << 26)), "word 2");
  check(w[6] == 0x1fff && w[7] == 0, "words 6 and 7");
  const ReportFields g = unpack_report(w);
  check(g.timing == -300 && g.freq == -12345 && g.pw == 16 && g.md == 3, "round trip");
}

void test_cordic_magnitude() {
  std::printf("cordic_norm: angle against atan2 at magnitudes 1 to 2^31\n");
  int worst = 0;
  double worst_radius = 0;
  double sum_sq = 0;
  long count = 0;
  for (int k = 0; k <= 124; ++k) {
    const double radius = std::pow(2.0, k / 4.0);
    int worst_here = 0;
    for (int i = 0; i < 1024; ++i) {
      // Round the point to integers and take the reference from the rounded point
      const double theta = -kPi + (2 * kPi * (i + 0.37)) / 1024.0;
      auto to_int = [](double v) {
        return int64_t(std::llround(std::max(-2147483648.0, std::min(2147483647.0, v))));
      };
      const int64_t x = to_int(radius * std::cos(theta));
      const int64_t y = to_int(radius * std::sin(theta));
      if (x == 0 && y == 0) continue;
      const double expect = std::atan2(double(y), double(x)) / kPi * 32768.0;
      double err = std::fabs(double(cordic_freq(x, y)) - expect);
      if (err > 32768.0) err = 65536.0 - err;
      sum_sq += err * err;
      ++count;
      worst_here = std::max(worst_here, int(std::ceil(err)));
    }
    if (worst_here > worst) {
      worst = worst_here;
      worst_radius = radius;
    }
    if (k % 16 == 0) std::printf("  magnitude 2^%-5.2f worst %d LSB\n", k / 4.0, worst_here);
  }
  std::printf("  worst error %d LSB of pi/32768 (at magnitude %.3g), rms %.2f LSB\n", worst,
              worst_radius, std::sqrt(sum_sq / double(count)));
  check(worst <= 4, "CORDIC within 4 LSB at every magnitude");

  // Check the extremes of the 32-bit accumulator
  check(cordic_freq(-2147483648LL, 0) == -32768 || cordic_freq(-2147483648LL, 0) == 32767,
        "most negative x");
  check(std::abs(cordic_freq(0, -2147483648LL) + 16384) <= 4, "most negative y");
  check(std::abs(cordic_freq(1, 1) - 8192) <= 4, "unit diagonal");
}

void test_clean_preamble() {
  std::printf("preamble: clean word at h=37, s=5 on N_W 1024, M 128\n");
  ChannelConfig cc;
  cc.nw = 1024;
  cc.noise = false;
  cc.gold_code = 0x155;
  Channel ch(cc);
  Terminal t;
  t.sig = 5;
  t.start_half = 37;
  t.ec_n0_db = 0.0;
  t.words = 1;
  t.cuw = false;
  ch.add(t);
  const std::vector<Cdouble> raw = ch.next_float(2 * 1024 + 192);
  const std::vector<Cint> v = quantize(Channel::to_iq(raw), 0x1000);
  const Codes codes = make_codes(0x155);
  const StatGrid grid = search_stats(v, 0, 1024, 128, codes);
  int best_h = -1;
  int best_s = -1;
  uint32_t best = 0;
  for (int h = 0; h < kNumHyps; ++h) {
    for (int s = 0; s < kNumSigs; ++s) {
      if (grid[h][s] > best) {
        best = grid[h][s];
        best_h = h;
        best_s = s;
      }
    }
  }
  std::printf("  peak T=%u at h=%d s=%d\n", best, best_h, best_s);
  check(best_h == 37 && best_s == 5, "fixed-point peak at h=37 s=5");

  const StatGridFloat fg = search_stats_float(raw, 0, 1024, 128, codes);
  double fbest = 0;
  best_h = best_s = -1;
  for (int h = 0; h < kNumHyps; ++h) {
    for (int s = 0; s < kNumSigs; ++s) {
      if (fg[h][s] > fbest) {
        fbest = fg[h][s];
        best_h = h;
        best_s = s;
      }
    }
  }
  check(best_h == 37 && best_s == 5, "floating-point peak at h=37 s=5");

  std::printf("preamble: verification of word and CUW codes\n");
  Channel ch2(cc);
  t.words = 1;
  t.cuw = true;
  t.start_half = 1 + 2 * 1024 + 37;
  ch2.add(t);
  std::vector<Cint> v2 = quantize(ch2.next(2 * 3 * 1024 + 400), 0x1000);
  const WordStats word = word_stats(v2, 1 + 2 * 1024, 37, 5, 1024, 128, codes);
  const WordStats cuw = word_stats(v2, 1 + 4 * 1024, 37, 5, 1024, 128, codes);
  std::printf("  word: T %u %u %u U %u; CUW: T %u U %u %u %u\n", word.t_early, word.t_ontime,
              word.t_late, word.u_ontime, cuw.t_ontime, cuw.u_early, cuw.u_ontime, cuw.u_late);
  check(word.t_ontime > word.t_early && word.t_ontime >= word.t_late, "word on-time is the peak");
  check(word.t_ontime > 8 * word.u_ontime, "word code beats CUW code on a word");
  check(cuw.u_ontime > 8 * cuw.t_ontime, "CUW code beats word code on the CUW");
}

void test_noise() {
  std::printf("noise: estimate on noise-only jobs, N_W 1024, M 128\n");
  const uint16_t gain = settle_gain(64.0, 0x50, 11);
  std::printf("  settled gain 0x%04x\n", gain);
  ChannelConfig cc;
  cc.nw = 1024;
  cc.seed = 12;
  Channel ch(cc);
  const Codes codes = make_codes(1);
  NoiseEstimator est;
  NoiseParams p;
  double total = 0;
  int count = 0;
  for (int job = 0; job < 12; ++job) {
    const std::vector<Cint> v = quantize(ch.next(2 * 1024 + 192), gain);
    const StatGrid g = search_stats(v, 0, 1024, 128, codes);
    for (const auto& row : g) {
      for (uint32_t x : row) {
        total += x;
        ++count;
      }
    }
    const bool quiet = est.update(g, p);
    const double exact = double(est.last_uncensored) / 3072.0;
    check(std::fabs(double(noise_mean(est.last_uncensored)) - exact) <= 1.0 + exact * 1e-5,
          "mean within 1e-5");
    check(quiet == (job == 0), "only the first job is quiet");
    std::printf("  job %2d: N=%u excluded=%u\n", job, est.noise(), est.last_excluded);
  }
  const double mean = total / count;
  std::printf("  estimate %u, sample mean %.1f\n", est.noise(), mean);
  check(std::fabs(est.noise() - mean) < 0.1 * mean, "estimate within 10% of the mean");

  std::printf("noise: update cases\n");
  NoiseEstimator e2;
  StatGrid flat(kNumHyps);
  for (auto& row : flat) row.fill(1000);
  e2.update(flat, p);
  check(e2.valid() && e2.noise() == noise_mean(3072ull * 1000), "first job uncensored");
  for (auto& row : flat) row.fill(5000);
  check(e2.update(flat, p) && e2.noise() == noise_mean(3072ull * 5000), "risen level resets");
  for (auto& row : flat) row.fill(4000);
  const uint32_t before = e2.noise();
  e2.update(flat, p);
  const int64_t diff = int64_t(noise_mean(3072ull * 4000)) - before;
  check(e2.noise() == uint32_t(before + (diff >> 4)), "smoothed step down");
  p.floor = 100000;
  e2.update(flat, p);
  check(e2.noise() == 100000, "floor");
  check(e2.th_cpre(p) == uint32_t((100000ull * 0x30) >> 4), "threshold 3.0");
}

void test_peaks() {
  std::printf("peaks: rules on a synthetic grid\n");
  StatGrid t(kNumHyps);
  for (auto& row : t) row.fill(10);

  // Plateau at h=20, 21, merge at h=40 and 42, sidelobe at h=60
  t[20][1] = 500;
  t[21][1] = 500;
  t[40][2] = 400;
  t[42][2] = 450;
  t[60][3] = 1000;
  t[60][4] = 200;
  t[0][6] = 300;
  t[191][7] = 300;
  for (int i = 0; i < 9; ++i) t[100 + 4 * i][8] = 600 + 10 * i;

  PeakResult r = find_peaks(t, 100, true, 0x40, 2, 5, 1000, 1024, {});
  std::map<std::pair<int, int>, bool> got;
  for (const Candidate& c : r.released) got[{c.h, c.sig}] = true;
  std::printf("  released %zu dropped %u\n", r.released.size(), r.dropped);
  check(r.released.size() == 8, "eight released");
  check(r.dropped == 6, "six dropped");
  check(r.released[0].t == 1000 && r.released[0].h == 60, "strongest first");
  check(r.released[1].h == 132 && r.released[1].t == 680, "then descending");

  r = find_peaks(t, 250, true, 0x40, 2, 5, 1000, 1024, {});
  got.clear();
  for (const Candidate& c : r.released) got[{c.h, c.sig}] = true;
  check(r.released.size() == 8, "eight released at the higher threshold");
  r = find_peaks(t, 590, true, 0x40, 2, 5, 1000, 1024, {});
  check(r.released.size() == 8 && r.dropped == 2, "ten over 590");

  StatGrid u(kNumHyps);
  for (auto& row : u) row.fill(10);
  u[20][1] = 500;
  u[21][1] = 500;
  u[40][2] = 400;
  u[42][2] = 450;
  u[60][3] = 1000;
  u[60][4] = 200;
  u[61][4] = 240;
  u[0][6] = 300;
  u[191][7] = 300;
  r = find_peaks(u, 100, true, 0x40, 2, 5, 1000, 1024, {});
  got.clear();
  for (const Candidate& c : r.released) got[{c.h, c.sig}] = true;
  check(got.count({20, 1}) && !got.count({21, 1}), "plateau goes to the lower h");
  check(got.count({42, 2}) && !got.count({40, 2}), "merge keeps the larger");
  check(got.count({60, 3}) && !got.count({61, 4}), "sidelobe below a quarter is rejected");
  check(got.count({0, 6}) && got.count({191, 7}), "window edges");
  check(r.released[0].pos == uint32_t((2 * 1000 + 60) % 2048), "position modulo 2 N_W");

  std::printf("peaks: ownership and the estimate gate\n");
  std::vector<Owner> own(kNumCtx + kNumTombs);
  own[3] = Owner{true, 2, 3, uint32_t((2000 + 62) % 2048)};
  own[70] = Owner{true, 2, 1, uint32_t((2000 + 18) % 2048)};
  own[71] = Owner{true, 3, 6, uint32_t(2000 % 2048)};
  r = find_peaks(u, 100, true, 0x40, 2, 5, 1000, 1024, own);
  got.clear();
  for (const Candidate& c : r.released) got[{c.h, c.sig}] = true;
  check(!got.count({60, 3}) && !got.count({20, 1}) && got.count({0, 6}), "owned within 2");
  check(r.owner_hits.size() == 2 && r.owner_hits[0] == 70 && r.owner_hits[1] == 3, "hits");
  own[3].pos = uint32_t((2000 + 63) % 2048);
  r = find_peaks(u, 100, true, 0x40, 2, 5, 1000, 1024, own);
  got.clear();
  for (const Candidate& c : r.released) got[{c.h, c.sig}] = true;
  check(got.count({60, 3}), "not owned at 3");
  own[5] = Owner{true, 2, 6, 2047};
  r = find_peaks(u, 100, true, 0x40, 2, 0, 0, 1024, own);
  got.clear();
  for (const Candidate& c : r.released) got[{c.h, c.sig}] = true;
  check(!got.count({0, 6}), "owned across the wrap");
  r = find_peaks(u, 100, false, 0x40, 2, 5, 1000, 1024, {});
  check(r.released.empty() && r.dropped == 0, "no estimate, no candidates");
}

// Passing, missed and CUW words of the word-rule cases. The CUW word carries the Cpre statistics
// of the passing word, or with cpre_passes false an on-time value of 40 that misses.
struct RuleWords {
  WordStats hit;
  WordStats miss;
  WordStats cuw;
};

RuleWords rule_words(uint32_t cuw_ontime, bool cpre_passes) {
  RuleWords w;
  w.hit.t_early = 50;
  w.hit.t_ontime = 900;
  w.hit.t_late = 60;
  w.hit.s_ontime = Cint{800, 100};
  w.miss.t_ontime = 50;
  if (cpre_passes) {
    w.cuw = w.hit;
  } else {
    w.cuw.t_ontime = 40;
  }
  w.cuw.u_early = 70;
  w.cuw.u_ontime = cuw_ontime;
  w.cuw.u_late = 90;
  w.cuw.su_ontime = Cint{700, -50};
  return w;
}

void test_controller() {
  std::printf("controller: word rules\n");
  const RuleWords words = rule_words(800, false);
  const WordStats& hit = words.hit;
  const WordStats& miss = words.miss;
  const WordStats& cuw = words.cuw;

  Context c;
  c.live = true;
  c.r = 4;
  c.nmd = 1;
  WordDecision d = apply_word_rules(c, 1, hit, 300, 300, 300, 0x40);
  check(!d.ended && d.passed && c.pw == 2 && c.cpre_level == 900, "pass increments PW");
  check(c.acc_ontime == 900 && c.acc_re == 800, "pass accumulates");
  d = apply_word_rules(c, 2, miss, 300, 300, 300, 0x40);
  check(!d.ended && c.md == 1, "miss increments MD");
  d = apply_word_rules(c, 3, cuw, 300, 300, 300, 0x40);
  check(d.ended && d.ending == Ending::kPti, "CUW with MD = N_MD ends in PTI");
  check(c.acc_ontime == 1700 && c.acc_early == 120 && c.acc_re == 1500 && c.cuw_level == 800,
        "PTI word adds the CUW values");
  check(c.cpre_level == 900 && c.pw == 2, "PTI keeps PW and the Cpre level");
  const ReportFields f = ending_report(c, Ending::kPti, 77, 5);
  check(f.pw == 2 && f.md == 1 && f.cpre == 900 && f.cuw == 800 && f.noise == 77, "report");

  Context m;
  m.live = true;
  m.r = 4;
  m.nmd = 0;
  apply_word_rules(m, 1, hit, 300, 300, 300, 0x40);
  apply_word_rules(m, 2, hit, 300, 300, 300, 0x40);
  apply_word_rules(m, 3, hit, 300, 300, 300, 0x40);
  d = apply_word_rules(m, 4, miss, 300, 300, 300, 0x40);
  check(d.ended && d.ending == Ending::kMdp && m.pw == 4 && m.md == 0, "word R miss ends in MDP");

  Context z;
  z.live = true;
  z.r = 4;
  z.nmd = 0;
  d = apply_word_rules(z, 1, miss, 300, 300, 300, 0x40);
  check(d.ended && d.ending == Ending::kReject && d.reason == Reason::kMissed,
        "N_MD = 0 rejects at the first miss");

  Context y;
  y.live = true;
  y.r = 8;
  y.nmd = 2;
  apply_word_rules(y, 1, miss, 300, 300, 300, 0x40);
  apply_word_rules(y, 2, miss, 300, 300, 300, 0x40);
  d = apply_word_rules(y, 3, miss, 300, 300, 300, 0x40);
  check(d.ended && y.md == 3, "reject once MD exceeds N_MD");

  std::printf("controller: rule 4 compares with Th_ver\n");
  NoiseEstimator est;
  StatGrid flat(kNumHyps);
  for (auto& row : flat) row.fill(1000);
  NoiseParams np;
  np.xi_cpre = 0x48;
  np.xi_cuw = 0x60;
  np.xi_ver = 0x28;
  est.update(flat, np);
  check(est.noise() == 1000, "estimate 1000");
  check(est.th_cpre(np) == 4500 && est.th_ver(np) == 2500 && est.th_cuw(np) == 6000,
        "Th_Cpre 4500, Th_ver 2500, Th_CUW 6000");
  WordStats mid;
  mid.t_ontime = 3000;
  Context v;
  v.live = true;
  v.r = 8;
  v.nmd = 0;
  d = apply_word_rules(v, 1, mid, est.th_ver(np), est.th_cuw(np), est.th_cpre(np), 0x40);
  check(d.passed && !d.ended && v.pw == 2, "3000 passes Th_ver 2500 although below Th_Cpre");
  mid.t_ontime = 2500;
  d = apply_word_rules(v, 2, mid, est.th_ver(np), est.th_cuw(np), est.th_cpre(np), 0x40);
  check(!d.passed && d.ended && d.reason == Reason::kMissed, "equal to Th_ver misses");
  NoiseEstimator top;
  for (auto& row : flat) row.fill(0xffffffffu);
  top.update(flat, np);
  np.xi_ver = 0xff;
  check(top.th_ver(np) == 0xffffffffu, "Th_ver saturates at 2^32-1");

  std::printf("controller: on-time sum in 36 bits\n");
  WordStats strong;
  strong.t_ontime = 5000;
  strong.s_ontime = Cint{(int64_t(1) << 31) - 1, -(int64_t(1) << 30)};
  WordStats strong_cuw;
  strong_cuw.u_ontime = 9000;
  strong_cuw.su_ontime = Cint{(int64_t(1) << 31) - 1, -(int64_t(1) << 30)};
  Context wide;
  wide.live = true;
  wide.r = 16;
  wide.nmd = 0;
  for (int w = 1; w <= 15; ++w) apply_word_rules(wide, w, strong, 300, 8000, 300, 0x40);
  d = apply_word_rules(wide, 16, strong_cuw, 300, 8000, 300, 0x40);
  const int64_t most_re = 16 * ((int64_t(1) << 31) - 1);
  check(d.ending == Ending::kPti && wide.acc_re == most_re &&
            wide.acc_im == -16 * (int64_t(1) << 30),
        "16 words of 2^31-1 accumulate to 2^35-16 without saturation");
  const ReportFields wf = ending_report(wide, Ending::kPti, 1, 0);
  const double angle = std::atan2(-0.5 * (int64_t(1) << 31), double((int64_t(1) << 31) - 1));
  std::printf("  frequency %d against %.1f\n", wf.freq, angle / kPi * 32768.0);
  check(std::fabs(wf.freq - angle / kPi * 32768.0) <= 4,
        "angle kept where sat32 would have clamped the real part");

  std::printf("controller: convergence\n");
  Context a;
  a.live = true;
  a.carrier = 1;
  a.sig = 2;
  a.pos = 100;
  a.nw = 1024;
  a.r = 8;
  a.nmd = 7;
  WordStats word_a;
  word_a.t_ontime = 1000;
  apply_word_rules(a, 1, word_a, 300, 300, 300, 0x40);
  check(a.last_cpre == 1000 && a.side_cpre == 250, "scaled value 250 at the word end");
  Context b = a;
  b.sig = 3;
  b.pos = 102;
  WordStats word_b;
  word_b.t_ontime = 249;
  apply_word_rules(b, 1, word_b, 300, 300, 300, 0x40);
  check(converge(a, 0, b, 1) == 1, "weaker ends as duplicate");
  b.last_cpre = 250;
  check(converge(a, 0, b, 1) == -1, "at the fraction both stay");
  b.last_cpre = 100;
  b.pos = 103;
  check(converge(a, 0, b, 1) == -1, "3 half-chips apart do not converge");
  b.pos = 2047;
  a.pos = 0;
  check(converge(a, 0, b, 1) == 1, "distance wraps modulo 2 N_W");
  b.sig = 2;
  check(converge(a, 0, b, 1) == -1, "same signature never converges");
  b.sig = 3;
  b.words_done = 0;
  check(converge(a, 0, b, 1) == -1, "no completed word yet");

  // A written SIDELOBE applies to each context from its own next word end
  std::printf("controller: SIDELOBE written between two word ends\n");
  a.pos = 100;
  b.pos = 101;
  b.words_done = 1;
  word_b.t_ontime = 400;
  apply_word_rules(b, 2, word_b, 300, 300, 300, 0x80);
  check(b.side_cpre == 200, "b scaled with the new SIDELOBE 0x80");
  check(converge(a, 0, b, 1) == -1, "400 is not below a's 250 from SIDELOBE 0x40");
  word_a.t_ontime = 1000;
  apply_word_rules(a, 2, word_a, 300, 300, 300, 0x80);
  check(a.side_cpre == 500 && converge(a, 0, b, 1) == 1,
        "a's next word end scales with 0x80, and 400 is below 500");
}

// Drive the block model with a channel, one carrier
struct Run {
  Model model;
  Channel channel;
  int carrier;
  Run(const ChannelConfig& cc, int c) : channel(cc), carrier(c) {}
  void feed(size_t samples) {
    const std::vector<Iq> x = channel.next(samples);
    for (const Iq& s : x) model.beat_tdata(carrier, Channel::tdata(s));
  }
};

void test_model_pti() {
  std::printf("model: one preamble, R 4, N_W 1024, M 128, Ec/N0 -8 dB\n");
  ChannelConfig cc;
  cc.nw = 1024;
  cc.seed = 21;
  cc.gold_code = 0x0321;
  cc.chip_rate = 1.28e6;
  Run run(cc, 3);

  GlobalConfig g;
  g.enable = true;
  g.gold_code = 0x0321;
  run.model.set_global(g);
  CarrierConfig cfg;
  cfg.enable = true;
  cfg.rate = 0;
  cfg.nw_code = 0;
  cfg.m_code = 0;
  cfg.r = 4;
  cfg.nmd = 1;
  cfg.xi_cpre = 0x80;
  cfg.xi_cuw = 0x80;
  cfg.xi_ver = 0x60;
  cfg.agc_gain_init = settle_gain(64.0, 0x50, 5);
  cfg.window_offset = 100;
  run.model.commit(3, cfg);

  // Preamble starts at slot 3, h = 71, with a 300 Hz offset
  const int h = 71;
  Terminal t;
  t.sig = 9;
  t.start_half = 2.0 * (100 + 3 * 1024) + h;
  t.ec_n0_db = -8.0;
  t.freq_hz = 300.0;
  t.words = 4;
  t.cuw = true;
  run.channel.add(t);
  run.feed(2 * 1024 * 11);

  const Model& m = run.model;
  std::printf("  jobs %zu, words %zu, endings %zu, reports %zu, noise %u\n", m.jobs.size(),
              m.words.size(), m.endings.size(), m.reports.size(), m.noise(3));
  for (const JobRecord& j : m.jobs) {
    std::printf("  job slot %u: th %u quiet %d released %zu\n", j.slot, j.th_cpre, j.quiet,
                j.peaks.released.size());
  }
  bool rule4 = !m.words.empty();
  for (const WordRecord& w : m.words) {
    std::printf("  ctx %d word %d: Cpre %u CUW %u th %u/%u/%u ended %d\n", w.ctx, w.word,
                w.stats.cpre(), w.stats.cuw(), w.th_cpre, w.th_ver, w.th_cuw, w.decision.ended);
    rule4 = rule4 && w.th_ver == (uint64_t(w.th_cpre) * 0x60) / 0x80 &&
            (w.decision.ended || w.decision.passed == (w.stats.cpre() > w.th_ver));
  }
  check(rule4, "rule 4 against Th_ver from XI_VER 0x60");
  check(m.reports.size() == 1, "exactly one report");
  if (m.reports.empty()) return;
  const ReportFields& f = m.reports[0].fields;
  std::printf("  report: sig %d slot %u timing %d freq %d PW %d MD %d pos %u ending %d\n", f.sig,
              f.slot, f.timing, f.freq, f.pw, f.md, f.pos, int(f.ending));
  check(f.sig == 9 && f.carrier == 3 && f.ending == Ending::kPti, "PTI of signature 9");
  // A preamble on the half-chip grid gives E and L near a quarter of O, so delta is near 0
  check(f.slot == 3 && std::abs(f.timing - h * 64) <= 12, "slot 3, timing near h");
  check(f.pos == uint32_t((2 * (100 + 3 * 1024) + h) % 2048), "position");

  // Expect 300 Hz as a fraction of 1/(2 M Tc) = 5 kHz
  const double expect = 300.0 / (1.28e6 / (2.0 * 128)) * 32768.0;
  std::printf("  frequency %d against %.0f\n", f.freq, expect);
  check(std::fabs(f.freq - expect) < 800, "frequency near 300 Hz");
  check(m.counters(3).detects == 1, "DETECTS");
}

void test_model_frame_tick() {
  std::printf("model: frame tick off the slot boundary drops the job in progress\n");
  ChannelConfig cc;
  cc.nw = 1024;
  cc.seed = 33;
  Run run(cc, 0);
  GlobalConfig g;
  g.enable = true;
  run.model.set_global(g);
  CarrierConfig cfg;
  cfg.enable = true;
  cfg.nw_code = 0;
  cfg.agc_gain_init = 0x190;
  run.model.commit(0, cfg);
  run.feed(2 * 1500);
  run.model.frame_tick();
  check(run.model.counters(0).dropped_hyps == 192, "192 hypotheses dropped");
  run.feed(2 * 2000);
  run.model.frame_tick();
  check(run.model.counters(0).dropped_hyps == 384, "second tick drops again");
  const uint64_t chips = run.model.chips(0);
  run.feed(2 * 1024);
  check(run.model.chips(0) == chips + 1024, "chip count");
  run.model.frame_tick();
  check(run.model.counters(0).dropped_hyps == 384, "tick on the slot boundary drops nothing");
  std::printf("  dropped %u\n", run.model.counters(0).dropped_hyps);
}

void test_model_tick_aligned() {
  std::printf("model: a moved tick after an aligned one drops the slot in progress\n");
  ChannelConfig cc;
  cc.nw = 1024;
  cc.seed = 34;
  Run run(cc, 0);
  GlobalConfig g;
  g.enable = true;
  run.model.set_global(g);
  CarrierConfig cfg;
  cfg.enable = true;
  cfg.nw_code = 0;
  cfg.window_offset = 300;
  cfg.agc_gain_init = 0x190;
  run.model.commit(0, cfg);

  // Aligned at chip 2048, where slot 2 starts 300 chips later
  run.feed(2 * 2048);
  run.model.frame_tick();
  check(run.model.counters(0).dropped_hyps == 0, "aligned tick drops nothing");

  // Moved while slot 1 is still filling
  run.feed(2 * 100);
  run.model.frame_tick();
  check(run.model.counters(0).dropped_hyps == 192, "moved tick after it drops slot 1");

  // Moved again before the new slot 0
  run.feed(2 * 50);
  run.model.frame_tick();
  check(run.model.counters(0).dropped_hyps == 192, "tick before slot 0 drops nothing");

  // Moved 40 chips into slot 1, while the job of slot 0 waits for its window
  const uint64_t slot0 = run.model.chips(0) + 300;
  run.feed(2 * (300 + 1024 + 40));
  run.model.frame_tick();
  check(run.model.counters(0).dropped_hyps == 384, "tick in slot 1 drops its job");
  run.feed(2 * 2000);
  bool ran = false;
  for (const JobRecord& j : run.model.jobs) ran = ran || j.start_chip == slot0;
  check(ran, "job of slot 0 runs on");
  std::printf("  dropped %u\n", run.model.counters(0).dropped_hyps);
}

void test_admission() {
  std::printf("admission: envelope and M = 128 limits\n");
  CarrierConfig env;
  env.enable = true;
  env.rate = 2;
  env.nw_code = 2;
  env.m_code = 1;
  std::vector<CarrierConfig> cfgs(16, env);
  uint64_t block = 0;
  uint64_t load = admission_load(cfgs, &block);
  std::printf("  envelope load %llu block %llu limit %llu\n", (unsigned long long)load,
              (unsigned long long)block, 332ull * 62259ull);
  check(admission_check(cfgs, 332), "envelope admitted");

  CarrierConfig m128 = env;
  m128.m_code = 0;
  // Six passes of 4,121 cycles at shift 6 give 1,582,464 a carrier against 20,669,988
  std::vector<CarrierConfig> thirteen(13, m128);
  thirteen.resize(16);
  check(admission_check(thirteen, 332), "13 carriers at M 128 admitted");
  std::vector<CarrierConfig> fourteen(14, m128);
  fourteen.resize(16);
  check(!admission_check(fourteen, 332), "14 carriers at M 128 refused");

  // Fifteen fast short-word carriers and one slow long-word carrier at M 128
  CarrierConfig fast = env;
  fast.nw_code = 0;
  CarrierConfig slow = env;
  slow.rate = 0;
  slow.m_code = 0;
  std::vector<CarrierConfig> mix(15, fast);
  mix.push_back(slow);
  load = admission_load(mix, &block);
  std::printf("  mixed load %llu block %llu limit %llu\n", (unsigned long long)load,
              (unsigned long long)block, 332ull * 62259ull);
  check(block > 0, "mixed set charges blocking");

  std::printf("admission: field legality\n");
  CarrierConfig bad = env;
  bad.r = 3;
  check(!config_legal(bad), "R 3 refused");
  bad = env;
  bad.window_offset = 4096;
  check(!config_legal(bad), "offset N_W refused");
  bad = env;
  bad.agc_gain_init = 15;
  check(!config_legal(bad), "gain 15 refused");
  bad = env;
  bad.xi_cuw = 0;
  check(!config_legal(bad), "XI_CUW 0 refused");
  bad = env;
  bad.xi_ver = 0;
  check(!config_legal(bad), "XI_VER 0 refused");
  check(CarrierConfig().xi_ver == 0x30 && CarrierConfig().cfg3() == 0x30, "CFG3 reset 0x30");
  check(CarrierConfig::from_regs(env.cfg0(), env.cfg1(), env.cfg2(), 0x1234a7).xi_ver == 0xa7,
        "XI_VER from CFG3 [7:0]");
  check(config_legal(env), "envelope legal");

  Model model;
  GlobalConfig g;
  g.enable = true;
  model.set_global(g);
  for (int c = 0; c < 13; ++c) check(model.commit(c, m128), "model admits 13 at M 128");
  check(!model.commit(13, m128), "model refuses the 14th");
  check(!model.config(13).enable, "refused commit keeps the old configuration");
  check(mix.size() == 16 && admission_check(mix, 332), "mixed set admitted");
}

// One carrier of the block model with its own channel
struct Bench {
  Model model;
  Channel channel;
  int carrier;
  CarrierConfig cfg;

  Bench(uint64_t seed, int c, int r, int nmd,
        const std::function<void(CarrierConfig&)>& tweak = nullptr)
      : channel(channel_cfg(seed)), carrier(c) {
    GlobalConfig g;
    g.enable = true;
    g.gold_code = 0x0777;
    model.set_global(g);
    cfg.enable = true;
    cfg.rate = 0;
    cfg.nw_code = 0;
    cfg.m_code = 0;
    cfg.r = r;
    cfg.nmd = nmd;
    cfg.xi_cpre = 0x80;
    cfg.xi_cuw = 0x80;
    cfg.agc_gain_init = 0x198;
    cfg.window_offset = 40;
    if (tweak) tweak(cfg);
    model.commit(c, cfg);
  }

  static ChannelConfig channel_cfg(uint64_t seed) {
    ChannelConfig cc;
    cc.nw = 1024;
    cc.seed = seed;
    cc.gold_code = 0x0777;
    cc.chip_rate = 1.28e6;
    return cc;
  }

  void preamble(int sig, int slot, int h, double ec, bool cuw, int words) {
    Terminal t;
    t.sig = sig;
    t.start_half = 2.0 * (40 + slot * 1024) + h;
    t.ec_n0_db = ec;
    t.words = words;
    t.cuw = cuw;
    channel.add(t);
  }

  void feed(size_t samples) {
    const std::vector<Iq> x = channel.next(samples);
    for (const Iq& s : x) model.beat_tdata(carrier, Channel::tdata(s));
  }

  void print() const {
    for (const EndingRecord& e : model.endings) {
      std::printf("  ctx %d sig %d pos %u ending %d reason %d PW %d MD %d race %u\n", e.ctx,
                  e.sig, e.pos, int(e.ending), int(e.reason), e.context.pw, e.context.md,
                  e.race);
    }
  }
};

void test_model_mdp() {
  std::printf("model: R 4, N_MD 0, CUW missing ends in MDP with its report\n");
  Bench b(41, 5, 4, 0);
  b.preamble(4, 2, 120, -8.0, false, 4);
  b.feed(2 * 1024 * 9);
  b.print();
  check(b.model.reports.size() == 1, "one report");
  if (b.model.reports.empty()) return;
  const ReportFields& f = b.model.reports[0].fields;
  check(f.ending == Ending::kMdp && f.pw == 4 && f.md == 0 && f.sig == 4 && f.slot == 2,
        "MDP with PW 4, MD 0");
  check(f.cpre > 0 && std::abs(f.timing - 120 * 64) <= 12, "levels and timing");
  check(b.model.reports[0].race == 0, "no race");
}

void test_model_collision() {
  std::printf("model: two signatures at one timing both report\n");
  Bench b(43, 1, 4, 1);
  b.preamble(2, 2, 60, -9.0, true, 4);
  b.preamble(11, 2, 60, -9.0, true, 4);
  b.feed(2 * 1024 * 9);
  b.print();
  std::set<int> sigs;
  for (const ReportRecord& r : b.model.reports) {
    if (r.fields.ending == Ending::kPti) sigs.insert(r.fields.sig);
  }
  check(b.model.reports.size() == 2 && sigs == std::set<int>({2, 11}), "PTI of 2 and 11");
}

void test_model_converge_race() {
  std::printf("model: a word end that meets a converging neighbour's flags both reports\n");

  // Sig 9 starts one slot after sig 3 at the same position, so each of its word ends falls at
  // the chip of one of sig 3's, and its Cpre statistic lies between a quarter and half of
  // sig 3's
  Bench b(53, 2, 4, 1);
  b.preamble(3, 2, 60, -4.0, true, 4);
  b.preamble(9, 3, 60, -8.5, true, 4);
  b.feed(2 * 1024 * 10);
  b.print();
  for (const WordRecord& w : b.model.words) {
    std::printf("  word ctx %d w %d chip %llu cpre %u race %u\n", w.ctx, w.word,
                (unsigned long long)w.end_chip, w.stats.cpre(), w.race);
  }
  std::set<int> sigs;
  bool flagged = true;
  for (const ReportRecord& r : b.model.reports) {
    sigs.insert(r.fields.sig);
    flagged = flagged && (r.race & kRaceConverge) != 0;
  }
  check(sigs == std::set<int>({3, 9}), "reports of 3 and 9");
  check(flagged, "both reports flagged as a convergence race");
}

void test_model_reconfig() {
  std::printf("model: reconfiguration with a live context rejects it\n");
  Bench b(47, 7, 8, 1);
  b.preamble(6, 2, 30, -8.0, true, 8);
  b.feed(2 * 1024 * 5);
  int live = 0;
  for (const Context& x : b.model.contexts()) live += x.live ? 1 : 0;
  check(live == 1, "one live context");
  CarrierConfig next = b.cfg;
  next.xi_cpre = 0x90;
  check(b.model.commit(7, next), "commit admitted");
  check(b.model.pending(7), "commit pending");
  b.feed(2 * 1024 * 2);
  b.print();
  check(!b.model.pending(7) && b.model.config(7).xi_cpre == 0x90, "commit applied");
  check(b.model.endings.size() == 1 && b.model.endings[0].reason == Reason::kReconfigured,
        "rejected as reconfigured");
  check(b.model.reports.empty(), "no report");
  check(b.model.counters(7).rejects == 1, "REJECTS");
}

void test_model_missed() {
  std::printf("model: words stop after the search word, context rejected as missed\n");
  Bench b(53, 2, 8, 1);
  b.preamble(13, 3, 90, -8.0, false, 1);
  b.feed(2 * 1024 * 9);
  b.print();
  int missed = 0;
  for (const EndingRecord& e : b.model.endings) {
    missed += (e.sig == 13 && e.reason == Reason::kMissed && e.context.md == 2) ? 1 : 0;
  }
  check(missed == 1, "missed after two misses");
  check(b.model.reports.empty(), "no report");
}

void test_model_two_carriers() {
  std::printf("model: carriers at 5.12 and 2.56 Mcps, interleaved beats\n");
  Model model;
  GlobalConfig g;
  g.enable = true;
  g.gold_code = 0x0100;
  model.set_global(g);
  CarrierConfig cfg;
  cfg.enable = true;
  cfg.nw_code = 0;
  cfg.m_code = 1;
  cfg.r = 4;
  cfg.nmd = 1;
  cfg.xi_cpre = 0x80;
  cfg.xi_cuw = 0x80;
  cfg.agc_gain_init = 0x198;
  cfg.rate = 2;
  cfg.window_offset = 10;
  check(model.commit(0, cfg), "carrier 0 admitted");
  cfg.rate = 1;
  cfg.window_offset = 500;
  check(model.commit(1, cfg), "carrier 1 admitted");

  ChannelConfig cc;
  cc.nw = 1024;
  cc.gold_code = 0x0100;
  cc.seed = 61;
  cc.chip_rate = 5.12e6;
  Channel fast(cc);
  cc.seed = 62;
  cc.chip_rate = 2.56e6;
  Channel slow(cc);
  Terminal t;
  t.ec_n0_db = -8.0;
  t.words = 4;
  t.sig = 3;
  t.start_half = 2.0 * (10 + 4 * 1024) + 150;
  t.freq_hz = -2000.0;
  fast.add(t);
  t.sig = 14;
  t.start_half = 2.0 * (500 + 1 * 1024) + 5;
  t.freq_hz = 900.0;
  slow.add(t);

  // Two beats of the fast carrier for each beat of the slow one
  const std::vector<Iq> a = fast.next(2 * 1024 * 16);
  const std::vector<Iq> b = slow.next(1024 * 16);
  for (size_t i = 0; i < b.size(); ++i) {
    model.beat(0, a[2 * i]);
    model.beat(0, a[2 * i + 1]);
    model.beat(1, b[i]);
  }
  for (const ReportRecord& r : model.reports) {
    std::printf("  seq %u carrier %d sig %d slot %u timing %d freq %d race %u\n", r.fields.seq,
                r.fields.carrier, r.fields.sig, r.fields.slot, r.fields.timing, r.fields.freq,
                r.race);
  }
  check(model.reports.size() == 2, "two reports");
  if (model.reports.size() != 2) return;
  const ReportFields& r0 = model.reports[0].fields;
  const ReportFields& r1 = model.reports[1].fields;
  // The fast carrier's CUW ends near beat 27,700 and the slow one's near beat 39,900
  check(r0.carrier == 0 && r0.sig == 3 && r0.slot == 4 && r0.seq == 0, "fast carrier first");
  check(r1.carrier == 1 && r1.sig == 14 && r1.slot == 1 && r1.seq == 1, "slow carrier second");

  // Twelve products at about 16 dB segment SNR leave a phase spread near 1,000 LSB
  const double fast_expect = -2000.0 / (5.12e6 / 512.0) * 32768.0;
  const double slow_expect = 900.0 / (2.56e6 / 512.0) * 32768.0;
  check(std::fabs(r0.freq - fast_expect) < 2500 && std::fabs(r1.freq - slow_expect) < 2500,
        "frequencies");
}

void test_model_noise_only() {
  std::printf("model: noise only for 24 slots at XI 8, N_W 1024, M 128\n");
  Bench b(71, 9, 8, 1);
  b.feed(2 * 1024 * 25);
  size_t candidates = 0;
  double sum = 0;
  for (const JobRecord& j : b.model.jobs) {
    candidates += j.peaks.released.size();
    double job_sum = 0;
    for (const auto& row : j.t) {
      for (uint32_t x : row) job_sum += x;
    }
    sum += job_sum / kStatsPerJob;
  }
  const double mean = sum / double(b.model.jobs.size());
  std::printf("  jobs %zu, candidates %zu, words %zu, reports %zu, noise %u, mean T %.0f\n",
              b.model.jobs.size(), candidates, b.model.words.size(), b.model.reports.size(),
              b.model.noise(9), mean);
  check(b.model.jobs.size() == 24, "24 jobs");
  check(b.model.reports.empty(), "no report");
  check(std::fabs(b.model.noise(9) - mean) < 0.05 * mean, "estimate within 5% of the mean");
}

// Live context with the given word counts
Context context_at(int carrier, int sig, uint32_t pos, int words, int pw, int md) {
  Context x;
  x.live = true;
  x.carrier = carrier;
  x.sig = sig;
  x.h = int(pos % kNumHyps);
  x.pos = pos;
  x.nw = 1024;
  x.m = 128;
  x.r = 8;
  x.nmd = 7;
  x.words_done = words;
  x.pw = pw;
  x.md = md;
  return x;
}

Candidate candidate_at(int carrier, int sig, int h, uint32_t t) {
  Candidate c;
  c.carrier = carrier;
  c.sig = sig;
  c.h = h;
  c.t = t;
  c.slot = 9;
  c.start_chip = 9 * 1024;
  c.pos = uint32_t((2 * c.start_chip + h) % 2048);
  return c;
}

void test_displace() {
  std::printf("displace: all 64 live, three displaceable, four candidates\n");
  Model m;

  // Fill every context with ones that have passed a word
  for (int i = 0; i < kNumCtx; ++i) m.load_context(i, context_at(0, i % 16, 30 * i, 2, 2, 1));

  // Add a first-word context below the displaceable ones
  m.load_context(5, context_at(0, 5, 150, 0, 1, 0));
  m.load_context(21, context_at(0, 5, 630, 1, 1, 1));
  m.load_context(22, context_at(0, 6, 660, 3, 1, 2));
  m.load_context(47, context_at(3, 15, 1410, 2, 1, 2));
  check(displaceable(m.contexts()[21]) && displaceable(m.contexts()[47]), "PW 1, MD >= 1");
  check(!displaceable(m.contexts()[5]) && !displaceable(m.contexts()[0]), "first word, PW 2");

  // Release four candidates in order
  JobRecord job;
  job.carrier = 0;
  for (int n = 0; n < 4; ++n) {
    job.peaks.released.push_back(candidate_at(0, n, 10 + 20 * n, 900 - n));
  }
  m.release(0, job);
  for (const EndingRecord& e : m.endings) {
    std::printf("  ended ctx %d carrier %d reason %d\n", e.ctx, e.carrier, int(e.reason));
  }

  // Expect 21, 22 and 47 displaced in that order, the fourth candidate dropped
  const int expect_ctx[3] = {21, 22, 47};
  check(m.endings.size() == 3, "three endings");
  for (size_t n = 0; n < m.endings.size() && n < 3; ++n) {
    const EndingRecord& e = m.endings[n];
    check(e.ctx == expect_ctx[n] && e.ending == Ending::kReject && e.reason == Reason::kDisplaced,
          "displaced in context number order");
    const Context& x = m.contexts()[expect_ctx[n]];
    check(x.live && x.carrier == 0 && x.sig == int(n) && x.h == 10 + 20 * int(n) &&
              x.words_done == 0 && x.pw == 1 && x.md == 0,
          "candidate takes the displaced context");
  }
  check(m.counters(0).rejects == 2 && m.counters(3).rejects == 1, "REJECTS of both carriers");
  check(m.counters(0).dropped_cands == 1, "fourth candidate dropped and counted");
  check(m.reports.empty(), "no report");
  bool tomb = false;
  for (const Tombstone& t : m.tombstones()) tomb = tomb || t.valid;
  check(!tomb, "no tombstone from a displacement");
  check(m.contexts()[5].pw == 1 && m.contexts()[5].words_done == 0 && m.contexts()[5].pos == 150,
        "first-word context kept");
}

void test_no_displace() {
  std::printf("no_displace: all 64 live, none displaceable\n");
  Model m;

  // Mix first-word contexts and ones with PW >= 2
  for (int i = 0; i < kNumCtx; ++i) {
    if (i % 3 == 0) {
      m.load_context(i, context_at(1, i % 16, 30 * i, 0, 1, 0));
    } else if (i % 3 == 1) {
      m.load_context(i, context_at(1, i % 16, 30 * i, 3, 2, 1));
    } else {
      m.load_context(i, context_at(2, i % 16, 30 * i, 5, 3, 2));
    }
  }
  bool none = true;
  for (const Context& x : m.contexts()) none = none && !displaceable(x);
  check(none, "no context displaceable");

  JobRecord job;
  job.carrier = 1;
  job.peaks.released.push_back(candidate_at(1, 4, 33, 5000));
  job.peaks.released.push_back(candidate_at(1, 8, 77, 4000));
  m.release(1, job);
  std::printf("  endings %zu, DROPPED_CANDS %u\n", m.endings.size(), m.counters(1).dropped_cands);
  check(m.endings.empty(), "nothing displaced");
  check(m.counters(1).dropped_cands == 2 && m.counters(1).rejects == 0, "both candidates dropped");
  check((job.race & kRaceContext) != 0, "exhaustion flagged");
  bool kept = true;
  for (int i = 0; i < kNumCtx; ++i) {
    const Context& x = m.contexts()[i];
    kept = kept && x.live && x.pos == uint32_t(30 * i) && x.sig == i % 16;
  }
  check(kept, "contexts unchanged");
}

void test_tomb_free() {
  std::printf("tomb_free: a new tombstone takes a free entry before the earliest placed\n");
  TombTable table{};
  uint64_t chips[kNumCarriers] = {};
  chips[0] = 5000;

  // Place 64 tombstones, each into a free entry
  bool free_taken = true;
  for (int n = 0; n < kNumTombs; ++n) {
    const int e = tomb_entry(table, chips);
    free_taken = free_taken && !table[e].valid;
    table[e].valid = true;
    table[e].carrier = 0;
    table[e].expiry = 6000 + n;
    table[e].order = uint64_t(n);
  }
  check(free_taken, "empty table fills free entries");
  auto entry_of = [&](uint64_t order) {
    for (int t = 0; t < kNumTombs; ++t) {
      if (table[t].valid && table[t].order == order) return t;
    }
    return -1;
  };

  // Free the 41st placed by expiry and the 13th by clearing, out of order
  const int first = entry_of(0);
  const int expired = entry_of(40);
  const int cleared = entry_of(12);
  table[expired].expiry = 4999;
  table[cleared].valid = false;
  table[entry_of(30)].expiry = 5000;
  int e = tomb_entry(table, chips);
  std::printf("  first %d expired %d cleared %d, new entry %d\n", first, expired, cleared, e);
  check(e == expired || e == cleared, "takes a free entry, not the earliest placed");
  table[e].valid = true;
  table[e].expiry = 7000;
  table[e].order = 64;
  const int other = e == expired ? cleared : expired;
  e = tomb_entry(table, chips);
  check(e == other, "then the other free entry");
  table[e].valid = true;
  table[e].expiry = 7001;
  table[e].order = 65;

  // Replace the earliest placed once all hold unexpired tombstones
  e = tomb_entry(table, chips);
  check(e == first, "full table replaces the earliest placed");
  table[e].order = 66;
  check(tomb_entry(table, chips) == entry_of(1), "then the second placed");

  // Check the same through a PTI or MDP ending in the block model
  std::printf("tomb_free: MDP ending with one free entry among 64\n");
  Bench b(41, 5, 4, 0);
  for (int t = 0; t < kNumTombs; ++t) {
    Tombstone tb;
    tb.valid = t != 37;
    tb.carrier = 1;
    tb.sig = t % 16;
    tb.pos = uint32_t(20 * t);
    tb.expiry = 1000000;
    tb.order = uint64_t(t);
    b.model.load_tombstone(t, tb);
  }
  b.preamble(4, 2, 120, -8.0, false, 4);
  b.feed(2 * 1024 * 9);
  b.print();
  check(b.model.reports.size() == 1, "one report");
  const Tombstone& t37 = b.model.tombstones()[37];
  const Tombstone& t0 = b.model.tombstones()[0];
  if (!b.model.reports.empty()) {
    const ReportRecord& r = b.model.reports[0];
    check(t37.valid && t37.carrier == 5 && t37.sig == 4 && t37.pos == r.fields.pos &&
              t37.expiry == r.chip + 2 * 1024,
          "tombstone in the free entry, expiring 2 N_W after the ending");
  }
  check(t0.valid && t0.carrier == 1 && t0.expiry == 1000000, "earliest placed kept");
}

// Tombstones and one owning context for the renewal tests
struct RenewalBench {
  Bench bench;
  JobRecord job;

  explicit RenewalBench(bool quiet) : bench(71, 9, 8, 1) {
    bench.feed(2 * 6144);
    auto tomb = [&](int entry, int sig, uint32_t pos, uint64_t created, uint64_t expiry, int r) {
      Tombstone t;
      t.valid = true;
      t.carrier = 9;
      t.sig = sig;
      t.pos = pos;
      t.created = created;
      t.expiry = expiry;
      t.order = uint64_t(entry);
      t.nw = 1024;
      t.r = r;
      bench.model.load_tombstone(entry, t);
    };
    tomb(3, 2, 20, 0, 6200, 8);
    tomb(7, 2, 60, 2000, 6300, 4);
    tomb(11, 5, 100, 0, 7000, 8);
    tomb(15, 6, 140, 0, 6170, 8);
    Context x = context_at(9, 5, 101, 0, 1, 0);
    x.start_chip = 6000;
    x.created_chip = 6000;
    bench.model.load_context(63, x);

    // Peaks at pos = h: two owned by entry 3, one each by 7, by context 63 and by 15
    StatGrid t(kNumHyps);
    for (auto& row : t) row.fill(0);
    t[19][2] = 1000;
    t[22][2] = 900;
    t[60][2] = 800;
    t[100][5] = 700;
    t[140][6] = 600;
    t[170][9] = 500;
    job.carrier = 9;
    job.quiet = quiet;
    job.peaks = find_peaks(t, 100, true, 0x40, 9, 6, 0, 1024, bench.model.owners());

    // Release 50 chips later, after entry 15 has expired
    bench.feed(2 * 50);
  }

  uint64_t expiry(int entry) const { return bench.model.tombstones()[entry].expiry; }

  int live_at(uint32_t pos) const {
    int n = 0;
    for (const Context& x : bench.model.contexts()) {
      n += (x.live && x.carrier == 9 && x.pos == pos) ? 1 : 0;
    }
    return n;
  }
};

void test_renewal() {
  std::printf("renewal: once per tombstone at the release, none for a quiet job\n");
  RenewalBench b(false);
  const std::vector<int>& hits = b.job.peaks.owner_hits;
  std::printf("  owner hits %zu, released %zu, chips %llu\n", hits.size(),
              b.job.peaks.released.size(), (unsigned long long)b.bench.model.chips(9));
  check(b.bench.model.chips(9) == 6194, "release at chip 6,194");
  check(hits.size() == 5 && std::count(hits.begin(), hits.end(), kNumCtx + 3) == 2 &&
            std::count(hits.begin(), hits.end(), 63) == 1,
        "two hits on entry 3, context 63 before entry 11");
  check(b.job.peaks.released.size() == 1 && b.job.peaks.released[0].h == 170, "one released");
  const size_t before = b.bench.model.endings.size();
  b.bench.model.release(9, b.job);
  std::printf("  expiries %llu %llu %llu %llu\n", (unsigned long long)b.expiry(3),
              (unsigned long long)b.expiry(7), (unsigned long long)b.expiry(11),
              (unsigned long long)b.expiry(15));

  // min(6194 + 2048, 0 + 9 * 1024) and min(8242, 2000 + 5 * 1024)
  check(b.expiry(3) == 8242, "entry 3 renewed once from the release chip");
  check(b.expiry(7) == 7120, "entry 7 renewed up to creation plus (R+1) N_W");
  check(b.expiry(11) == 7000, "entry 11 not renewed, a live context owns first");
  check(b.expiry(15) == 6170, "entry 15 expired before the release, not renewed");
  check(b.live_at(170) == 1 && b.bench.model.endings.size() == before, "candidate allocated");

  std::printf("renewal: a tombstone placed anew after the ownership check\n");
  RenewalBench n(false);
  Tombstone fresh = n.bench.model.tombstones()[3];
  fresh.order = 200;
  fresh.created = 6100;
  fresh.expiry = 6400;
  n.bench.model.load_tombstone(3, fresh);
  Tombstone same = n.bench.model.tombstones()[7];
  same.expiry = 6250;
  n.bench.model.load_tombstone(7, same);
  n.bench.model.release(9, n.job);
  check(n.expiry(3) == 6400, "entry 3 placed anew keeps its own expiry");
  check(n.expiry(7) == 7120, "entry 7, the same placement, is still renewed");

  std::printf("renewal: quiet job\n");
  RenewalBench q(true);
  const uint32_t dropped = q.bench.model.counters(9).dropped_cands;
  q.bench.model.release(9, q.job);
  check(q.expiry(3) == 6200 && q.expiry(7) == 6300 && q.expiry(11) == 7000, "nothing renewed");
  check(q.live_at(170) == 0, "nothing released");
  check(q.bench.model.counters(9).dropped_cands == dropped, "nothing dropped");
}

void test_nearfar_rules() {
  std::printf("nearfar_rules: scaling, search threshold and Tjob\n");
  check(nearfar_scale(1000u, 51) == 12, "(51 * 1000) >> 12 = 12");
  check(nearfar_scale(0xffffffffu, 4095) == 4293918719u, "44-bit product of the largest values");
  check(nearfar_scale(123456u, 0) == 0, "NEARFAR 0 scales to 0");
  check(search_threshold(100u, 51, 100000u, 50000u) == 1245, "Tprev 100000 gives 1245");
  check(search_threshold(100u, 51, 20000u, 300000u) == 3735, "live level 300000 gives 3735");
  check(search_threshold(5000u, 51, 100000u, 0u) == 5000, "Th_Cpre when it is larger");
  check(search_threshold(5000u, 0, 0xffffffffu, 0xffffffffu) == 5000, "NEARFAR 0 keeps Th_Cpre");
  check(std::fabs(nearfar_scale(1000.0, 51) - 12.451171875) < 1e-12, "float scale unrounded");
  check(std::fabs(search_threshold(3.0, 2048, 10.0, 4.0) - 5.0) < 1e-12,
        "float threshold, half of Tprev 10");
  StatGrid t(kNumHyps);
  for (auto& row : t) row.fill(5);
  check(job_max(t) == 5, "Tjob of a flat grid");
  t[191][15] = 77777;
  t[0][0] = 77776;
  check(job_max(t) == 77777, "Tjob at the last hypothesis and signature");

  std::printf("nearfar_rules: CFG3 field\n");
  const CarrierConfig f = CarrierConfig::from_regs(0x1400, 0x503030, 0x1000, 0xfabc0028);
  check(f.nearfar == 0xabc && f.xi_ver == 0x28, "NEARFAR from CFG3 [27:16], [31:28] ignored");
  CarrierConfig g = f;
  g.nearfar = 0x033;
  check(g.cfg3() == 0x00330028, "CFG3 packs NEARFAR at bit 16");
  g.nearfar = 0xfff;
  check(config_legal(g), "every NEARFAR legal");

  std::printf("nearfar_rules: near-far check at 192 and 193 half-chips, NEARFAR 51\n");
  // 80000 * 51 / 4096 = 996.09, so 995 is below and 996 is not
  auto ctx = [](uint32_t pos, uint32_t level, int words, uint16_t nearfar) {
    Context x = context_at(2, 4, pos, words, 2, 0);
    set_cpre_level(x, level, nearfar);
    return x;
  };
  const Context strong = ctx(1000, 80000, 1, 51);
  check(strong.near_cpre == 996, "scaled level 996");
  check(nearfar_check(strong, ctx(1192, 995, 1, 51)) == 2, "weaker 192 ahead ends");
  check(nearfar_check(ctx(1192, 995, 1, 51), strong) == 1, "the same with the roles swapped");
  check(nearfar_check(strong, ctx(1193, 995, 1, 51)) == 0, "193 ahead is outside the span");
  check(nearfar_check(strong, ctx(808, 995, 1, 51)) == 2, "weaker 192 behind ends");
  check(nearfar_check(strong, ctx(807, 995, 1, 51)) == 0, "193 behind is outside the span");
  check(nearfar_check(strong, ctx(1100, 996, 1, 51)) == 0, "equal to the scaled level stays");
  check(nearfar_check(strong, ctx(808, 995, 0, 51)) == 2, "first-word context on its search T");
  Context other_sig = ctx(1000, 995, 1, 51);
  other_sig.sig = 4;
  check(nearfar_check(strong, other_sig) == 2, "same signature and position");
  Context wrapped = ctx(100, 80000, 1, 51);
  check(nearfar_check(wrapped, ctx(1956, 995, 1, 51)) == 2, "192 across the wrap of 2 N_W");
  check(nearfar_check(wrapped, ctx(1955, 995, 1, 51)) == 0, "193 across the wrap");
  Context carrier3 = ctx(1100, 10, 1, 51);
  carrier3.carrier = 3;
  check(nearfar_check(strong, carrier3) == 0, "another carrier");
  check(nearfar_check(ctx(1000, 80000, 1, 0), ctx(1100, 1, 1, 0)) == 0, "NEARFAR 0 turns it off");
  check(nearfar_check(995.0, 80000.0, 51) == 1 && nearfar_check(996.1, 80000.0, 51) == 0,
        "float check against 996.09");
}

void test_cuw_rule() {
  std::printf("cuw_rule: CUW statistic above Th_CUW but below the word's Cpre\n");
  Context c;
  c.live = true;
  c.r = 8;
  c.nmd = 1;
  set_cpre_level(c, 700, 0x100);
  WordStats w;
  w.t_ontime = 900;
  w.u_ontime = 500;
  WordDecision d = apply_word_rules(c, 1, w, 300, 300, 300, 0x40, 0x100);
  check(!d.ended && d.passed && c.pw == 2, "ordinary word passes rule 4, no PTI");
  check(c.live_cpre == 900 && c.near_cpre == 56, "level 900, scaled (256 * 900) >> 12 = 56");
  w.u_ontime = 900;
  d = apply_word_rules(c, 2, w, 300, 300, 300, 0x40, 0x100);
  check(!d.ended && d.passed && c.pw == 3, "CUW equal to Cpre is no PTI");
  w.u_ontime = 901;
  d = apply_word_rules(c, 3, w, 300, 300, 300, 0x40, 0x100);
  check(d.ended && d.ending == Ending::kPti, "CUW above both ends in PTI");
  check(c.cuw_level == 901 && c.pw == 3, "PTI keeps PW");

  std::printf("cuw_rule: study option, four times the CUW statistic against Cpre\n");
  set_cuw_ratio_shift(2);
  Context s = c;
  s.live = true;
  w.u_ontime = 225;
  d = apply_word_rules(s, 4, w, 300, 200, 300, 0x40, 0x100);
  check(!d.ended && d.passed, "4 * 225 equal to Cpre 900 is no PTI");
  w.u_ontime = 226;
  d = apply_word_rules(s, 5, w, 300, 200, 300, 0x40, 0x100);
  check(d.ended && d.ending == Ending::kPti, "4 * 226 above Cpre 900 ends in PTI");
  w.u_ontime = 200;
  d = apply_word_rules(s, 6, w, 300, 200, 300, 0x40, 0x100);
  check(!d.ended && d.passed, "CUW at Th_CUW is no PTI");
  set_cuw_ratio_shift(0);
  check(cuw_ratio_shift() == 0, "specified rule restored");

  std::printf("cuw_rule: a missed word keeps the Cpre level\n");
  Context m;
  m.live = true;
  m.r = 8;
  m.nmd = 2;
  set_cpre_level(m, 4000, 0x100);
  WordStats low;
  low.t_ontime = 200;
  d = apply_word_rules(m, 1, low, 300, 300, 300, 0x40, 0x100);
  check(!d.ended && !d.passed && m.md == 1, "miss within N_MD");
  check(m.live_cpre == 4000 && m.near_cpre == 250 && m.last_cpre == 200,
        "level and scaled value kept, latest Cpre 200");
}

// Live context on a carrier of a bench that never reaches a word end during the test
Context parked(const Bench& b, int sig, uint32_t pos, int words, uint32_t level) {
  Context x = context_at(b.carrier, sig, pos, words, 2, 0);
  x.start_chip = b.model.chips(b.carrier) + 100000;
  x.created_chip = b.model.chips(b.carrier);
  set_cpre_level(x, level, b.cfg.nearfar);
  return x;
}

// Context whose next word ends about 60 chips from now, on noise
Context due_soon(const Bench& b, int sig, uint32_t pos, uint32_t level) {
  Context x = context_at(b.carrier, sig, pos, 1, 2, 0);
  const uint64_t now = b.model.chips(b.carrier);
  x.start_chip = now + 20 - 3 * 1024;
  x.created_chip = now - 2048;
  set_cpre_level(x, level, b.cfg.nearfar);
  return x;
}

uint32_t grid_max(const StatGrid& t) {
  uint32_t most = 0;
  for (const auto& row : t) {
    for (uint32_t v : row) most = v > most ? v : most;
  }
  return most;
}

uint32_t expected_search(uint32_t th_cpre, uint32_t nearfar, uint32_t tprev, uint32_t lmax) {
  const uint64_t ref = tprev > lmax ? tprev : lmax;
  const uint64_t scaled = (uint64_t(nearfar) * ref) >> 12;
  return uint32_t(scaled > th_cpre ? scaled : th_cpre);
}

void test_search_ref() {
  std::printf("search_ref: Tprev from the previous job, NEARFAR 0xfff, noise only\n");
  Bench b(83, 4, 4, 1, [](CarrierConfig& c) {
    c.nearfar = 0xfff;
    c.xi_cpre = 0x30;
  });
  b.feed(2 * 1024 * 6);
  const std::vector<JobRecord>& jobs = b.model.jobs;
  bool tprev_ok = !jobs.empty() && jobs[0].tprev == 0;
  bool formula_ok = true;
  bool above = true;
  size_t raised = 0;
  for (size_t n = 0; n < jobs.size(); ++n) {
    const JobRecord& j = jobs[n];
    if (n > 0) tprev_ok = tprev_ok && j.tprev == grid_max(jobs[n - 1].t);
    formula_ok = formula_ok && j.th_search == expected_search(j.th_cpre, 0xfff, j.tprev, j.lmax);
    for (const Candidate& c : j.peaks.released) above = above && c.t > j.th_search;
    raised += j.th_search > j.th_cpre ? 1 : 0;
    std::printf("  job slot %u: Tjob %u Tprev %u Lmax %u Th_Cpre %u Th_search %u released %zu\n",
                j.slot, j.tjob, j.tprev, j.lmax, j.th_cpre, j.th_search, j.peaks.released.size());
  }
  check(jobs.size() == 5, "five jobs");
  check(tprev_ok, "Tprev is 0, then the largest statistic of the previous job");
  check(formula_ok, "Th_search = max(Th_Cpre, (0xfff * max(Tprev, Lmax)) >> 12)");
  check(raised >= 3, "Tprev raises the threshold above Th_Cpre");
  check(above, "every candidate above Th_search");

  std::printf("search_ref: a live context of level 2,000,000,000\n");
  const uint64_t load_chip = b.model.chips(4);
  b.model.load_context(60, parked(b, 7, 500, 1, 2000000000u));
  check(b.model.live_max(4) == 2000000000u, "Lmax of the carrier");
  const size_t before = jobs.size();
  b.feed(2 * 1024 * 2);
  size_t seen = 0;
  for (size_t n = before; n < jobs.size(); ++n) {
    const JobRecord& j = jobs[n];
    if (j.begin_chip <= load_chip) continue;
    ++seen;
    std::printf("  job slot %u: Lmax %u Th_search %u released %zu race 0x%x\n", j.slot, j.lmax,
                j.th_search, j.peaks.released.size(), j.race);
    // (4095 * 2e9) >> 12 = 1,999,511,718
    check(j.lmax == 2000000000u && j.th_search == 1999511718u, "threshold from the live level");
    check(j.peaks.released.empty(), "nothing released");
    check(j.tprev == grid_max(jobs[n - 1].t), "Tprev still from the previous job");
  }
  check(seen == 2, "two jobs start after the load");

  std::printf("search_ref: a restart clears Tprev and ends the context\n");
  CarrierConfig next = b.cfg;
  next.xi_cuw = 0x90;
  check(b.model.commit(4, next), "commit admitted");
  b.feed(2 * 1024 * 4);
  check(b.model.contexts()[60].live == false, "loaded context ended");
  size_t first = jobs.size();
  for (size_t n = 0; n < jobs.size(); ++n) {
    if (n > 0 && jobs[n].slot == 0) first = n;
  }
  check(first + 2 < jobs.size(), "jobs after the restart");
  if (first + 2 < jobs.size()) {
    check(jobs[first].tprev == 0 && jobs[first].lmax == 0, "first job after the restart");
    check(jobs[first + 1].tprev == grid_max(jobs[first].t), "then Tjob of that job");
  }

  std::printf("search_ref: a dropped job clears Tprev\n");
  const uint64_t chips = b.model.chips(4);
  const uint64_t slot_chip = (chips - 40) % 1024;
  b.feed(2 * (500 - slot_chip + 1024));
  const size_t at_tick = jobs.size();
  const uint32_t drops = b.model.counters(4).dropped_hyps;
  check(jobs.back().tprev != 0, "Tprev set before the tick");
  b.model.frame_tick();
  check(b.model.counters(4).dropped_hyps == drops + 192, "tick drops the job in progress");
  check(b.model.tprev(4) == 0, "Tprev 0 after the drop");
  b.feed(2 * 1024 * 3);
  check(jobs.size() >= at_tick + 2, "jobs after the tick");
  if (jobs.size() >= at_tick + 2) {
    const JobRecord& j = jobs[at_tick];
    std::printf("  first job after the tick: slot %u Tprev %u Lmax %u Th_search %u\n", j.slot,
                j.tprev, j.lmax, j.th_search);
    check(j.slot == 0 && j.tprev == 0, "first job after the tick has Tprev 0");
    check(j.th_search == expected_search(j.th_cpre, 0xfff, 0, j.lmax), "threshold from Lmax");
    check(jobs[at_tick + 1].tprev == grid_max(j.t), "then Tjob again");
  }
}

// Bench for the near-far check with words that miss on noise
Bench nearfar_bench(uint64_t seed) {
  Bench b(seed, 6, 8, 7, [](CarrierConfig& c) {
    c.nearfar = 0x100;
    c.xi_cpre = 0xff;
    c.xi_ver = 0xff;
    c.xi_cuw = 0xff;
  });
  b.feed(2 * 1024 * 4);
  return b;
}

const EndingRecord* ending_of(const Model& m, int ctx) {
  for (const EndingRecord& e : m.endings) {
    if (e.ctx == ctx) return &e;
  }
  return nullptr;
}

const WordRecord* word_of(const Model& m, int ctx) {
  for (const WordRecord& w : m.words) {
    if (w.ctx == ctx) return &w;
  }
  return nullptr;
}

void test_nearfar_block() {
  std::printf("nearfar_block: a missed word of a strong context, NEARFAR 0x100\n");
  {
    Bench b = nearfar_bench(91);
    // 1,000,000 / 16 = 62,500
    b.model.load_context(10, due_soon(b, 1, 1000, 1000000));
    b.model.load_context(11, parked(b, 2, 1192, 1, 62499));
    b.model.load_context(12, parked(b, 3, 807, 1, 100));
    b.model.load_context(13, parked(b, 4, 808, 0, 62499));
    b.model.load_context(14, parked(b, 5, 1193, 1, 100));
    b.model.load_context(15, parked(b, 6, 1100, 1, 62500));
    const size_t endings = b.model.endings.size();
    const uint32_t rejects = b.model.counters(6).rejects;
    b.feed(2 * 100);
    b.print();
    const WordRecord* w = word_of(b.model, 10);
    const EndingRecord* e11 = ending_of(b.model, 11);
    const EndingRecord* e13 = ending_of(b.model, 13);
    check(w != nullptr && !w->decision.passed && !w->decision.ended, "context 10 misses a word");
    check(b.model.contexts()[10].live && b.model.contexts()[10].md == 1 &&
              b.model.contexts()[10].live_cpre == 1000000,
          "context 10 keeps its level");
    check(e11 && e11->reason == Reason::kNearFar, "62,499 at 192 ahead ends near-far");
    check(e13 && e13->reason == Reason::kNearFar, "first-word 62,499 at 192 behind ends");
    check(b.model.contexts()[12].live && b.model.contexts()[14].live, "193 either side stays");
    check(b.model.contexts()[15].live, "level equal to the scaled value stays");
    check(b.model.endings.size() == endings + 2 && b.model.counters(6).rejects == rejects + 2,
          "two endings in one word end, counted in REJECTS");
    check(b.model.reports.empty(), "no report");
    bool tomb = false;
    for (const Tombstone& t : b.model.tombstones()) tomb = tomb || (t.valid && t.carrier == 6);
    check(!tomb, "no tombstone");
  }

  std::printf("nearfar_block: a weak context below a strong one\n");
  {
    Bench b = nearfar_bench(92);
    // 3,200,000,000 / 16 = 200,000,000, and one more for 3,200,000,017
    b.model.load_context(20, due_soon(b, 1, 1000, 200000000));
    b.model.load_context(21, parked(b, 2, 808, 1, 3200000000u));
    b.feed(2 * 100);
    const WordRecord* w = word_of(b.model, 20);
    check(w != nullptr && w->stats.cpre() < 200000000u && !w->decision.passed,
          "latest Cpre below the strong one's scaled value");
    check(b.model.contexts()[20].live && b.model.contexts()[20].live_cpre == 200000000u,
          "kept on its level, equal to the scaled value");

    Bench c = nearfar_bench(93);
    c.model.load_context(20, due_soon(c, 1, 1000, 200000000));
    c.model.load_context(21, parked(c, 2, 1192, 1, 3200000017u));
    c.model.load_context(22, parked(c, 3, 1193, 1, 4000000000u));
    c.model.load_context(23, parked(c, 4, 1150, 0, 12499999));
    c.model.load_context(24, parked(c, 5, 1150, 1, 12500000));
    c.feed(2 * 100);
    c.print();
    const EndingRecord* e20 = ending_of(c.model, 20);
    const EndingRecord* e23 = ending_of(c.model, 23);
    check(e20 && e20->reason == Reason::kNearFar, "ends below 200,000,001 at 192 behind");
    check(e23 && e23->reason == Reason::kNearFar,
          "a context below the ending one's scaled 12,500,000 ends with it");
    check(c.model.contexts()[21].live && c.model.contexts()[22].live &&
              c.model.contexts()[24].live,
          "the strong ones and the one at 12,500,000 stay");
  }

  std::printf("nearfar_block: the duplicate reason wins\n");
  {
    Bench b = nearfar_bench(94);
    b.model.load_context(30, due_soon(b, 1, 1000, 200000000));
    Context dup = parked(b, 2, 1002, 1, 3200000017u);
    dup.last_cpre = 5;
    dup.side_cpre = 4000000000u;
    b.model.load_context(31, dup);
    b.model.load_context(32, parked(b, 3, 1100, 1, 10));
    b.feed(2 * 100);
    b.print();
    const EndingRecord* e30 = ending_of(b.model, 30);
    check(e30 && e30->reason == Reason::kDuplicate, "duplicate, although near-far also applies");
    check(b.model.contexts()[32].live, "no near-far check once the context ended as duplicate");
    check(b.model.contexts()[31].live, "the stronger stays");
  }
}

void test_nearfar_off() {
  // Strong terminal at -2 dB and a weak one at -8 dB, 90 half-chips apart in one slot
  auto run = [](uint16_t nearfar, Bench& b) {
    b.preamble(3, 2, 60, -2.0, true, 4);
    b.preamble(9, 2, 150, -8.0, true, 4);
    b.feed(2 * 1024 * 9);
    b.print();
    (void)nearfar;
  };
  std::printf("nearfar_off: NEARFAR 0 keeps the rules as they were\n");
  Bench off(61, 8, 4, 1);
  run(0, off);
  bool same = true;
  for (const JobRecord& j : off.model.jobs) same = same && j.th_search == j.th_cpre;
  check(same, "Th_search equals Th_Cpre on every job");
  bool nearfar = false;
  for (const EndingRecord& e : off.model.endings) nearfar = nearfar || e.reason == Reason::kNearFar;
  check(!nearfar, "no near-far ending");
  bool old_rule = true;
  for (const JobRecord& j : off.model.jobs) {
    if (j.quiet || !j.estimate_valid) continue;
    for (const Candidate& c : j.peaks.released) old_rule = old_rule && c.t > j.th_cpre;
  }
  check(old_rule, "candidates compared with Th_Cpre alone");
  std::set<int> sigs;
  for (const ReportRecord& r : off.model.reports) {
    if (r.fields.ending == Ending::kPti) sigs.insert(r.fields.sig);
  }
  check(sigs == std::set<int>({3, 9}), "both terminals end in PTI");

  std::printf("nearfar_off: NEARFAR 0x400 rejects the weak one\n");
  Bench on(61, 8, 4, 1, [](CarrierConfig& c) { c.nearfar = 0x400; });
  run(0x400, on);
  // Follow both levels from the records: search T, then each Cpre statistic that passed
  uint32_t strong_level = 0;
  int strong_ctx = -1;
  for (const JobRecord& j : on.model.jobs) {
    for (const Candidate& c : j.peaks.released) {
      if (c.sig == 3 && c.h == 60) strong_level = c.t;
    }
  }
  for (const EndingRecord& e : on.model.endings) {
    if (e.sig == 3) strong_ctx = e.ctx;
  }
  const EndingRecord* weak = nullptr;
  for (const EndingRecord& e : on.model.endings) {
    if (e.sig == 9) weak = &e;
  }
  check(weak && weak->reason == Reason::kNearFar, "weak context ends near-far");
  if (weak) {
    uint32_t weak_level = 0;
    for (const WordRecord& w : on.model.words) {
      if (w.ctx == strong_ctx && w.end_chip <= weak->chip && w.decision.passed) {
        strong_level = w.stats.cpre();
      }
      if (w.ctx == weak->ctx && w.end_chip <= weak->chip && w.decision.passed) {
        weak_level = w.stats.cpre();
      }
    }
    std::printf("  at the ending: weak level %u, strong level %u, a quarter %u\n", weak_level,
                strong_level, strong_level / 4);
    check(weak_level < strong_level / 4 && weak_level == weak->context.live_cpre,
          "weak level below a quarter of the strong one's");
  }
  std::set<int> on_sigs;
  for (const ReportRecord& r : on.model.reports) on_sigs.insert(r.fields.sig);
  check(on_sigs == std::set<int>({3}), "one report, of the strong terminal");
}

// Context whose last word (R 8) ends about 60 chips from now, on noise
Context last_word_soon(const Bench& b, int sig, uint32_t pos, uint32_t level) {
  Context x = context_at(b.carrier, sig, pos, 7, 2, 5);
  const uint64_t now = b.model.chips(b.carrier);
  x.start_chip = now + 20 - 9 * 1024;
  x.created_chip = x.start_chip + 1024 + 200;
  set_cpre_level(x, level, b.cfg.nearfar);
  return x;
}

bool carrier_tomb(const Model& m, int carrier) {
  for (const Tombstone& t : m.tombstones()) {
    if (t.valid && t.carrier == carrier) return true;
  }
  return false;
}

void test_nearfar_ending() {
  // PTI of a context at level 1000 next to a first-word context. Th_CUW of a sixteenth of the
  // noise ends the word in PTI when its CUW statistic is above its Cpre statistic.
  auto pti_bench = [](uint32_t first_word_level) {
    Bench b(95, 6, 8, 7, [](CarrierConfig& c) {
      c.nearfar = 0x100;
      c.xi_cpre = 0xff;
      c.xi_ver = 0xff;
      c.xi_cuw = 0x01;
    });
    b.feed(2 * 1024 * 4);
    b.model.load_context(40, due_soon(b, 1, 1000, 1000));
    b.model.load_context(41, parked(b, 2, 1150, 0, first_word_level));
    b.model.load_context(42, parked(b, 3, 900, 1, 61));
    return b;
  };

  std::printf("nearfar_ending: PTI below a first-word context, NEARFAR 0x100\n");
  {
    // (256 * 16016) >> 12 = 1001 and (256 * 1000) >> 12 = 62
    Bench b = pti_bench(16016);
    const uint32_t rejects = b.model.counters(6).rejects;
    const uint32_t detects = b.model.counters(6).detects;
    b.feed(2 * 100);
    b.print();
    const WordRecord* w = word_of(b.model, 40);
    const EndingRecord* e = ending_of(b.model, 40);
    check(w && w->stats.cuw() > w->th_cuw && w->stats.cuw() > w->stats.cpre(),
          "the word meets rule 1");
    check(e && e->ending == Ending::kReject && e->reason == Reason::kNearFar,
          "the PTI ending becomes a near-far reject");
    check(e && e->context.live_cpre == 1000, "compared on the level before the word");
    check(b.model.counters(6).rejects == rejects + 1 && b.model.counters(6).detects == detects,
          "counted in REJECTS, not DETECTS");
    check(b.model.reports.empty() && !carrier_tomb(b.model, 6), "no report, no tombstone");
    check(b.model.contexts()[41].live, "the first-word context stays");
    check(b.model.contexts()[42].live, "a context below the ending one's near-far value stays");
  }

  std::printf("nearfar_ending: the same PTI at the near-far value\n");
  {
    // (256 * 16015) >> 12 = 1000
    Bench b = pti_bench(16015);
    b.feed(2 * 100);
    b.print();
    const EndingRecord* e = ending_of(b.model, 40);
    check(e && e->ending == Ending::kPti, "equal to the near-far value ends in PTI");
    check(b.model.reports.size() == 1 && carrier_tomb(b.model, 6), "report and tombstone");
    check(b.model.contexts()[41].live && b.model.contexts()[42].live, "no other context ends");
  }

  // MDP of a context at level 1000 next to a context with a completed word
  auto mdp_bench = [](uint16_t nearfar, uint32_t near_level, uint32_t far_level) {
    Bench b(96, 6, 8, 7, [nearfar](CarrierConfig& c) {
      c.nearfar = nearfar;
      c.xi_cpre = 0xff;
      c.xi_ver = 0xff;
      c.xi_cuw = 0xff;
    });
    b.feed(2 * 1024 * 12);
    b.model.load_context(50, last_word_soon(b, 1, 1000, 1000));
    b.model.load_context(51, parked(b, 2, 1192, 1, near_level));
    b.model.load_context(52, parked(b, 3, 807, 1, far_level));
    b.feed(2 * 100);
    b.print();
    return b;
  };

  std::printf("nearfar_ending: MDP below a context with words, 192 ahead\n");
  {
    Bench b = mdp_bench(0x100, 16016, 4000000000u);
    const WordRecord* w = word_of(b.model, 50);
    const EndingRecord* e = ending_of(b.model, 50);
    check(w && w->word == 8 && w->decision.ended, "the last word ends the context");
    check(e && e->ending == Ending::kReject && e->reason == Reason::kNearFar,
          "the MDP ending becomes a near-far reject");
    check(b.model.counters(6).mdps == 0 && b.model.reports.empty() && !carrier_tomb(b.model, 6),
          "no MDP, report or tombstone");
    check(b.model.contexts()[51].live && b.model.contexts()[52].live, "no other context ends");
  }

  std::printf("nearfar_ending: MDP above the near-far value, a stronger one 193 behind\n");
  {
    Bench b = mdp_bench(0x100, 16015, 4000000000u);
    const EndingRecord* e = ending_of(b.model, 50);
    check(e && e->ending == Ending::kMdp, "ends in MDP");
    check(b.model.counters(6).mdps == 1 && b.model.reports.size() == 1 && carrier_tomb(b.model, 6),
          "MDP counted, reported and tombstoned");
  }

  std::printf("nearfar_ending: NEARFAR 0\n");
  {
    Bench b = mdp_bench(0, 4000000000u, 4000000000u);
    const EndingRecord* e = ending_of(b.model, 50);
    check(e && e->ending == Ending::kMdp && b.model.reports.size() == 1, "ends in MDP");
    check(b.model.contexts()[51].live, "the strong one stays");
  }

  std::printf("nearfar_ending: floating-point levels\n");
  check(!nearfar_turns_ending(1000.0, 16000.0, 0x100), "equal to the near-far value");
  check(nearfar_turns_ending(999.99, 16000.0, 0x100), "below it");
  check(!nearfar_turns_ending(0.5, 1e12, 0), "NEARFAR 0");
}

void test_running_rule() {
  std::printf("running_rule: word rules at w = R\n");
  const RuleWords words = rule_words(1000, true);
  const WordStats& hit = words.hit;
  const WordStats& miss = words.miss;
  const WordStats& cuw = words.cuw;

  // Run words 1 to R-1 on a pass and give the last word
  auto last_word = [&](const WordStats& s, Context& c) {
    c.live = true;
    c.r = 4;
    c.nmd = 3;
    for (int w = 1; w < c.r; ++w) apply_word_rules(c, w, hit, 300, 300, 300, 0x40, 0x100);
    return apply_word_rules(c, c.r, s, 300, 300, 300, 0x40, 0x100);
  };

  Context run;
  WordDecision d = last_word(hit, run);
  check(d.ended && d.ending == Ending::kReject && d.reason == Reason::kRunning && !d.passed,
        "Cpre pass without CUW at w = R ends as a running reject");
  check(run.pw == 4 && run.md == 0 && run.acc_ontime == 2700 && run.acc_re == 2400,
        "PW, MD and the accumulators left as after word R-1");
  check(run.cpre_level == 900 && run.live_cpre == 900 && run.near_cpre == 56,
        "Cpre level left as after word R-1");

  Context mdp;
  d = last_word(miss, mdp);
  check(d.ended && d.ending == Ending::kMdp && d.reason == Reason::kNone, "Cpre fail ends in MDP");
  Context edge;
  WordStats at = miss;
  at.t_ontime = 300;
  d = last_word(at, edge);
  check(d.ended && d.ending == Ending::kMdp, "Cpre equal to Th_ver ends in MDP");

  Context between;
  between.live = true;
  between.r = 4;
  between.nmd = 3;
  for (int w = 1; w < between.r; ++w) {
    apply_word_rules(between, w, hit, 300, 300, 1000, 0x40, 0x100);
  }
  d = apply_word_rules(between, between.r, hit, 300, 300, 1000, 0x40, 0x100);
  check(d.ended && d.ending == Ending::kMdp, "Cpre above Th_ver and below Th_Cpre ends in MDP");

  Context pti;
  d = last_word(cuw, pti);
  check(d.ended && d.ending == Ending::kPti && pti.acc_ontime == 3700 && pti.cuw_level == 1000,
        "PTI at w = R stays PTI with the CUW values");
  Context under;
  WordStats below = cuw;
  below.u_ontime = 900;
  d = last_word(below, under);
  check(d.ended && d.reason == Reason::kRunning, "CUW equal to the word's Cpre is a running reject");

  // Last word on noise with Th_ver and Th_Cpre a sixteenth of the noise, a neighbour whose
  // near-far value would turn an MDP, one below the context's own near-far value and a weak one
  // of another signature beside it. A strong context far from them, loaded before the first job,
  // raises Th_search well above the noise, so the search releases nothing although Th_Cpre is
  // low. Its R of 16 keeps it past the timeout.
  std::printf("running_rule: block model, last word passes Th_Cpre, NEARFAR 0x100\n");
  auto bench = [](uint8_t xi) {
    Bench b(97, 6, 8, 7, [xi](CarrierConfig& c) {
      c.nearfar = 0x100;
      c.xi_cpre = xi;
      c.xi_ver = xi;
      c.xi_cuw = 0xff;
    });
    Context strong = parked(b, 5, 1600, 1, 4000000000u);
    strong.r = 16;
    b.model.load_context(54, strong);
    b.feed(2 * 1024 * 12);
    b.model.load_context(50, last_word_soon(b, 1, 1000, 1000));
    b.model.load_context(51, parked(b, 2, 1192, 1, 16016));
    b.model.load_context(52, parked(b, 3, 900, 1, 61));
    Context weak = parked(b, 4, 1001, 1, 1000);
    weak.last_cpre = 5;
    weak.side_cpre = 1;
    b.model.load_context(53, weak);
    return b;
  };
  {
    Bench b = bench(0x01);
    const uint32_t rejects = b.model.counters(6).rejects;
    const size_t endings = b.model.endings.size();
    b.feed(2 * 100);
    b.print();
    const WordRecord* w = word_of(b.model, 50);
    const EndingRecord* e = ending_of(b.model, 50);
    size_t released = 0;
    for (const JobRecord& j : b.model.jobs) released += j.peaks.released.size();
    if (!b.model.jobs.empty()) {
      const JobRecord& j = b.model.jobs.back();
      std::printf("  jobs %zu, released %zu, last Th_Cpre %u Th_search %u\n", b.model.jobs.size(),
                  released, j.th_cpre, j.th_search);
    }
    if (w) {
      std::printf("  word %d: Cpre %u Th_ver %u Th_Cpre %u\n", w->word, w->stats.cpre(), w->th_ver,
                  w->th_cpre);
    }
    check(!b.model.jobs.empty() && released == 0, "the search releases nothing");
    check(endings == 0 && b.model.endings.size() == 1, "no context but 50 ends");
    check(w && w->word == 8 && w->stats.cpre() > w->th_cpre && !w->decision.passed,
          "the last word passes Th_Cpre and is not counted as a pass");
    check(e && e->ending == Ending::kReject && e->reason == Reason::kRunning,
          "running reject, not turned near-far");
    check(b.model.counters(6).rejects == rejects + 1 && b.model.counters(6).mdps == 0 &&
              b.model.counters(6).detects == 0,
          "counted in REJECTS");
    check(b.model.reports.empty() && !carrier_tomb(b.model, 6), "no report, no tombstone");
    check(b.model.contexts()[51].live && b.model.contexts()[52].live &&
              b.model.contexts()[53].live && b.model.contexts()[54].live,
          "no convergence or near-far check after it");
  }
  {
    Bench b = bench(0xff);
    b.feed(2 * 100);
    b.print();
    const EndingRecord* e = ending_of(b.model, 50);
    check(e && e->ending == Ending::kReject && e->reason == Reason::kNearFar,
          "with Cpre failing, the MDP ending is compared and turned near-far");
  }

  // A context at a preamble's cell, created from slot 1 while the preamble starts in slot 3.
  // N_MD 3 = R - 1 keeps it past the missed word of slot 2, and its last word (slot 5) falls in
  // the preamble.
  std::printf("running_rule: context created before a preamble at its cell, R 4, N_MD 3\n");
  Bench b(98, 5, 4, 3);
  const int h = 80;
  b.preamble(6, 3, h, -8.0, true, 4);
  const uint64_t slot1 = 40 + 1024;
  b.feed(2 * (slot1 + 1024 + 200));
  Context x = context_at(5, 6, uint32_t((2 * slot1 + h) % 2048), 0, 1, 0);
  x.h = h;
  x.slot = 1;
  x.r = 4;
  x.nmd = 3;
  x.start_chip = slot1;
  x.created_chip = b.model.chips(5);
  set_cpre_level(x, 1, 0);
  b.model.load_context(0, x);
  b.feed(2 * 1024 * 8);
  b.print();
  for (const WordRecord& w : b.model.words) {
    std::printf("  ctx %d word %d: Cpre %u CUW %u th %u/%u ended %d reason %d\n", w.ctx, w.word,
                w.stats.cpre(), w.stats.cuw(), w.th_ver, w.th_cuw, w.decision.ended,
                int(w.decision.reason));
  }
  const EndingRecord* first = ending_of(b.model, 0);
  check(first && first->reason == Reason::kRunning && first->context.md == 1 &&
            first->context.words_done == 4,
        "the early context ends as a running reject at word 4");
  check(b.model.reports.size() == 1, "exactly one report");
  for (const ReportRecord& r : b.model.reports) {
    std::printf("  report: sig %d slot %u ending %d PW %d MD %d\n", r.fields.sig, r.fields.slot,
                int(r.fields.ending), r.fields.pw, r.fields.md);
    check(r.fields.sig == 6 && r.fields.ending == Ending::kPti && r.fields.slot >= 3 &&
              r.fields.slot <= 7,
          "PTI with its slot inside the preamble");
  }
}

void test_search_race() {
  std::printf("search_race: a context loaded 5 chips before a job starts, NEARFAR 0x800\n");
  Bench b(87, 4, 4, 1, [](CarrierConfig& c) {
    c.nearfar = 0x800;
    c.xi_cpre = 0x30;
  });

  // Slot 3 starts at chip 40 + 3 * 1024, and its job once N_W + 96 chips more are in
  const uint64_t begin = 40 + 3 * 1024 + 1024 + 96;
  b.feed(2 * (begin - 5));
  b.model.load_context(60, parked(b, 7, 500, 1, 2000000000u));
  b.feed(2 * 1024 * 2);
  const JobRecord* near = nullptr;
  const JobRecord* later = nullptr;
  for (const JobRecord& j : b.model.jobs) {
    std::printf("  job slot %u: begin %llu Lmax %u Th_search %u released %zu race 0x%x moves %u\n",
                j.slot, (unsigned long long)j.begin_chip, j.lmax, j.th_search,
                j.peaks.released.size(), j.race, j.search_moves);
    if (j.slot == 3) near = &j;
    if (j.slot == 4) later = &j;
  }
  check(near && near->begin_chip == begin && near->lmax == 2000000000u,
        "the job counts the context loaded before it starts");
  check(near && (near->race & kRaceSearch) && near->search_moves > 0,
        "flagged, the level before the load releases candidates");
  check(later && !(later->race & kRaceSearch), "the next job is not flagged");

  std::printf("search_race: a frame tick that drops a job 5 chips before another starts\n");
  Bench t(88, 4, 4, 1, [](CarrierConfig& c) {
    c.nearfar = 0xfff;
    c.xi_cpre = 0x30;
  });

  // Slot 4's job starts at chip 40 + 5 * 1024 + 96, while slot 5 is in progress
  const uint64_t start4 = 40 + 5 * 1024 + 96;
  t.feed(2 * (start4 - 5));
  t.model.frame_tick();
  t.feed(2 * 1024);
  const JobRecord* four = nullptr;
  for (const JobRecord& j : t.model.jobs) {
    if (j.slot == 4) four = &j;
  }
  check(t.model.counters(4).dropped_hyps == 192, "slot 5 dropped");
  check(four && four->tprev == 0, "slot 4 starts after the drop, Tprev 0");
  if (four) {
    std::printf("  slot 4: Tprev %u Th_search %u released %zu race 0x%x\n", four->tprev,
                four->th_search, four->peaks.released.size(), four->race);
    check((four->race & kRaceSearch) != 0, "flagged, Tprev of slot 3 could still be in force");
  }
}

// Two branches of one beam, values v at half-chip positions. A preamble word of signature sig
// starts at half-chip first + h0 in both; each branch has its own complex gain and noise.
struct Branches {
  std::vector<Cint> primary;
  std::vector<Cint> secondary;
  std::vector<Cdouble> primary_raw;
  std::vector<Cdouble> secondary_raw;
};

Branches make_branches(const Codes& codes, int nw, int sig, int h0, int words, bool cuw,
                       Cdouble gain_primary, Cdouble gain_secondary, double noise_rms,
                       double cycles_per_chip, uint32_t seed) {
  const size_t size = size_t(2 * nw * (words + (cuw ? 1 : 0)) + 400);
  Branches b;
  b.primary_raw.assign(size, Cdouble());
  b.secondary_raw.assign(size, Cdouble());
  std::mt19937 rng(seed);
  std::normal_distribution<double> normal(0.0, noise_rms);
  for (size_t i = 0; i < size; ++i) {
    b.primary_raw[i] = Cdouble(normal(rng), normal(rng));
    b.secondary_raw[i] = Cdouble(normal(rng), normal(rng));
  }
  for (int w = 0; w < words + (cuw ? 1 : 0); ++w) {
    for (int n = 0; n < nw; ++n) {
      Cdouble chip = double(codes.gold[n] * walsh(sig, n & 15));
      if (w == words) chip *= std::polar(1.0, kPi / 2 * codes.cover[n]);
      for (int half = 0; half < 2; ++half) {
        const size_t i = size_t(2 * (w * nw + n) + h0 + half);
        const Cdouble turn = std::polar(1.0, 2 * kPi * cycles_per_chip * (i / 2.0));
        b.primary_raw[i] += gain_primary * chip * turn;
        b.secondary_raw[i] += gain_secondary * chip * turn;
      }
    }
  }

  // Quantize to the odd levels -15 to 15
  auto level = [](double x) {
    const int u = std::min(7, std::max(-8, int(std::floor(x / 2.0))));
    return int64_t(2 * u + 1);
  };
  for (const std::vector<Cdouble>* raw : {&b.primary_raw, &b.secondary_raw}) {
    std::vector<Cint>& v = raw == &b.primary_raw ? b.primary : b.secondary;
    v.resize(size);
    for (size_t i = 0; i < size; ++i) v[i] = Cint{level((*raw)[i].real()), level((*raw)[i].imag())};
  }
  return b;
}

// Direct segment value of one signature, chip by chip, with the CUW cover when asked
Cint direct_segment(const std::vector<Cint>& r, size_t first, int x, int sig, int l, int m,
                    const Codes& codes, bool cuw) {
  Cint z;
  for (int n = l * m; n < (l + 1) * m; ++n) {
    const size_t i = size_t(int64_t(first) + 2 * n + x);
    int64_t re = (r[i].re + r[i + 1].re) / 2;
    int64_t im = (r[i].im + r[i + 1].im) / 2;
    if (cuw) {
      // Multiply by conj(j^k) one quarter turn at a time
      for (int k = 0; k < codes.cover[n]; ++k) {
        const int64_t t = re;
        re = im;
        im = -t;
      }
    }
    const int c = codes.gold[n] * walsh(sig, n & 15);
    z.re += c * re;
    z.im += c * im;
  }
  return z;
}

// Exponent and rounded mantissa of block floating point, from the rule as written
int direct_exponent(const std::vector<Cint>& z) {
  for (int e = 0;; ++e) {
    bool fits = true;
    for (const Cint& c : z) {
      for (int64_t part : {c.re, c.im}) {
        fits = fits && part >= -128 * (int64_t(1) << e) && part <= 127 * (int64_t(1) << e);
      }
    }
    if (fits) return e;
  }
}

int64_t direct_mantissa(int64_t c, int e) {
  const int64_t scale = int64_t(1) << e;
  const int64_t num = c + (e > 0 ? scale / 2 : 0);
  return num >= 0 ? num / scale : -((-num + scale - 1) / scale);
}

uint32_t direct_magnitude(int64_t re, int64_t im) {
  re = std::min<int64_t>(std::max<int64_t>(re, -(int64_t(1) << 31)), (int64_t(1) << 31) - 1);
  im = std::min<int64_t>(std::max<int64_t>(im, -(int64_t(1) << 31)), (int64_t(1) << 31) - 1);
  const uint64_t a = uint64_t(re < 0 ? -re : re);
  const uint64_t b = uint64_t(im < 0 ? -im : im);
  const uint64_t hi = std::max(a, b);
  const uint64_t lo = std::min(a, b);
  return uint32_t(std::min<uint64_t>(hi + lo / 4 + lo / 8, 0xffffffffull));
}

// Shifted products of one branch for the 16 signatures of one hypothesis, [l - 1][s]
std::vector<std::array<Cint, kNumSigs>> direct_search_products(const std::vector<Cint>& r,
                                                               size_t first, int h, int nw,
                                                               int m, const Codes& codes) {
  std::vector<std::array<Cint, kNumSigs>> out;
  std::vector<Cint> prev;
  int e_prev = 0;
  for (int l = 0; l < nw / m; ++l) {
    std::vector<Cint> z(kNumSigs);
    for (int s = 0; s < kNumSigs; ++s) {
      z[size_t(s)] = direct_segment(r, first, h, s, l, m, codes, false);
    }
    const int e = direct_exponent(z);
    std::vector<Cint> mant(kNumSigs);
    for (int s = 0; s < kNumSigs; ++s) {
      mant[size_t(s)] =
          Cint{direct_mantissa(z[size_t(s)].re, e), direct_mantissa(z[size_t(s)].im, e)};
    }
    if (l > 0) {
      std::array<Cint, kNumSigs> p{};
      for (int s = 0; s < kNumSigs; ++s) {
        const Cint& a = mant[size_t(s)];
        const Cint& c = prev[size_t(s)];
        p[size_t(s)].re = (a.re * c.re + a.im * c.im) * (int64_t(1) << (e + e_prev));
        p[size_t(s)].im = (a.im * c.re - a.re * c.im) * (int64_t(1) << (e + e_prev));
      }
      out.push_back(p);
    }
    prev = mant;
    e_prev = e;
  }
  return out;
}

// Shifted products of one branch's word, [l - 1][k] in the order of WordSums
std::vector<std::array<Cint, 6>> direct_word_products(const std::vector<Cint>& r, size_t first,
                                                      int h, int sig, int nw, int m,
                                                      const Codes& codes) {
  std::vector<std::array<Cint, 6>> out(size_t(nw / m - 1));
  for (int k = 0; k < 6; ++k) {
    const int x = h + (k % 3) - 1;
    Cint prev;
    int e_prev = 0;
    for (int l = 0; l < nw / m; ++l) {
      const Cint z = direct_segment(r, first, x, sig, l, m, codes, k >= 3);
      const int e = direct_exponent({z});
      const Cint a{direct_mantissa(z.re, e), direct_mantissa(z.im, e)};
      if (l > 0) {
        const int64_t scale = int64_t(1) << (e + e_prev);
        out[size_t(l - 1)][size_t(k)].re = (a.re * prev.re + a.im * prev.im) * scale;
        out[size_t(l - 1)][size_t(k)].im = (a.im * prev.re - a.re * prev.im) * scale;
      }
      prev = a;
      e_prev = e;
    }
  }
  return out;
}

// Statistics of a word from the direct products of its branches, the sums unclamped
WordStats direct_word_stats(
    std::initializer_list<const std::vector<std::array<Cint, 6>>*> branches) {
  std::array<int64_t, 6> re{};
  std::array<int64_t, 6> im{};
  for (const auto* branch : branches) {
    for (const auto& x : *branch) {
      for (int k = 0; k < 6; ++k) {
        re[size_t(k)] += x[size_t(k)].re;
        im[size_t(k)] += x[size_t(k)].im;
      }
    }
  }
  WordStats w;
  w.t_early = direct_magnitude(re[0], im[0]);
  w.t_ontime = direct_magnitude(re[1], im[1]);
  w.t_late = direct_magnitude(re[2], im[2]);
  w.u_early = direct_magnitude(re[3], im[3]);
  w.u_ontime = direct_magnitude(re[4], im[4]);
  w.u_late = direct_magnitude(re[5], im[5]);
  w.s_ontime = Cint{re[1], im[1]};
  w.su_ontime = Cint{re[4], im[4]};
  return w;
}

// Fields in which two words' statistics differ, each on-time sum counted as one field
int word_differences(const WordStats& a, const WordStats& c) {
  const uint32_t x[6] = {a.t_early, a.t_ontime, a.t_late, a.u_early, a.u_ontime, a.u_late};
  const uint32_t y[6] = {c.t_early, c.t_ontime, c.t_late, c.u_early, c.u_ontime, c.u_late};
  int n = 0;
  for (int k = 0; k < 6; ++k) n += x[k] != y[k] ? 1 : 0;
  n += (a.s_ontime.re != c.s_ontime.re || a.s_ontime.im != c.s_ontime.im) ? 1 : 0;
  n += (a.su_ontime.re != c.su_ontime.re || a.su_ontime.im != c.su_ontime.im) ? 1 : 0;
  return n;
}

// Exact complex DPDI sum of one branch and signature in floating point
Cdouble direct_float_sum(const std::vector<Cdouble>& r, int x, int sig, int nw, int m,
                         const Codes& codes, bool cuw) {
  Cdouble sum;
  Cdouble prev;
  for (int l = 0; l < nw / m; ++l) {
    Cdouble z;
    for (int n = l * m; n < (l + 1) * m; ++n) {
      Cdouble v = 0.5 * (r[size_t(2 * n + x)] + r[size_t(2 * n + x + 1)]);
      if (cuw) v *= std::polar(1.0, -kPi / 2 * codes.cover[n]);
      z += double(codes.gold[n] * walsh(sig, n & 15)) * v;
    }
    if (l > 0) sum += z * std::conj(prev);
    prev = z;
  }
  return sum;
}

void test_pair_search() {
  const Codes codes = make_codes(0x0a5a);
  const int nw = 1024;
  const int m = 128;
  const int h0 = 57;
  const int sig = 11;
  const Branches b = make_branches(codes, nw, sig, h0, 1, false, std::polar(2.0, 0.7),
                                   std::polar(1.5, -2.1), 2.5, 1.0e-4, 5);

  // Compare every statistic with direct sums of both branches' products
  std::printf("pair_search: fixed point against direct sums, N_W 1024, M 128, 192 x 16\n");
  const StatGrid grid = search_stats_pair(b.primary, 0, b.secondary, 0, nw, m, codes);
  int mismatches = 0;
  int64_t largest = 0;
  for (int h = 0; h < kNumHyps; ++h) {
    const auto p = direct_search_products(b.primary, 0, h, nw, m, codes);
    const auto s = direct_search_products(b.secondary, 0, h, nw, m, codes);
    for (int g = 0; g < kNumSigs; ++g) {
      int64_t re = 0;
      int64_t im = 0;
      for (const auto& x : p) {
        re += x[size_t(g)].re;
        im += x[size_t(g)].im;
      }
      for (const auto& x : s) {
        re += x[size_t(g)].re;
        im += x[size_t(g)].im;
      }
      largest = std::max({largest, int64_t(std::llabs(re)), int64_t(std::llabs(im))});
      if (grid[size_t(h)][size_t(g)] != direct_magnitude(re, im)) ++mismatches;
    }
  }
  std::printf("  mismatches %d, largest sum part %lld, T at the preamble %u\n", mismatches,
              (long long)largest, grid[size_t(h0)][size_t(sig)]);
  check(mismatches == 0, "every pair statistic equals the direct sum");
  check(largest < (int64_t(1) << 31), "no sum reaches the saturation");

  // The two branches add in phase, so the pair statistic is near the sum of the branches'
  std::printf("pair_search: combining, swap and a silent secondary\n");
  const StatGrid alone_p = search_stats(b.primary, 0, nw, m, codes);
  const StatGrid alone_s = search_stats(b.secondary, 0, nw, m, codes);
  const double both = double(alone_p[size_t(h0)][size_t(sig)]) + alone_s[size_t(h0)][size_t(sig)];
  std::printf("  primary %u, secondary %u, pair %u\n", alone_p[size_t(h0)][size_t(sig)],
              alone_s[size_t(h0)][size_t(sig)], grid[size_t(h0)][size_t(sig)]);
  check(std::fabs(grid[size_t(h0)][size_t(sig)] - both) < 0.05 * both,
        "pair statistic within 5 % of the branches' sum");
  check(search_stats_pair(b.secondary, 0, b.primary, 0, nw, m, codes) == grid,
        "the branches can be swapped below the saturation");
  std::vector<Cint> silent(b.secondary.size());
  for (size_t i = 0; i < silent.size(); ++i) silent[i] = (i & 1) ? Cint{-1, 1} : Cint{1, -1};
  check(search_stats_pair(b.primary, 0, silent, 0, nw, m, codes) == alone_p,
        "a secondary of pair value zero leaves the primary's statistics");
  check(search_stats_pair(silent, 0, b.secondary, 0, nw, m, codes) == alone_s,
        "a primary of pair value zero leaves the secondary's statistics");

  // Each branch reads its own window from its own first sample
  std::vector<Cint> shifted(b.secondary.size() + 6, Cint{1, 1});
  std::copy(b.secondary.begin(), b.secondary.end(), shifted.begin() + 6);
  check(search_stats_pair(b.primary, 0, shifted, 6, nw, m, codes) == grid,
        "the secondary's window starts at its own first sample");

  // Floating point against exact sums of both branches, and against fixed point
  std::printf("pair_search: floating point\n");
  const StatGridFloat fgrid = search_stats_pair_float(b.primary_raw, 0, b.secondary_raw, 0, nw,
                                                      m, codes);
  double worst = 0;
  for (int h : {0, h0 - 1, h0, h0 + 1, 100, 191}) {
    for (int g = 0; g < kNumSigs; ++g) {
      const double exact = std::abs(direct_float_sum(b.primary_raw, h, g, nw, m, codes, false) +
                                    direct_float_sum(b.secondary_raw, h, g, nw, m, codes, false));
      worst = std::max(worst, std::fabs(fgrid[size_t(h)][size_t(g)] - exact) / (1.0 + exact));
    }
  }
  std::printf("  worst relative difference %.2e\n", worst);
  check(worst < 1e-9, "float pair statistic is |S_primary + S_secondary|");
  int best_h = -1;
  int best_s = -1;
  double best = 0;
  for (int h = 0; h < kNumHyps; ++h) {
    for (int g = 0; g < kNumSigs; ++g) {
      if (fgrid[size_t(h)][size_t(g)] > best) {
        best = fgrid[size_t(h)][size_t(g)];
        best_h = h;
        best_s = g;
      }
    }
  }
  // The levels of make_branches keep the scale of the raw samples, so the fixed-point
  // statistic tracks the float one up to the requantization and block floating point
  const double ratio = double(grid[size_t(h0)][size_t(sig)]) / fgrid[size_t(h0)][size_t(sig)];
  std::printf("  float peak at h %d s %d, fixed over float %.3f\n", best_h, best_s, ratio);
  check(best_h == h0 && best_s == sig, "float peak at the preamble");
  check(ratio > 0.8 && ratio < 1.25, "fixed and float agree within the requantization loss");

  // Saturation order: every add of the primary and then every add of the secondary saturates
  std::printf("pair_search: saturation, primary's products first\n");
  const auto sp = direct_search_products(b.primary, 0, h0, nw, m, codes);
  const auto ss = direct_search_products(b.secondary, 0, h0, nw, m, codes);
  const int64_t top = (int64_t(1) << 31) - 1;
  const int64_t bottom = -(int64_t(1) << 31);
  bool order_ok = true;
  bool saturated = false;
  for (const Cint& start : {Cint{top - 1000, bottom + 1000}, Cint{bottom, top}, Cint{-top, top}}) {
    std::array<Cint, kNumSigs> sum{};
    sum.fill(start);
    search_sums_hyp(b.secondary, 0, h0, nw, m, codes, sum);
    for (int g = 0; g < kNumSigs; ++g) {
      int64_t re = start.re;
      int64_t im = start.im;
      for (const auto& x : ss) {
        const int64_t nre = std::min(top, std::max(bottom, re + x[size_t(g)].re));
        const int64_t nim = std::min(top, std::max(bottom, im + x[size_t(g)].im));
        saturated = saturated || nre != re + x[size_t(g)].re || nim != im + x[size_t(g)].im;
        re = nre;
        im = nim;
      }
      order_ok = order_ok && sum[size_t(g)].re == re && sum[size_t(g)].im == im;
    }
  }
  check(saturated, "the preset sums reach the saturation");
  check(order_ok, "the secondary's pass saturates at every add from the primary's sums");
  // Full-scale coherent branches give the largest sums a pair's job can reach
  std::printf("pair_search: full-scale sums of a pair stay below 2^31\n");
  for (int mc = 0; mc < 3; ++mc) {
    std::vector<Cint> full(size_t(2 * 4096 + 200));
    for (int n = 0; n < 4096; ++n) {
      const int c = codes.gold[n] * walsh(9, n & 15);
      full[size_t(2 * n)] = Cint{15 * c, -15 * c};
      full[size_t(2 * n + 1)] = Cint{15 * c, -15 * c};
    }
    std::array<Cint, kNumSigs> sum{};
    search_sums_hyp(full, 0, 0, 4096, 128 << mc, codes, sum);
    search_sums_hyp(full, 0, 0, 4096, 128 << mc, codes, sum);
    int64_t part = 0;
    for (const Cint& x : sum) {
      part = std::max({part, int64_t(std::llabs(x.re)), int64_t(std::llabs(x.im))});
    }
    std::printf("  M %d: largest sum part %lld of 2^31\n", 128 << mc, (long long)part);
    check(part < (int64_t(1) << 31), "pair sum below 2^31");
  }

  std::array<Cint, kNumSigs> staged{};
  search_sums_hyp(b.primary, 0, h0, nw, m, codes, staged);
  int64_t pre = 0;
  for (const auto& x : sp) pre += x[size_t(sig)].re;
  check(staged[size_t(sig)].re == pre, "the primary's pass alone");
}

void test_pair_word() {
  const Codes codes = make_codes(0x0a5a);
  const int nw = 1024;
  const int m = 128;
  const int h0 = 40;
  const int sig = 6;
  const Branches b = make_branches(codes, nw, sig, h0 + 1, 1, true, std::polar(2.0, 2.5),
                                   std::polar(1.0, 0.3), 2.5, -2.0e-4, 9);

  // Word and CUW of both branches against direct sums
  std::printf("pair_word: six statistics against direct sums, word and CUW\n");
  int mismatches = 0;
  for (int w = 0; w < 2; ++w) {
    const size_t first = size_t(1 + 2 * nw * w);
    for (int h : {h0 - 1, h0, h0 + 1, h0 + 30}) {
      for (int g : {sig, sig ^ 8}) {
        const WordStats ws = word_stats_pair(b.primary, first, b.secondary, first, h, g, nw, m,
                                             codes);
        const auto p = direct_word_products(b.primary, first, h, g, nw, m, codes);
        const auto s = direct_word_products(b.secondary, first, h, g, nw, m, codes);
        mismatches += word_differences(ws, direct_word_stats({&p, &s}));
      }
    }
  }
  std::printf("  mismatches %d\n", mismatches);
  check(mismatches == 0, "statistics and on-time sums equal the direct sums");

  // Combined statistics of the word and the CUW
  const WordStats word = word_stats_pair(b.primary, 1, b.secondary, 1, h0, sig, nw, m, codes);
  const WordStats cuw = word_stats_pair(b.primary, 1 + 2 * nw, b.secondary, 1 + 2 * nw, h0, sig,
                                        nw, m, codes);
  const WordStats word_p = word_stats(b.primary, 1, h0, sig, nw, m, codes);
  const WordStats word_s = word_stats(b.secondary, 1, h0, sig, nw, m, codes);
  const WordStats cuw_p = word_stats(b.primary, 1 + 2 * nw, h0, sig, nw, m, codes);
  const WordStats cuw_s = word_stats(b.secondary, 1 + 2 * nw, h0, sig, nw, m, codes);
  std::printf("  word T_O %u (%u + %u), CUW U_O %u (%u + %u)\n", word.t_ontime, word_p.t_ontime,
              word_s.t_ontime, cuw.u_ontime, cuw_p.u_ontime, cuw_s.u_ontime);
  const double word_both = double(word_p.t_ontime) + word_s.t_ontime;
  const double cuw_both = double(cuw_p.u_ontime) + cuw_s.u_ontime;
  check(std::fabs(word.t_ontime - word_both) < 0.05 * word_both, "word branches add in phase");
  check(std::fabs(cuw.u_ontime - cuw_both) < 0.05 * cuw_both, "CUW branches add in phase");
  check(word.cpre() > 8 * word.cuw() && cuw.cuw() > 8 * cuw.cpre(), "codes still separate");

  // A single branch through WordSums gives the single-carrier word. That word is built from the
  // same products, so it is also checked against the direct sums.
  std::printf("pair_word: one branch through the pair's sums is the single-carrier word\n");
  bool same = true;
  bool direct = true;
  for (int h : {h0 - 1, h0, h0 + 1, 3, 150}) {
    for (size_t first : {size_t(1), size_t(1 + 2 * nw)}) {
      WordSums one;
      for (const SegmentProducts& p : word_products(b.primary, first, h, sig, nw, m, codes)) {
        one.add(p);
      }
      const WordStats c = word_stats(b.primary, first, h, sig, nw, m, codes);
      const auto p = direct_word_products(b.primary, first, h, sig, nw, m, codes);
      same = same && word_differences(one.stats(), c) == 0;
      direct = direct && word_differences(c, direct_word_stats({&p})) == 0;
    }
  }
  check(same, "single word unchanged");
  check(direct, "single word equals the direct sums");

  // Floating point adds the two branches' exact sums
  std::printf("pair_word: floating point\n");
  const WordStatsFloat fw =
      word_stats_pair_float(b.primary_raw, 1, b.secondary_raw, 1, h0, sig, nw, m, codes);
  const Cdouble exact = direct_float_sum(b.primary_raw, 1 + h0, sig, nw, m, codes, false) +
                        direct_float_sum(b.secondary_raw, 1 + h0, sig, nw, m, codes, false);
  const Cdouble exact_late = direct_float_sum(b.primary_raw, 2 + h0, sig, nw, m, codes, false) +
                             direct_float_sum(b.secondary_raw, 2 + h0, sig, nw, m, codes, false);
  std::vector<Cdouble> raw_p(b.primary_raw.begin() + 2 * nw, b.primary_raw.end());
  std::vector<Cdouble> raw_s(b.secondary_raw.begin() + 2 * nw, b.secondary_raw.end());
  const Cdouble exact_cuw = direct_float_sum(raw_p, 1 + h0, sig, nw, m, codes, true) +
                            direct_float_sum(raw_s, 1 + h0, sig, nw, m, codes, true);
  const WordStatsFloat fc = word_stats_pair_float(b.primary_raw, 1 + 2 * nw, b.secondary_raw,
                                                  1 + 2 * nw, h0, sig, nw, m, codes);
  check(std::abs(fw.s_ontime - exact) < 1e-9 * std::abs(exact), "float on-time sum");
  check(std::fabs(fw.t_ontime - std::abs(exact)) < 1e-9 * std::abs(exact) &&
            std::fabs(fw.t_late - std::abs(exact_late)) < 1e-9 * std::abs(exact_late),
        "float on-time and late statistics");
  check(std::fabs(fc.u_ontime - std::abs(exact_cuw)) < 1e-9 * std::abs(exact_cuw),
        "float CUW statistic");
  const double ratio = double(word.t_ontime) / fw.t_ontime;
  std::printf("  fixed over float %.3f\n", ratio);
  check(ratio > 0.8 && ratio < 1.25, "fixed and float agree within the requantization loss");

  // Full-scale coherent branches give the largest sums the words can reach
  std::printf("pair_word: full-scale sums of a pair stay below 2^31\n");
  for (int mc = 0; mc < 3; ++mc) {
    const int mm = 128 << mc;
    std::vector<Cint> full(size_t(2 * 4096 + 8));
    for (int n = 0; n < 4096; ++n) {
      const int c = codes.gold[n] * walsh(0, n & 15);
      full[size_t(2 * n + 1)] = Cint{15 * c, 15 * c};
      full[size_t(2 * n + 2)] = Cint{15 * c, 15 * c};
    }
    WordSums sums;
    for (int branch = 0; branch < 2; ++branch) {
      for (const SegmentProducts& p : word_products(full, 1, 0, 0, 4096, mm, codes)) sums.add(p);
    }
    const int64_t part =
        std::max(int64_t(std::llabs(sums.sum[1].re)), int64_t(std::llabs(sums.sum[1].im)));
    std::printf("  M %d: on-time sum part %lld of 2^31\n", mm, (long long)part);
    check(part < (int64_t(1) << 31), "pair sum below 2^31");
  }
}

// Permutations of order, from the given one on, whose sums differ from the reference, and in
// orders the permutations taken
int differing_orders(std::vector<int> order, const WordStats& reference, int& orders,
                     const std::function<void(WordSums&, const std::vector<int>&)>& add) {
  orders = 0;
  int differ = 0;
  do {
    WordSums sums;
    add(sums, order);
    differ += word_differences(sums.stats(), reference) == 0 ? 0 : 1;
    ++orders;
  } while (std::next_permutation(order.begin(), order.end()));
  return differ;
}

void test_pair_order() {
  const Codes codes = make_codes(0x0a5a);
  const Branches b = make_branches(codes, 1024, 3, 21, 1, false, std::polar(2.0, 1.0),
                                   std::polar(2.0, -1.0), 2.5, 3.0e-4, 13);

  // Every order of the six segment ends of a two-branch word at L 4
  std::printf("pair_order: all 720 orders of the segment ends, N_W 1024, M 256\n");
  std::vector<SegmentProducts> ends = word_products(b.primary, 1, 20, 3, 1024, 256, codes);
  for (const SegmentProducts& p : word_products(b.secondary, 1, 20, 3, 1024, 256, codes)) {
    ends.push_back(p);
  }
  check(ends.size() == 6, "three segment ends a branch");
  const WordStats reference = word_stats_pair(b.primary, 1, b.secondary, 1, 20, 3, 1024, 256,
                                              codes);
  int orders = 0;
  int differ = differing_orders({0, 1, 2, 3, 4, 5}, reference, orders,
                                [&](WordSums& sums, const std::vector<int>& order) {
                                  for (int i : order) sums.add(ends[size_t(i)]);
                                });
  std::printf("  %d orders, %d differ\n", orders, differ);
  check(orders == 720 && differ == 0, "one statistic for every order");

  // Every interleaving of two branches of seven segment ends each at L 8
  std::printf("pair_order: all 3,432 interleavings at N_W 1024, M 128\n");
  const auto p = word_products(b.primary, 1, 20, 3, 1024, 128, codes);
  const auto s = word_products(b.secondary, 1, 20, 3, 1024, 128, codes);
  const WordStats ref128 = word_stats_pair(b.primary, 1, b.secondary, 1, 20, 3, 1024, 128, codes);
  differ = differing_orders({0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1}, ref128, orders,
                            [&](WordSums& sums, const std::vector<int>& pick) {
                              size_t ip = 0;
                              size_t is = 0;
                              for (int k : pick) sums.add(k ? s[is++] : p[ip++]);
                            });
  std::printf("  %d interleavings, %d differ\n", orders, differ);
  check(orders == 3432 && differ == 0, "one statistic for every interleaving");

  // The bound of the algorithm specification, 4 (L-1) (15 M + M/16)^2, at every N_W and M
  std::printf("pair_order: bound of a paired word's sums at every N_W and M\n");
  int64_t most = 0;
  for (int nwc = 0; nwc < 3; ++nwc) {
    for (int mc = 0; mc < 3; ++mc) {
      const int64_t mm = 128 << mc;
      const int64_t segments = (1024 << nwc) / mm;
      const int64_t reach = 15 * mm + mm / 16;
      most = std::max(most, 4 * (segments - 1) * reach * reach);
    }
  }
  std::printf("  largest bound %lld, clamp %lld\n", (long long)most,
              (long long)((int64_t(1) << 31) - 1));
  check(most == 1665298432 && most < (int64_t(1) << 31) - 1, "no paired sum reaches the clamp");

  // Products that no word can give show the saturating add of the DPDI rule in each order
  std::printf("pair_order: saturating adds on products past the bound\n");
  const int64_t big = 1500000000;
  std::vector<SegmentProducts> large(3);
  for (int k = 0; k < kWordSums; ++k) {
    large[0][size_t(k)] = Cint{big, -big};
    large[1][size_t(k)] = Cint{big, -big};
    large[2][size_t(k)] = Cint{-big, big + 7 * k};
  }
  std::vector<int> three = {0, 1, 2};
  bool stepwise = true;
  std::set<int64_t> results;
  do {
    WordSums sums;
    int64_t re = 0;
    int64_t im = 0;
    for (int i : three) {
      sums.add(large[size_t(i)]);
      re = std::min(std::max(re + large[size_t(i)][2].re, -(int64_t(1) << 31)),
                    (int64_t(1) << 31) - 1);
      im = std::min(std::max(im + large[size_t(i)][2].im, -(int64_t(1) << 31)),
                    (int64_t(1) << 31) - 1);
    }
    stepwise = stepwise && sums.sum[2].re == re && sums.sum[2].im == im &&
               sums.stats().t_late == direct_magnitude(re, im);
    results.insert(re);
  } while (std::next_permutation(three.begin(), three.end()));
  check(stepwise, "every add saturates as the DPDI rule");
  check(results.size() > 1, "past the bound the order would matter");
}

// Context of the weight tests, displaceable or not
Context weight_context(bool paired, bool can_displace) {
  Context x;
  x.live = true;
  x.paired = paired;
  x.words_done = 1;
  x.pw = can_displace ? 1 : 2;
  x.md = can_displace ? 1 : 0;
  return x;
}

void test_weight_alloc() {
  std::printf("weight_alloc: weights and free contexts\n");
  std::array<Context, kNumCtx> ctx{};
  check(live_weight(ctx) == 0, "no live context");
  Allocation a = choose_by_weight(ctx, true);
  check(a.ctx == 0 && a.displaced.empty(), "paired candidate takes context 0");
  for (int i = 0; i < 10; ++i) ctx[size_t(i)] = weight_context(i % 2 == 0, false);
  ctx[3].live = false;
  check(live_weight(ctx) == 5 * 2 + 4, "two per paired and one per single context");
  check(context_weight(ctx[0]) == 2 && context_weight(ctx[1]) == 1 && context_weight(ctx[3]) == 0,
        "context weights");
  a = choose_by_weight(ctx, false);
  check(a.ctx == 3 && a.displaced.empty(), "lowest-numbered free context");

  // Weight 63: a single candidate fits and a paired one does not
  std::printf("weight_alloc: weight 63 and 64 with free contexts\n");
  ctx = {};
  for (int i = 0; i < 31; ++i) ctx[size_t(i)] = weight_context(true, false);
  ctx[40] = weight_context(false, false);
  check(live_weight(ctx) == 63, "weight 63");
  a = choose_by_weight(ctx, false);
  check(a.ctx == 31 && a.displaced.empty(), "single candidate fits at 63");
  a = choose_by_weight(ctx, true);
  check(a.ctx < 0 && a.displaced.empty(), "paired candidate dropped at 63");

  // 32 paired contexts leave 32 rows free but no weight
  ctx = {};
  for (int i = 0; i < 32; ++i) ctx[size_t(2 * i)] = weight_context(true, false);
  check(live_weight(ctx) == 64, "weight 64 on 32 rows");
  check(choose_by_weight(ctx, false).ctx < 0 && choose_by_weight(ctx, true).ctx < 0,
        "no candidate fits beside 32 paired contexts");

  // Single contexts alone keep the single-carrier rule, checked on random tables
  std::printf("weight_alloc: single contexts alone, 2,000 random tables\n");
  std::mt19937 rng(77);
  int differ = 0;
  for (int trial = 0; trial < 2000; ++trial) {
    std::array<Context, kNumCtx> t{};
    const int live_share = int(rng() % 5);
    for (int i = 0; i < kNumCtx; ++i) {
      const unsigned draw = rng() % 8;
      if (live_share == 0 || draw < 6 + (live_share > 2 ? 2 : 0)) {
        t[size_t(i)] = weight_context(false, rng() % 9 == 0);
      }
    }
    // Expected from the rule: a free context, else the first displaceable one
    int expect = -1;
    bool expect_displace = false;
    for (int i = 0; i < kNumCtx && expect < 0; ++i) {
      if (!t[size_t(i)].live) expect = i;
    }
    for (int i = 0; i < kNumCtx && expect < 0; ++i) {
      if (t[size_t(i)].pw == 1 && t[size_t(i)].md >= 1) {
        expect = i;
        expect_displace = true;
      }
    }
    const Allocation got = choose_by_weight(t, false);
    const bool ok = got.ctx == expect &&
                    (expect_displace ? got.displaced == std::vector<int>{expect}
                                     : got.displaced.empty());
    differ += ok ? 0 : 1;
  }
  std::printf("  %d differ\n", differ);
  check(differ == 0, "single contexts follow the rule of free, then displaceable");
}

void test_weight_displace() {
  // Weight 64: rows 0 to 23 paired, rows 24 to 39 single, the rest free
  std::printf("weight_displace: weight 64, displaceable single and paired contexts\n");
  std::array<Context, kNumCtx> ctx{};
  for (int i = 0; i < 24; ++i) ctx[size_t(i)] = weight_context(true, false);
  for (int i = 24; i < 40; ++i) ctx[size_t(i)] = weight_context(false, false);
  ctx[5] = weight_context(true, true);
  ctx[25] = weight_context(false, true);
  ctx[30] = weight_context(false, true);
  check(live_weight(ctx) == 64, "weight 64 on 40 rows");

  Allocation a = choose_by_weight(ctx, false);
  check(a.ctx == 5 && a.displaced == std::vector<int>{5},
        "single candidate displaces paired context 5 and takes it");
  a = choose_by_weight(ctx, true);
  check(a.ctx == 5 && a.displaced == std::vector<int>{5},
        "paired candidate displaces paired context 5 and takes it");

  // Single displaceable contexts alone
  ctx[5] = weight_context(true, false);
  a = choose_by_weight(ctx, false);
  check(a.ctx == 25 && a.displaced == std::vector<int>{25}, "single candidate displaces 25");
  a = choose_by_weight(ctx, true);
  check(a.ctx == 25 && a.displaced == (std::vector<int>{25, 30}),
        "paired candidate displaces two single contexts");

  // One displaceable single context: a paired candidate cannot fit and displaces nothing
  ctx[30] = weight_context(false, false);
  a = choose_by_weight(ctx, true);
  check(a.ctx < 0 && a.displaced.empty(), "paired candidate dropped, nothing displaced");
  a = choose_by_weight(ctx, false);
  check(a.ctx == 25 && a.displaced == std::vector<int>{25}, "single candidate still fits");

  // A free row below the displaced one is taken first
  std::printf("weight_displace: the candidate takes the lowest free row\n");
  ctx = {};
  for (int i = 1; i < 33; ++i) ctx[size_t(i)] = weight_context(true, i == 20);
  check(live_weight(ctx) == 64, "weight 64, row 0 free");
  a = choose_by_weight(ctx, true);
  check(a.ctx == 0 && a.displaced == std::vector<int>{20}, "displaces 20, takes row 0");

  // No displaceable context at weight 64
  for (int i = 1; i < 33; ++i) ctx[size_t(i)] = weight_context(i % 2 == 0, false);
  for (int i = 33; i < 49; ++i) ctx[size_t(i)] = weight_context(false, false);
  check(live_weight(ctx) == 64, "weight 64 of mixed contexts");
  check(choose_by_weight(ctx, false).ctx < 0 && choose_by_weight(ctx, true).ctx < 0,
        "both candidates dropped");

  // Random tables: the weight never passes 64 and the displacements are the fewest in order
  std::printf("weight_displace: 5,000 random tables of mixed contexts\n");
  std::mt19937 rng(91);
  int faults = 0;
  for (int trial = 0; trial < 5000; ++trial) {
    std::array<Context, kNumCtx> t{};
    int weight = 0;
    const int target = 50 + int(rng() % 15);
    for (int i = 0; i < kNumCtx && weight < target; ++i) {
      if (rng() % 4 == 0) continue;
      const bool paired = rng() % 2 == 0 && weight + 2 <= 64;
      t[size_t(i)] = weight_context(paired, rng() % 6 == 0);
      weight += paired ? 2 : 1;
    }
    const bool paired = rng() % 2 == 0;
    const int need = paired ? 2 : 1;
    const Allocation got = choose_by_weight(t, paired);

    // Expected: the shortest run of displaceable contexts in row order that makes room
    std::vector<int> expect;
    int left = weight;
    bool fits = left + need <= 64;
    for (int i = 0; i < kNumCtx && !fits; ++i) {
      if (!(t[size_t(i)].pw == 1 && t[size_t(i)].md >= 1 && t[size_t(i)].live)) continue;
      expect.push_back(i);
      left -= t[size_t(i)].paired ? 2 : 1;
      fits = left + need <= 64;
    }
    if (!fits) {
      faults += (got.ctx < 0 && got.displaced.empty()) ? 0 : 1;
      continue;
    }
    faults += got.displaced == expect ? 0 : 1;
    int row = -1;
    for (int i = 0; i < kNumCtx && row < 0; ++i) {
      if (!t[size_t(i)].live || std::count(expect.begin(), expect.end(), i)) row = i;
    }
    faults += got.ctx == row ? 0 : 1;

    // Apply it and weigh the result
    for (int i : got.displaced) t[size_t(i)].live = false;
    if (got.ctx >= 0) t[size_t(got.ctx)] = weight_context(paired, false);
    faults += live_weight(t) <= kMaxWeight ? 0 : 1;
  }
  std::printf("  %d faults\n", faults);
  check(faults == 0, "allocation by weight on random tables");

  // The same case in the block model, carriers 0 and 1 paired and carrier 2 single
  std::printf("weight_displace: block model, a pair and a single carrier at weight 64\n");
  Model m;
  GlobalConfig g;
  g.enable = true;
  m.set_global(g);
  CarrierConfig single;
  single.enable = true;
  single.nmd = 7;
  single.agc_gain_init = 0x198;
  CarrierConfig pair = single;
  pair.pair = true;
  check(m.commit(0, pair) && m.commit(2, single), "pairing commit of 0 and commit of 2");

  // Let the pair restart at the primary's beat and the secondary's next one
  m.beat(0, Iq{});
  m.beat(1, Iq{});
  check(m.paired(0) && m.config(0).pair && !m.config(2).pair, "0 and 1 paired, 2 single");

  for (int i = 0; i < 24; ++i) {
    Context x = context_at(0, i % 16, uint32_t(40 * i), 2, 2, 1);
    x.paired = true;
    m.load_context(i, x);
  }
  for (int i = 24; i < 40; ++i) m.load_context(i, context_at(2, i % 16, uint32_t(40 * i), 2, 2, 1));
  Context x = context_at(0, 5, 200, 1, 1, 1);
  x.paired = true;
  m.load_context(5, x);
  m.load_context(25, context_at(2, 9, 1000, 1, 1, 1));
  m.load_context(30, context_at(2, 14, 1200, 2, 1, 2));
  check(live_weight(m.contexts()) == 64, "weight 64 with displaceable contexts 5, 25 and 30");

  // A single candidate displaces paired context 5, the lowest-numbered displaceable one
  JobRecord single_job;
  single_job.carrier = 2;
  single_job.peaks.released.push_back(candidate_at(2, 3, 70, 9000));
  m.release(2, single_job);
  check(m.endings.size() == 1 && m.endings[0].ctx == 5 && m.endings[0].carrier == 0 &&
            m.endings[0].reason == Reason::kDisplaced,
        "paired context 5 displaced");
  check(m.contexts()[5].live && m.contexts()[5].carrier == 2 && !m.contexts()[5].paired,
        "single candidate takes context 5");
  check(live_weight(m.contexts()) == 63, "weight 63");

  // Two paired candidates: the first displaces single 25, the second cannot fit beside 30
  JobRecord pair_job;
  pair_job.carrier = 0;
  pair_job.peaks.released.push_back(candidate_at(0, 7, 90, 8000));
  pair_job.peaks.released.push_back(candidate_at(0, 8, 120, 7000));
  m.release(0, pair_job);
  check(m.endings.size() == 2 && m.endings[1].ctx == 25 && m.endings[1].carrier == 2,
        "single context 25 displaced for the first paired candidate");
  check(m.contexts()[25].live && m.contexts()[25].carrier == 0 && m.contexts()[25].paired &&
            m.contexts()[25].sig == 7,
        "first paired candidate takes context 25");
  check(m.contexts()[30].live && m.contexts()[30].carrier == 2, "context 30 kept");
  check(m.counters(0).dropped_cands == 1, "second paired candidate dropped on the primary");

  // A further single candidate displaces 30
  JobRecord last_job;
  last_job.carrier = 2;
  last_job.peaks.released.push_back(candidate_at(2, 4, 150, 6000));
  m.release(2, last_job);
  check(m.endings.size() == 3 && m.endings[2].ctx == 30, "single context 30 displaced");
  check(m.counters(0).rejects == 1 && m.counters(2).rejects == 2 &&
            m.counters(1).rejects == 0 && m.counters(2).dropped_cands == 0,
        "REJECTS of each context's carrier");
  check(live_weight(m.contexts()) == 64 && m.reports.empty(), "weight 64, no report");
}

void test_pair_admission() {
  std::printf("pair_admission: eight pairs at the envelope\n");
  CarrierConfig env;
  env.enable = true;
  env.rate = 2;
  env.nw_code = 2;
  env.m_code = 1;
  const std::vector<CarrierConfig> singles(16, env);
  std::vector<CarrierConfig> pairs(16, env);
  for (int c = 0; c < 16; c += 2) {
    pairs[size_t(c)].pair = true;
    pairs[size_t(c + 1)].enable = false;
  }
  uint64_t block_singles = 0;
  uint64_t block_pairs = 0;
  const uint64_t load_singles = admission_load(singles, &block_singles);
  const uint64_t load_pairs = admission_load(pairs, &block_pairs);
  std::printf("  load %llu (16 carriers %llu), block %llu\n", (unsigned long long)load_pairs,
              (unsigned long long)load_singles, (unsigned long long)block_pairs);
  // Sixteen passes of 4,121 cycles every word period, at s = 2 + 16 - 12 = 6
  check(load_pairs == (uint64_t(16 * 4 * 4121) << 6), "eight pairs charge 16 carriers");
  check(load_pairs == load_singles && block_pairs == 0, "same load as 16 carriers");
  check(admission_check(pairs, 332), "eight pairs admitted");

  // The secondary's own configuration is not charged
  for (int c = 1; c < 16; c += 2) {
    pairs[size_t(c)] = env;
    pairs[size_t(c)].m_code = 0;
    pairs[size_t(c)].nw_code = 0;
  }
  check(admission_load(pairs) == load_pairs, "secondary configurations ignored");

  // Pairs at M 128: six (12 carriers) admitted, seven (14) refused, as single carriers
  std::printf("pair_admission: pairs at M 128\n");
  CarrierConfig m128 = env;
  m128.m_code = 0;
  std::vector<CarrierConfig> six(16);
  for (int c = 0; c < 12; c += 2) {
    six[size_t(c)] = m128;
    six[size_t(c)].pair = true;
  }
  std::vector<CarrierConfig> seven = six;
  seven[12] = m128;
  seven[12].pair = true;
  std::vector<CarrierConfig> thirteen = six;
  thirteen[12] = m128;
  check(admission_load(six) == (uint64_t(12 * 6 * 4121) << 6), "six pairs charge 12 carriers");
  check(admission_check(six, 332) && admission_check(thirteen, 332), "12 and 13 admitted");
  check(!admission_check(seven, 332), "seven pairs refused");

  // Blocking: a slow pair blocks a fast carrier for one pass pair
  std::printf("pair_admission: blocking of a pass pair\n");
  CarrierConfig fast = env;
  fast.nw_code = 0;                 // N_W 1024 at 5.12 Mcps, s = 8
  CarrierConfig slow = env;
  slow.rate = 0;                    // N_W 4096 at 1.28 Mcps
  std::vector<CarrierConfig> two = {fast, CarrierConfig(), slow, CarrierConfig()};
  uint64_t block = 0;
  admission_load(two, &block);
  check(block == (uint64_t(4121) << 8), "single slow carrier blocks one pass");
  two[2].pair = true;
  admission_load(two, &block);
  check(block == (uint64_t(2 * 4121) << 8), "slow pair blocks one pass pair");

  // With a slower carrier still, the middle pair's whole job is charged
  CarrierConfig middle = env;
  middle.rate = 1;                  // N_W 4096 at 2.56 Mcps
  middle.pair = true;
  std::vector<CarrierConfig> three = {fast, CarrierConfig(), middle, CarrierConfig(), slow};
  admission_load(three, &block);
  check(block == (uint64_t(4 * 2 * 4121 + 2 * 4121) << 8),
        "a pair's job of four pass pairs and a pass pair");

  std::printf("pair_admission: PAIR field\n");
  CarrierConfig paired = env;
  paired.pair = true;
  check(config_legal(paired, 0) && config_legal(paired, 14), "PAIR on an even carrier legal");
  check(!config_legal(paired, 1) && !config_legal(paired, 15), "PAIR on an odd carrier illegal");
  check(config_legal(env, 3), "odd carrier without PAIR legal");
  check((paired.cfg0() >> 16) == 1 && env.cfg0() == (paired.cfg0() & 0xffff), "PAIR in CFG0 [16]");
  check(CarrierConfig::from_regs(paired.cfg0(), 0x00503030, 0x1000).pair &&
            !CarrierConfig::from_regs(env.cfg0(), 0x00503030, 0x1000).pair,
        "PAIR read from CFG0");
  paired.enable = false;
  std::vector<CarrierConfig> off = {paired, env};
  check(admission_load(off) == 0, "a disabled pair charges nothing");
}

void test_pair_report() {
  std::printf("pair_report: pair flag in word 0\n");
  ReportFields f;
  f.seq = 0x0102;
  f.carrier = 6;
  f.sig = 9;
  f.ending = Ending::kPti;
  f.cpre = 1234;
  f.pos = 77;
  const auto single = pack_report(f);
  check(single[0] == (0x0102u | (6u << 16) | (9u << 20) | (1u << 24)), "single word 0 unchanged");
  f.pair = true;
  const auto paired = pack_report(f);
  check(paired[0] == (single[0] | (1u << 26)), "pair flag in word 0 [26]");
  for (int k = 1; k < 8; ++k) {
    check(paired[size_t(k)] == single[size_t(k)], "other words unchanged");
  }
  check(unpack_report(paired).pair && !unpack_report(single).pair, "flag round trip");
  check(unpack_report(paired).carrier == 6 && unpack_report(paired).ending == Ending::kPti,
        "fields beside the flag");

  Context x;
  x.live = true;
  x.carrier = 4;
  x.sig = 2;
  x.paired = true;
  x.cpre_level = 500;
  const ReportFields r = ending_report(x, Ending::kMdp, 10, 3);
  check(r.pair && r.carrier == 4, "report of a paired context carries the flag and the primary");
  x.paired = false;
  check(!ending_report(x, Ending::kMdp, 10, 3).pair, "single context report without the flag");
}

// Pair mode of the block model

// Carriers of one sample instant in beat order, so that a cause can fall before, between and
// after the two beats of the pair of carriers 2 and 3
constexpr int kInstantOrder[] = {0, 2, 1, 3, 4};
constexpr int kOrderBeats = 5;
constexpr int kPrimaryPos = 1;
constexpr int kPrimary = 2;
constexpr int kSecondary = 3;

uint64_t mix_bits(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ull;
  return x ^ (x >> 33);
}

// Sample of instant n whose levels carry n mod 256 at gain 0x2000 (t = x)
Iq instant_sample(uint64_t n) {
  return Iq{int16_t(int(n & 15) - 8), int16_t(int((n >> 4) & 15) - 8)};
}

// Instants mod 256 of the even and the odd sample of a 16-bit ring chip
uint64_t even_instant(uint16_t chip) { return ((chip & 15) ^ 8) | ((((chip >> 4) & 15) ^ 8) << 4); }
uint64_t odd_instant(uint16_t chip) { return even_instant(uint16_t(chip >> 8)); }

CarrierConfig pair_config(bool enable, uint16_t offset, bool pair = true) {
  CarrierConfig c;
  c.enable = enable;
  c.rate = 2;
  c.nw_code = 0;
  c.m_code = 1;
  c.r = 4;
  c.nmd = 1;
  c.agc_freeze = true;
  c.agc_gain_init = 0x2000;
  c.window_offset = offset;
  c.pair = pair;
  return c;
}

// Beats of carriers 0 to 4 instant by instant, carriers 0, 1 and 4 never enabled
struct PairBench {
  Model model;
  GlobalConfig glb;
  uint64_t instant = 0;
  int pos = 0;
  std::function<Iq(int, uint64_t)> sample = [](int, uint64_t n) { return instant_sample(n); };

  explicit PairBench(bool enable) {
    glb.enable = enable;
    model.set_global(glb);
    model.keep_ring_writes = true;
  }

  void step() {
    const int c = kInstantOrder[pos];
    model.beat(c, sample(c, instant));
    if (++pos == kOrderBeats) {
      pos = 0;
      ++instant;
    }
  }

  // Run up to position p of instant n, before that beat
  void to(uint64_t n, int p) {
    while (instant < n || (instant == n && pos < p)) step();
  }

  void enable(bool on) {
    glb.enable = on;
    model.set_global(glb);
  }

  void gold(uint16_t code) {
    glb.gold_code = code;
    model.set_global(glb);
  }

  // Instant of the restart beat of a cause at position p of instant n that waits for a beat
  static uint64_t restart_instant(uint64_t n, int p) { return p <= kPrimaryPos ? n : n + 1; }
};

// Expect the latest restart of both carriers after the beats of instant r, each run starting
// with the samples of instant r + 1, and one new restart record a carrier since the marks
void check_aligned(const PairBench& b, uint64_t r, size_t primary_mark, size_t secondary_mark,
                   const std::string& what) {
  const auto& rp = b.model.restarts[kPrimary];
  const auto& rs = b.model.restarts[kSecondary];
  bool ok = rp.size() == primary_mark + 1 && rs.size() == secondary_mark + 1 &&
            rp.back().beat == r + 1 && rs.back().beat == r + 1;
  for (int c : {kPrimary, kSecondary}) {
    const RingWrite* first = nullptr;
    for (const RingWrite& w : b.model.ring_writes[c]) {
      if (w.chip == 0) first = &w;
    }
    ok = ok && first && even_instant(first->data[0]) == ((r + 1) & 255) &&
         odd_instant(first->data[0]) == ((r + 2) & 255);
  }
  ok = ok && b.model.pair_order(kPrimary / 2) == 0 && !b.model.pair_order_error();
  if (!ok) {
    std::printf("  %s: restarts %zu/%zu at beats %llu/%llu, expected after instant %llu\n",
                what.c_str(), rp.size() - primary_mark, rs.size() - secondary_mark,
                (unsigned long long)(rp.empty() ? 0 : rp.back().beat),
                (unsigned long long)(rs.empty() ? 0 : rs.back().beat), (unsigned long long)r);
  }
  check(ok, what.c_str());
}

void clear_rings(PairBench& b) {
  b.model.ring_writes[kPrimary].clear();
  b.model.ring_writes[kSecondary].clear();
}

// A running pair whose restart took the beats of instant r, from CTRL.ENABLE set at instant 4
PairBench running_pair(uint16_t offset, uint64_t& r) {
  PairBench b(false);
  b.model.commit(kPrimary, pair_config(true, offset));
  b.to(4, 0);
  b.enable(true);
  r = 4;
  b.to(8, 0);
  return b;
}

void test_pair_restart_align() {
  std::printf("pair_restart_align: CTRL.ENABLE set at each position of an instant\n");
  for (int p = 0; p < kOrderBeats; ++p) {
    PairBench b(false);
    check(b.model.commit(kPrimary, pair_config(true, 40)), "pairing commit with CTRL.ENABLE clear");
    check(b.model.paired(kPrimary) && b.model.paired(kSecondary),
          "both carriers in the pair at once with CTRL.ENABLE clear");
    b.to(10, p);
    const size_t mp = b.model.restarts[kPrimary].size();
    const size_t ms = b.model.restarts[kSecondary].size();
    b.enable(true);
    b.to(14, 0);
    check_aligned(b, PairBench::restart_instant(10, p), mp, ms,
                  "CTRL.ENABLE at position " + std::to_string(p));
  }

  std::printf("pair_restart_align: GOLD_CODE written at each position of an instant\n");
  for (int p = 0; p < kOrderBeats; ++p) {
    uint64_t r = 0;
    PairBench b = running_pair(40, r);
    b.to(30, p);
    clear_rings(b);
    const size_t mp = b.model.restarts[kPrimary].size();
    const size_t ms = b.model.restarts[kSecondary].size();
    b.gold(0x0123);
    b.to(34, 0);
    check_aligned(b, PairBench::restart_instant(30, p), mp, ms,
                  "GOLD_CODE at position " + std::to_string(p));
  }

  std::printf("pair_restart_align: commit of a disabled pair at each position\n");
  for (int p = 0; p < kOrderBeats; ++p) {
    PairBench b(false);
    b.model.commit(kPrimary, pair_config(false, 40));
    b.enable(true);
    b.to(20, p);
    const size_t mp = b.model.restarts[kPrimary].size();
    const size_t ms = b.model.restarts[kSecondary].size();
    check(b.model.commit(kPrimary, pair_config(true, 40)), "commit of the disabled pair");
    check(b.model.pending(kPrimary), "pending until its restart beat");
    b.to(24, 0);
    check(!b.model.pending(kPrimary), "taken at the restart beat");
    check_aligned(b, PairBench::restart_instant(20, p), mp, ms,
                  "disabled pair's commit at position " + std::to_string(p));
  }

  std::printf("pair_restart_align: pairing commit of a disabled primary beside a running "
              "single secondary\n");
  for (int p = 0; p < kOrderBeats; ++p) {
    PairBench b(true);
    check(b.model.commit(kSecondary, pair_config(true, 40, false)), "single secondary commit");
    b.to(20, p);
    const size_t mp = b.model.restarts[kPrimary].size();
    const size_t ms = b.model.restarts[kSecondary].size();
    check(b.model.commit(kPrimary, pair_config(true, 40)), "pairing commit");
    b.to(24, 0);
    check_aligned(b, PairBench::restart_instant(20, p), mp, ms,
                  "disabled primary pairing at position " + std::to_string(p));
  }

  // A commit of a running pair takes effect at the beat that completes the chip before the
  // primary's slot start. The run began at instant r + 1, so chip 39 (slot 0 at WINDOW_OFFSET
  // 40) completes at instant r + 80 and chip 1063 at instant r + 2128.
  std::printf("pair_restart_align: commit of a running pair around its slot boundary\n");
  for (uint64_t at : {40u, 83u, 84u}) {
    for (int p = 0; p < kOrderBeats; ++p) {
      uint64_t r = 0;
      PairBench b = running_pair(40, r);
      b.to(at, p);
      clear_rings(b);
      const size_t mp = b.model.restarts[kPrimary].size();
      const size_t ms = b.model.restarts[kSecondary].size();
      CarrierConfig next = pair_config(true, 40);
      next.xi_cpre = 0x60;
      check(b.model.commit(kPrimary, next), "commit of the running pair");
      const uint64_t boundary = r + 80;
      const uint64_t expect = (at < boundary || (at == boundary && p <= kPrimaryPos))
                                  ? boundary
                                  : r + 2 * 1064;
      b.to(expect + 4, 0);
      check_aligned(b, expect, mp, ms,
                    "running pair's commit at instant " + std::to_string(at) + " position " +
                        std::to_string(p));
      check(b.model.config(kSecondary).xi_cpre == 0x60, "secondary follows the new XI_CPRE");
    }
  }

  // An enabled single primary that pairs restarts at its own slot boundary. Its run began at
  // the commit, which took effect at once, so chip 39 completes 80 instants after the first
  // instant whose primary beat follows the commit.
  std::printf("pair_restart_align: pairing commit of a running single primary\n");
  for (int p = 0; p < kOrderBeats; ++p) {
    PairBench b(true);
    b.model.commit(kSecondary, pair_config(true, 200, false));
    b.to(6, p);
    b.model.commit(kPrimary, pair_config(true, 40, false));
    const uint64_t first = PairBench::restart_instant(6, p);
    b.to(20, 3);
    clear_rings(b);
    const size_t mp = b.model.restarts[kPrimary].size();
    const size_t ms = b.model.restarts[kSecondary].size();
    check(b.model.commit(kPrimary, pair_config(true, 40)), "pairing commit of a running primary");
    b.to(first + 84, 0);
    check_aligned(b, first + 79, mp, ms,
                  "running primary pairing, first instant " + std::to_string(first));
  }

  // A cause that arrives while the secondary's restart waits gives a second restart
  std::printf("pair_restart_align: GOLD_CODE written between the two beats of a restart\n");
  {
    uint64_t r = 0;
    PairBench b = running_pair(40, r);
    CarrierConfig next = pair_config(true, 40);
    next.xi_cuw = 0x60;
    b.model.commit(kPrimary, next);
    const uint64_t boundary = r + 80;
    b.to(boundary, kPrimaryPos + 1);
    check(b.model.restarts[kPrimary].back().beat == boundary + 1, "primary restarted");
    const size_t ms = b.model.restarts[kSecondary].size();
    b.gold(0x0456);
    b.to(boundary + 1, kPrimaryPos + 1);
    const auto& rs = b.model.restarts[kSecondary];
    check(rs.size() == ms + 1 && rs.back().beat == boundary + 1,
          "secondary restarted after its beat of the same instant");
    check(b.model.restarts[kPrimary].back().beat == boundary + 2,
          "second restart at the next primary beat");
    b.to(boundary + 2, 0);
    check(rs.size() == ms + 2 && rs.back().beat == boundary + 2,
          "secondary's second restart after its next beat");
  }

  // A waiting code restart keeps a pending commit pending at the slot boundary
  std::printf("pair_restart_align: GOLD_CODE write just before the boundary of a pending "
              "commit\n");
  {
    uint64_t r = 0;
    PairBench b = running_pair(40, r);
    CarrierConfig next = pair_config(true, 40);
    next.xi_ver = 0x40;
    b.model.commit(kPrimary, next);
    const uint64_t boundary = r + 80;
    b.to(boundary, 0);
    b.gold(0x0456);
    b.to(boundary + 2, 0);
    check(b.model.restarts[kPrimary].back().beat == boundary + 1, "code restart at the boundary");
    check(b.model.pending(kPrimary) && b.model.config(kPrimary).xi_ver == 0x30,
          "commit still pending after the code restart");
    b.to(boundary + 84, 0);
    check(!b.model.pending(kPrimary) && b.model.config(kPrimary).xi_ver == 0x40 &&
              b.model.restarts[kPrimary].back().beat == boundary + 81,
          "commit taken at the restarted pair's first slot boundary");
  }

  // With CTRL.ENABLE clear, a waiting restart of the secondary takes effect at once
  std::printf("pair_restart_align: CTRL.ENABLE cleared between the two beats of a restart\n");
  {
    uint64_t r = 0;
    PairBench b = running_pair(40, r);
    b.to(20, 0);
    b.gold(0x0777);
    b.to(20, kPrimaryPos + 1);
    const size_t ms = b.model.restarts[kSecondary].size();
    b.enable(false);
    check(b.model.restarts[kSecondary].size() == ms + 1 &&
              !b.model.restarts[kSecondary].back().running,
          "secondary stopped at once");
  }
}

void test_pair_commit_refusal() {
  // Carrier 2 single at WINDOW_OFFSET 300, carrier 3 single at 100 or 600, so that the
  // secondary's slot boundary Bs comes before or after the primary's Bp
  for (uint16_t secondary_offset : {100, 600}) {
    std::printf("pair_commit_refusal: secondary's commit pending, Bs %s Bp\n",
                secondary_offset < 300 ? "before" : "after");
    for (bool disable : {true, false}) {
      PairBench b(true);
      b.model.commit(kPrimary, pair_config(true, 300, false));
      b.model.commit(kSecondary, pair_config(true, secondary_offset, false));
      b.to(60, 0);
      CarrierConfig own = pair_config(!disable, secondary_offset, false);
      own.xi_cpre = 0x70;
      check(b.model.commit(kSecondary, own), "secondary's own commit admitted");
      check(b.model.pending(kSecondary), "secondary's commit pending");
      check(!b.model.commit(kPrimary, pair_config(true, 300)),
            "pairing commit refused while the secondary's commit is pending");
      check(!b.model.pending(kPrimary) && !b.model.config(kPrimary).pair, "nothing pending");

      // Past Bs the pairing commit is admitted, whatever the secondary's commit did
      const uint64_t bs = 2 * uint64_t(secondary_offset) + 2;
      b.to(bs, 0);
      check(!b.model.pending(kSecondary), "secondary's commit taken at Bs");
      check(b.model.config(kSecondary).enable == !disable, "secondary's commit in force");
      check(b.model.commit(kPrimary, pair_config(true, 300)), "pairing commit admitted after Bs");
      b.to(2 * 300 + 2 + 2048 * (bs > 600 ? 1 : 0), 0);
      check(b.model.paired(kPrimary) && b.model.paired(kSecondary), "pair formed");
      check(b.model.config(kSecondary).enable && b.model.config(kSecondary).pair,
            "secondary runs with the primary's configuration");
    }
  }

  std::printf("pair_commit_refusal: secondary's commits while a pairing commit is pending\n");
  {
    PairBench b(true);
    b.model.commit(kPrimary, pair_config(true, 300, false));
    b.model.commit(kSecondary, pair_config(true, 100, false));
    b.to(30, 0);
    check(b.model.commit(kPrimary, pair_config(true, 300)), "pairing commit admitted");
    check(!b.model.commit(kSecondary, pair_config(false, 100, false)),
          "secondary's disabling commit refused");
    check(!b.model.commit(kSecondary, pair_config(true, 100, false)),
          "secondary's commit refused");

    // Between the primary's restart beat (chip 299 at instant 599) and the secondary's next beat
    const uint64_t bp = 2 * 300 - 1;
    b.to(bp, kPrimaryPos + 1);
    check(b.model.paired(kPrimary) && !b.model.paired(kSecondary), "primary restarted alone");
    check(!b.model.commit(kSecondary, pair_config(true, 100, false)),
          "secondary's commit refused between the two restarts");
    b.to(bp + 1, 0);
    check(b.model.paired(kSecondary), "secondary in the pair");
    check(!b.model.commit(kSecondary, pair_config(true, 100, false)),
          "secondary's commit refused while paired");

    // Unpairing: refused until the secondary has restarted out of the pair
    check(b.model.commit(kPrimary, pair_config(true, 300, false)), "unpairing commit admitted");
    check(!b.model.commit(kSecondary, pair_config(true, 100, false)),
          "secondary's commit refused while unpairing is pending");
    const uint64_t next = bp + 1 + 2 * 300 - 1;
    b.to(next, kPrimaryPos + 1);
    check(!b.model.paired(kPrimary) && b.model.paired(kSecondary),
          "primary out of the pair, secondary not yet");
    check(!b.model.commit(kSecondary, pair_config(true, 100, false)),
          "secondary's commit refused between the two restarts of the unpairing");
    b.to(next + 1, 0);
    check(!b.model.paired(kSecondary), "secondary out of the pair");
    check(b.model.config(kSecondary).cfg0() == 0x00001400, "secondary at the reset configuration");
    check(b.model.commit(kSecondary, pair_config(true, 100, false)),
          "secondary's own commit admitted after the pair ends");
  }

  std::printf("pair_commit_refusal: PAIR on an odd carrier\n");
  {
    PairBench b(true);
    check(!b.model.commit(kSecondary, pair_config(true, 100)), "PAIR on carrier 3 refused");
    check(!b.model.commit(1, pair_config(false, 100)), "PAIR on carrier 1 refused, disabled too");
    check(!b.model.pending(kSecondary) && !b.model.config(kSecondary).enable,
          "configuration unchanged");
  }

  std::printf("pair_commit_refusal: a commit of the primary that does not pair\n");
  {
    PairBench b(true);
    b.model.commit(kSecondary, pair_config(true, 100, false));
    b.to(10, 0);
    check(b.model.commit(kSecondary, pair_config(false, 100, false)), "secondary pending");
    check(b.model.commit(kPrimary, pair_config(true, 300, false)),
          "single commit of the primary admitted beside it");
  }
}

void test_pair_sample_order() {
  // The sequence of the interface specification after a restart beat P0
  std::printf("pair_sample_order: alternation and equal-count checks after a restart beat\n");
  PairBench b(false);
  b.model.commit(kPrimary, pair_config(true, 40));
  b.enable(true);
  auto p = [&](uint64_t n) { b.model.beat(kPrimary, instant_sample(n)); };
  auto s = [&](uint64_t n) { b.model.beat(kSecondary, instant_sample(n)); };
  auto count = [&]() { return b.model.pair_order(kPrimary / 2); };
  p(0);
  check(b.model.restarts[kPrimary].back().running, "restart beat P0");
  const std::vector<std::pair<char, uint32_t>> table = {
      {'S', 0}, {'P', 0}, {'S', 0}, {'P', 0}, {'P', 1}, {'S', 2}, {'S', 3}, {'P', 3}, {'S', 3}};
  uint64_t np = 0;
  uint64_t ns = 0;
  bool steps = true;
  for (const auto& step : table) {
    if (step.first == 'P') {
      p(++np);
    } else {
      s(ns++);
    }
    steps = steps && count() == step.second;
  }
  check(steps, "PAIR_ORDER counts P3, S2 and S3");
  check(count() == 3 && b.model.pair_order_error(), "PAIR_ORDER 3 and ERROR.PAIR_ORDER");
  b.model.clear_pair_order_error();
  check(!b.model.pair_order_error() && count() == 3, "W1C clears the bit, not the counter");
  b.model.clear_pair_order(kPrimary / 2);
  check(count() == 0, "a write clears the counter");

  // A lost secondary beat: P3 and then every secondary beat count, each written all the same
  std::printf("pair_sample_order: a lost secondary beat until the pair is committed again\n");
  const uint64_t before = b.model.chips(kSecondary);
  p(5);
  s(5);
  p(6);
  p(7);
  for (uint64_t n = 7; n < 7 + 40; ++n) {
    s(n);
    p(n + 1);
  }
  check(count() == 41, "P7 and then forty secondary beats counted");
  // S0 is the last beat of the secondary's old run, so its new run holds S1 to S4, S5 and forty
  check(before == 2 && b.model.chips(kSecondary) == (4 + 1 + 40) / 2,
        "failed beats still written");

  // Commit again with the same configuration to realign at the next slot boundary
  check(b.model.commit(kPrimary, pair_config(true, 40)), "realigning commit");
  uint64_t n = 48;
  while (b.model.pending(kPrimary)) {
    s(n - 1);
    p(n++);
  }
  const uint32_t at_restart = count();
  s(n - 1);
  for (int k = 0; k < 100; ++k) {
    p(n);
    s(n++);
  }
  check(count() == at_restart && at_restart > 41, "no count after the realigning restart");

  // A repeated secondary beat fails both checks and counts once, then the count check goes on
  std::printf("pair_sample_order: a repeated secondary beat\n");
  b.model.clear_pair_order(kPrimary / 2);
  s(n - 1);
  check(count() == 1, "repeated beat counted once");
  p(n);
  s(n++);
  p(n);
  s(n++);
  check(count() == 3, "each later secondary beat counted");

  // Singles and a disabled pair count nothing
  std::printf("pair_sample_order: single carriers and a disabled pair\n");
  PairBench singles(true);
  singles.model.commit(kPrimary, pair_config(true, 40, false));
  singles.model.commit(kSecondary, pair_config(true, 40, false));
  for (uint64_t k = 0; k < 20; ++k) {
    singles.model.beat(kPrimary, instant_sample(k));
    singles.model.beat(kPrimary, instant_sample(k));
    singles.model.beat(kSecondary, instant_sample(k));
  }
  check(singles.model.pair_order(kPrimary / 2) == 0 && !singles.model.pair_order_error(),
        "single carriers are not checked");
  PairBench off(true);
  off.model.commit(kPrimary, pair_config(false, 40));
  for (uint64_t k = 0; k < 20; ++k) {
    off.model.beat(kPrimary, instant_sample(k));
    off.model.beat(kPrimary, instant_sample(k));
    off.model.beat(kSecondary, instant_sample(k));
  }
  check(off.model.pair_order(kPrimary / 2) == 0, "a disabled pair is not checked");
  check(off.model.counters(kPrimary).discards == 40 &&
            off.model.counters(kSecondary).discards == 20,
        "DISCARDS on each carrier of a disabled pair");
}

// Pair configuration of the live-context cases, N_W 1024, M 128 at 1.28 Mcps
CarrierConfig live_config(bool pair) {
  CarrierConfig c;
  c.enable = true;
  c.rate = 0;
  c.nw_code = 0;
  c.m_code = 0;
  c.r = 8;
  c.nmd = 1;
  c.xi_cpre = 0x80;
  c.xi_cuw = 0x80;
  c.agc_gain_init = 0x198;
  c.window_offset = 40;
  c.pair = pair;
  return c;
}

// Two branches of channel samples beat by beat in the order of PairBench
struct DualFeed {
  PairBench bench;
  DualChannel channel;
  std::vector<Iq> branch[2];
  uint64_t origin = 0;

  explicit DualFeed(uint64_t seed) : bench(true), channel(channel_config(seed)) {
    bench.model.keep_ring_writes = false;
    bench.sample = [this](int c, uint64_t n) { return value(c, n); };
  }

  static ChannelConfig channel_config(uint64_t seed) {
    ChannelConfig cc;
    cc.nw = 1024;
    cc.seed = seed;
    cc.chip_rate = 1.28e6;
    return cc;
  }

  Iq value(int c, uint64_t n) {
    if (c != kPrimary && c != kSecondary) return Iq{};
    // Draw each sample only when it is fed, so that a terminal added later is in it
    while (origin + branch[0].size() <= n) {
      std::vector<Iq> a;
      std::vector<Iq> b;
      channel.next(1, a, b);
      branch[0].insert(branch[0].end(), a.begin(), a.end());
      branch[1].insert(branch[1].end(), b.begin(), b.end());
    }
    return branch[c - kPrimary][size_t(n - origin)];
  }

  // Terminal whose first chip is at instant 2 (first + 40 + slot 1024) + h of a run
  Terminal terminal(int sig, uint64_t first, int slot, int h, double ec) const {
    Terminal t;
    t.sig = sig;
    t.start_half = double(2 * (40 + uint64_t(slot) * 1024) + first) + h;
    t.ec_n0_db = ec;
    t.words = 8;
    t.cuw = true;
    return t;
  }
};

int live_count(const Model& m, int carrier, bool paired) {
  int n = 0;
  for (const Context& x : m.contexts()) n += (x.live && x.carrier == carrier && x.paired == paired);
  return n;
}

void test_pair_live_restart() {
  std::printf("pair_live_restart: pairing two singles with live contexts\n");
  DualFeed f(61);
  Model& m = f.bench.model;
  m.commit(kPrimary, live_config(false));
  m.commit(kSecondary, live_config(false));

  // Terminal A on the primary alone and B on the secondary alone, from slot 1 of both
  BranchGains only_primary;
  only_primary.gain = {Cdouble(1.0, 0.0), Cdouble(0.0, 0.0)};
  BranchGains only_secondary;
  only_secondary.gain = {Cdouble(0.0, 0.0), Cdouble(1.0, 0.0)};
  f.channel.add(f.terminal(5, 0, 1, 30, -8.0), only_primary);
  f.channel.add(f.terminal(9, 0, 1, 61, -8.0), only_secondary);
  f.bench.to(2 * (40 + 4 * 1024), 0);
  check(live_count(m, kPrimary, false) == 1 && live_count(m, kSecondary, false) == 1,
        "one live context on each single carrier");

  // The pairing commit takes effect at the primary's slot boundary of slot 5 (chip 5160)
  check(m.commit(kPrimary, live_config(true)), "pairing commit");
  const size_t ends = m.endings.size();
  const uint64_t restart = 2 * (40 + 5 * 1024) - 1;
  f.bench.to(restart + 1, 0);
  check(m.endings.size() == ends + 2, "both live contexts ended");
  if (m.endings.size() == ends + 2) {
    const EndingRecord& a = m.endings[ends];
    const EndingRecord& b = m.endings[ends + 1];
    check(a.carrier == kPrimary && a.reason == Reason::kReconfigured && a.sig == 5,
          "primary's context ends reconfigured");
    check(b.carrier == kSecondary && b.reason == Reason::kReconfigured && b.sig == 9,
          "secondary's context ends reconfigured");
    check(b.beat == a.beat + 2, "secondary's ends after its beat of the restart instant");
  }
  check(m.counters(kPrimary).rejects == 1 && m.counters(kSecondary).rejects == 1,
        "each counted in its own REJECTS");
  check(m.reports.empty(), "no report");

  // Terminal C on both branches from slot 1 of the pair, which starts at instant restart + 1
  std::printf("pair_live_restart: a paired context and its report\n");
  f.channel.clear_terminals();
  BranchGains both;
  both.gain = {std::polar(1.0, 0.4), std::polar(1.0, 2.3)};
  const uint64_t first = restart + 1;
  f.channel.add(f.terminal(3, first, 1, 50, -11.0), both);
  const size_t jobs_before = m.jobs.size();
  f.bench.to(first + 2 * (40 + 11 * 1024), 0);
  bool primary_jobs = m.jobs.size() > jobs_before;
  for (size_t j = jobs_before; j < m.jobs.size(); ++j) {
    primary_jobs = primary_jobs && m.jobs[j].carrier == kPrimary;
  }
  check(primary_jobs, "the pair's jobs are the primary's");
  check(m.reports.size() == 1, "one report");
  if (!m.reports.empty()) {
    const ReportFields& r = m.reports[0].fields;
    std::printf("  report: carrier %d sig %d slot %u ending %d pair %d\n", r.carrier, r.sig, r.slot,
                int(r.ending), int(r.pair));
    check(r.carrier == kPrimary && r.pair && r.sig == 3 && r.ending == Ending::kPti,
          "PTI of signature 3 with the pair flag and the primary's carrier");
    check(((m.reports[0].words[0] >> 26) & 1) == 1 && ((m.reports[0].words[0] >> 16) & 15) == 2,
          "word 0 bit 26 and carrier field 2");
  }
  check(m.counters(kPrimary).detects == 1 && m.counters(kSecondary).detects == 0,
        "DETECTS on the primary");
  check(m.counters(kSecondary).rejects == 1 && m.counters(kSecondary).dropped_hyps == 0 &&
            m.counters(kSecondary).dropped_cands == 0,
        "the secondary's beam counts unchanged");
  check(m.noise(kSecondary) == 0 && !m.noise_valid(kSecondary) && m.noise_valid(kPrimary),
        "the pair's noise estimate is the primary's");

  // Unpair while terminal D holds a paired context
  std::printf("pair_live_restart: unpairing with a live paired context\n");
  f.channel.clear_terminals();
  f.channel.add(f.terminal(12, first, 12, 77, -11.0), both);
  f.bench.to(first + 2 * (40 + 15 * 1024), 0);
  check(live_count(m, kPrimary, true) == 1, "one live paired context");
  const uint32_t rejects = m.counters(kPrimary).rejects;
  const size_t before = m.endings.size();
  check(m.commit(kPrimary, live_config(false)), "unpairing commit");
  const uint64_t unpair = first + 2 * (40 + 16 * 1024) - 1;
  f.bench.to(unpair, kPrimaryPos + 1);
  check(m.endings.size() == before + 1 && m.endings.back().carrier == kPrimary &&
            m.endings.back().reason == Reason::kReconfigured && m.endings.back().context.paired,
        "paired context ends reconfigured at the primary's restart");
  check(m.counters(kPrimary).rejects == rejects + 1 && m.counters(kSecondary).rejects == 1,
        "counted on the primary");
  f.bench.to(unpair + 1, 0);
  check(!m.paired(kPrimary) && !m.paired(kSecondary), "pair ended");
  check(!m.config(kSecondary).enable && m.config(kSecondary).cfg0() == 0x00001400,
        "secondary disabled at the reset configuration");
  const uint32_t discards = m.counters(kSecondary).discards;
  const uint64_t chips = m.chips(kPrimary);
  f.bench.to(unpair + 201, 0);
  check(m.counters(kSecondary).discards == discards + 200, "secondary's beats discarded");
  check(m.chips(kPrimary) == chips + 100, "primary runs on alone");
  check(m.commit(kSecondary, live_config(false)), "secondary's own commit");
  f.bench.to(unpair + 401, 0);
  check(m.config(kSecondary).enable && m.chips(kSecondary) > 0, "secondary runs single again");
}

void test_pair_frame_tick() {
  // A tick before, between and after the two beats of the instant that completes the primary's
  // chip 500 of a run that began at instant r + 1
  const char* const where[3] = {"before the primary's beat", "between the two beats",
                                "after the secondary's beat"};
  const int positions[3] = {kPrimaryPos, kPrimaryPos + 1, kPrimaryPos + 3};
  for (int w = 0; w < 3; ++w) {
    std::printf("pair_frame_tick: tick %s\n", where[w]);
    PairBench b(false);
    b.sample = [](int c, uint64_t n) {
      const uint64_t x = mix_bits(n * 2 + uint64_t(c == kSecondary));
      return Iq{int16_t(int(x & 15) - 8), int16_t(int((x >> 4) & 15) - 8)};
    };
    b.model.commit(kPrimary, pair_config(true, 40));
    b.enable(true);
    const uint64_t r = 0;
    b.to(r + 1000, positions[w]);
    b.model.frame_tick();

    // The primary fills chip 499 before its beat and chip 500 after it
    const uint64_t anchor = w == 0 ? 499 : 500;
    check(b.model.counters(kPrimary).dropped_hyps == 192 &&
              b.model.counters(kSecondary).dropped_hyps == 0,
          "slot 0's job dropped on the primary");
    b.to(r + 1 + 2 * (anchor + 40 + 1024 + 96) + 4000, 0);
    const JobRecord* job = nullptr;
    for (const JobRecord& j : b.model.jobs) {
      if (j.slot == 0 && j.start_chip >= 400) job = &j;
    }
    check(job && job->carrier == kPrimary && job->start_chip == anchor + 40,
          "slot 0 from the primary's chip count");
    if (!job) continue;

    // Both branches read the same chips, those of the primary's timing
    std::vector<Cint> v[2];
    for (int c = 0; c < 2; ++c) {
      for (uint64_t n = r + 1; n < r + 1 + 2 * (anchor + 40 + 1024 + 200); ++n) {
        const Iq x = b.sample(kPrimary + c, n);
        v[c].push_back(Cint{level_value(requantize(x.i, 0x2000)),
                            level_value(requantize(x.q, 0x2000))});
      }
    }
    const size_t first = size_t(2 * (anchor + 40));
    const StatGrid expect = search_stats_pair(v[0], first, v[1], first, 1024, 256, make_codes(1));
    check(job->t == expect, "statistics of both branches at the same chips");
    for (const JobRecord& j : b.model.jobs) check(j.carrier == kPrimary, "no job of the secondary");
  }
}

void test_dual_channel() {
  std::printf("dual_channel: primary branch against one carrier of the same seed\n");
  ChannelConfig cc;
  cc.nw = 1024;
  cc.seed = 77;
  Terminal t;
  t.sig = 6;
  t.start_half = 101.25;
  t.ec_n0_db = -3.0;
  t.freq_hz = 700.0;
  t.phase = 0.5;
  t.words = 2;
  t.cuw = false;
  BranchGains g;
  g.gain = {std::polar(std::sqrt(1.5), 0.8), std::polar(std::sqrt(0.5), -2.0)};
  DualChannel dual(cc);
  dual.add(t, g);
  std::vector<Cdouble> x[2];
  dual.next_float(6000, x[0], x[1]);
  Channel one(cc);
  Terminal t0 = t;
  t0.ec_n0_db = t.ec_n0_db + 10.0 * std::log10(1.5);
  t0.phase = t.phase + 0.8;
  one.add(t0);
  const std::vector<Cdouble> y = one.next_float(6000);
  double worst = 0;
  for (size_t i = 0; i < y.size(); ++i) worst = std::max(worst, std::abs(y[i] - x[0][i]));
  check(worst < 1e-9, "primary branch equals the single stream at its level and phase");

  std::printf("dual_channel: branch signals differ by the gain ratio, one timing and frequency\n");
  cc.noise = false;
  DualChannel clean(cc);
  clean.add(t, g);
  clean.next_float(6000, x[0], x[1]);
  const Cdouble ratio = g.gain[1] / g.gain[0];
  double err = 0;
  double peak = 0;
  for (size_t i = 0; i < x[0].size(); ++i) {
    err = std::max(err, std::abs(x[1][i] - ratio * x[0][i]));
    peak = std::max(peak, std::abs(x[0][i]));
  }
  check(peak > 10 && err < 1e-9 * peak, "secondary = ratio times primary, sample by sample");

  std::printf("dual_channel: noise of the two branches independent\n");
  cc.noise = true;
  DualChannel noise(cc);
  noise.next_float(200000, x[0], x[1]);
  Cdouble cross;
  double power[2] = {0, 0};
  for (size_t i = 0; i < x[0].size(); ++i) {
    cross += x[0][i] * std::conj(x[1][i]);
    for (int b = 0; b < 2; ++b) power[b] += std::norm(x[b][i]);
  }
  const double rho = std::abs(cross) / std::sqrt(power[0] * power[1]);
  std::printf("  correlation %.4f, power %.0f and %.0f per sample\n", rho, power[0] / 2e5,
              power[1] / 2e5);
  check(rho < 0.01, "correlation below 0.01");
  check(std::fabs(power[0] / 2e5 - 2 * 64.0 * 64.0) < 0.02 * 2 * 64.0 * 64.0 &&
            std::fabs(power[1] / 2e5 - 2 * 64.0 * 64.0) < 0.02 * 2 * 64.0 * 64.0,
        "each branch at 64 LSB rms a component");

  std::printf("dual_channel: gains of a fixed and a Rayleigh split\n");
  std::mt19937_64 rng(5);
  for (double share : {0.5, 0.75}) {
    PowerSplit fixed;
    fixed.primary_share = share;
    PowerSplit rayleigh = fixed;
    rayleigh.rayleigh = true;
    Cdouble phase_mean;
    double mean[2] = {0, 0};
    bool exact = true;
    const int draws = 20000;
    for (int k = 0; k < draws; ++k) {
      const BranchGains a = DualChannel::draw(fixed, rng);
      exact = exact && std::fabs(std::norm(a.gain[0]) - 2 * share) < 1e-12 &&
              std::fabs(std::norm(a.gain[1]) - 2 * (1 - share)) < 1e-12;
      phase_mean += a.gain[0] * std::conj(a.gain[1]) / std::abs(a.gain[0] * a.gain[1]);
      const BranchGains b = DualChannel::draw(rayleigh, rng);
      for (int i = 0; i < 2; ++i) mean[i] += std::norm(b.gain[i]) / draws;
    }
    std::printf("  share %.2f: Rayleigh mean powers %.3f and %.3f, phase mean %.3f\n", share,
                mean[0], mean[1], std::abs(phase_mean) / draws);
    check(exact, "fixed split gives each branch 2 share of the level");
    check(std::abs(phase_mean) / draws < 0.03, "independent uniform phases");
    check(std::fabs(mean[0] - 2 * share) < 0.05 && std::fabs(mean[1] - 2 * (1 - share)) < 0.05,
          "Rayleigh mean powers 2 share");
  }
}

}  // namespace

int main(int argc, char** argv) {
  const std::map<std::string, std::function<void()>> tests = {
      {"gold", test_gold},
      {"walsh", test_walsh},
      {"arith", test_arith},
      {"pair", test_pair},
      {"cordic", test_cordic},
      {"cordic_norm", test_cordic_magnitude},
      {"preamble", test_clean_preamble},
      {"noise", test_noise},
      {"peaks", test_peaks},
      {"controller", test_controller},
      {"block_pti", test_model_pti},
      {"block_tick", test_model_frame_tick},
      {"block_tick_aligned", test_model_tick_aligned},
      {"admission", test_admission},
      {"block_mdp", test_model_mdp},
      {"block_collision", test_model_collision},
      {"block_converge_race", test_model_converge_race},
      {"block_reconfig", test_model_reconfig},
      {"block_missed", test_model_missed},
      {"block_two_carriers", test_model_two_carriers},
      {"block_noise_only", test_model_noise_only},
      {"displace", test_displace},
      {"no_displace", test_no_displace},
      {"tomb_free", test_tomb_free},
      {"renewal", test_renewal},
      {"nearfar_rules", test_nearfar_rules},
      {"cuw_rule", test_cuw_rule},
      {"search_ref", test_search_ref},
      {"nearfar_block", test_nearfar_block},
      {"nearfar_off", test_nearfar_off},
      {"search_race", test_search_race},
      {"nearfar_ending", test_nearfar_ending},
      {"running_rule", test_running_rule},
      {"pair_search", test_pair_search},
      {"pair_word", test_pair_word},
      {"pair_order", test_pair_order},
      {"weight_alloc", test_weight_alloc},
      {"weight_displace", test_weight_displace},
      {"pair_admission", test_pair_admission},
      {"pair_report", test_pair_report},
      {"pair_restart_align", test_pair_restart_align},
      {"pair_commit_refusal", test_pair_commit_refusal},
      {"pair_sample_order", test_pair_sample_order},
      {"pair_live_restart", test_pair_live_restart},
      {"pair_frame_tick", test_pair_frame_tick},
      {"dual_channel", test_dual_channel},
  };
  std::vector<std::string> names;
  for (int i = 1; i < argc; ++i) names.push_back(argv[i]);
  if (names.empty()) {
    for (const auto& t : tests) names.push_back(t.first);
  }
  for (const std::string& n : names) {
    auto it = tests.find(n);
    if (it == tests.end()) {
      std::printf("unknown test %s\n", n.c_str());
      return 2;
    }
    const int before = failures;
    it->second();
    std::printf("%s: %s\n", n.c_str(), failures == before ? "PASS" : "FAIL");
  }
  return failures ? 1 : 0;
}
