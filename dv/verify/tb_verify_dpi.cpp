// Verification engine testbench scenarios and expected statistics

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "nd_model.h"

namespace {

constexpr uint16_t kGoldCode = 0x0b71;

struct Carrier {
  int nw_code = 0;
  int m_code = 1;
  int period = 8;
  int start = 20;
  int rate = 2;
  int pair = 0;  // 1 on both carriers of a pair
  int64_t length = 0;
  std::vector<uint16_t> chips;
};

struct Preamble {
  int carrier = 0;
  int sig = 0;
  int64_t first_half = 0;  // half-chip of chip 0 of word 0
  int words = 4;           // R words before the CUW
  double amplitude = 3.0;
  double phase = 0.0;      // carrier phase in radians
  double freq = 0.0;       // cycles per half-chip
};

struct Context {
  int ctx = 0;
  int carrier = 0;
  int sig = 0;
  int h = 0;
  int64_t base = 0;
  int r = 4;
  int64_t init_chip = 0;
  int kill_mode = 0;   // 0 after word R, 1 in mid-block of word 2, 2 after word 1, 3 at random,
                       // 4 after its carrier's restart
  int check_from = 1;  // first word compared with the model
  int group = 0;       // measurement group
  int paired = 0;      // verifies carrier and carrier + 1
};

struct Scenario {
  std::vector<Carrier> carriers;
  std::vector<Preamble> preambles;
  std::vector<Context> contexts;
  double noise = 4.0;
};

Scenario g_scn;
nd::Codes g_codes;
int g_mismatches = 0;

int nw_chips(int code) { return 1024 << code; }
int m_chips(int code) { return 128 << code; }

// Level of one real component, v = 2u + 1 close to x
int quantize(double x) {
  int u = int(std::floor(x / 2.0));
  return std::min(7, std::max(-8, u));
}

// Generate every carrier's chips from its preambles and noise
void render(uint32_t seed) {
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, g_scn.noise);
  for (size_t c = 0; c < g_scn.carriers.size(); ++c) {
    Carrier& car = g_scn.carriers[c];
    const int64_t halves = 2 * car.length;
    std::vector<double> re(static_cast<size_t>(halves));
    std::vector<double> im(static_cast<size_t>(halves));
    for (int64_t i = 0; i < halves; ++i) {
      re[size_t(i)] = gauss(rng);
      im[size_t(i)] = gauss(rng);
    }
    for (const Preamble& p : g_scn.preambles) {
      if (p.carrier != int(c)) continue;
      const int nw = nw_chips(car.nw_code);
      const int64_t span = 2 * int64_t(nw) * (p.words + 1);
      for (int64_t k = 0; k < span; ++k) {
        const int64_t i = p.first_half + k;
        if (i < 0 || i >= halves) continue;
        const int64_t n = k >> 1;
        const int word = int(n / nw);
        const int chip = int(n % nw);
        double cr = g_codes.gold[size_t(chip)] * nd::walsh(p.sig, chip & 15) * p.amplitude;
        double ci = 0.0;
        if (word == p.words) {
          // Apply the cover q = j^k
          const int q = g_codes.cover[size_t(chip)] & 3;
          const double qr[4] = {1, 0, -1, 0};
          const double qi[4] = {0, 1, 0, -1};
          const double tr = cr * qr[q] - ci * qi[q];
          const double ti = cr * qi[q] + ci * qr[q];
          cr = tr;
          ci = ti;
        }
        const double ph = 2.0 * M_PI * p.freq * double(k) + p.phase;
        re[size_t(i)] += cr * std::cos(ph) - ci * std::sin(ph);
        im[size_t(i)] += cr * std::sin(ph) + ci * std::cos(ph);
      }
    }
    car.chips.assign(size_t(car.length), 0);
    for (int64_t a = 0; a < car.length; ++a) {
      const size_t e = size_t(2 * a);
      car.chips[size_t(a)] = nd::pack_chip(quantize(re[e]), quantize(im[e]), quantize(re[e + 1]),
                                           quantize(im[e + 1]));
    }
  }
}

// Sample value of one half-chip
nd::Cint sample(const Carrier& car, int64_t half) {
  nd::Cint v;
  if (half < 0 || half >= 2 * car.length) return v;
  const uint16_t chip = car.chips[size_t(half >> 1)];
  const int shift = (half & 1) ? 8 : 0;
  const int ui = int(int8_t(uint8_t(((chip >> shift) & 15) << 4)) >> 4);
  const int uq = int(int8_t(uint8_t(((chip >> (shift + 4)) & 15) << 4)) >> 4);
  v.re = 2 * ui + 1;
  v.im = 2 * uq + 1;
  return v;
}

Carrier make_carrier(int nw_code, int m_code, int period, int start, int64_t length) {
  Carrier c;
  c.nw_code = nw_code;
  c.m_code = m_code;
  c.period = period;
  c.start = start;
  c.length = length;
  return c;
}

// Add a context whose preamble starts in its search slot
void add_context(int ctx, int carrier, int sig, int h, int64_t slot_start, int r, double freq,
                 int64_t init_delay, int group) {
  const int nw = nw_chips(g_scn.carriers[size_t(carrier)].nw_code);
  Context c;
  c.ctx = ctx;
  c.carrier = carrier;
  c.sig = sig;
  c.h = h;
  c.base = slot_start + nw;
  c.r = r;
  c.init_chip = c.base + init_delay;
  c.group = group;
  g_scn.contexts.push_back(c);
  Preamble p;
  p.carrier = carrier;
  p.sig = sig;
  p.first_half = 2 * slot_start + h;
  p.words = r;
  p.freq = freq;
  g_scn.preambles.push_back(p);
}

// Make carriers 2k and 2k + 1 one pair, the secondary's chips written lag cycles after the
// primary's
void add_pair(int nw_code, int m_code, int period, int start, int64_t length, int lag = 1) {
  for (int b = 0; b < 2; ++b) {
    Carrier c = make_carrier(nw_code, m_code, period, start + b * lag, length);
    c.pair = 1;
    g_scn.carriers.push_back(c);
  }
}

// Add a paired context with its preamble on both branches, at independent gains
void add_pair_context(int ctx, int carrier, int sig, int h, int64_t slot_start, int r, double freq,
                      int64_t init_delay, int group, double split) {
  add_context(ctx, carrier, sig, h, slot_start, r, freq, init_delay, group);
  g_scn.contexts.back().paired = 1;
  Preamble& first = g_scn.preambles.back();
  const double total = first.amplitude;
  first.amplitude = total * std::sqrt(split);
  first.phase = 0.37 * ctx;
  Preamble second = first;
  second.carrier = carrier + 1;
  second.amplitude = total * std::sqrt(1.0 - split);
  second.phase = -1.1 + 0.53 * ctx;
  g_scn.preambles.push_back(second);
}

// Caught-up paired contexts beside eight late ones on pair 0, every carrier at 5.12 Mcps. Late
// contexts that end after word 1 measure a late find, the others run on after catching up.
void build_pair_mix(int nw_code, int64_t late, int late_kill_mode) {
  const int nw = nw_chips(nw_code);
  const int period = 83;
  const int64_t slot = 200;
  for (int k = 0; k < 8; ++k) add_pair(nw_code, 1, period, 2 + k * period / 8, slot + nw + late + 2600);
  for (int k = 0; k < 24; ++k) {
    const int carrier = 2 + 2 * (k % 7);
    add_pair_context(k, carrier, k & 15, (k * 29 + 3) % 192, slot + 16 * (k / 7), 4,
                     (k % 5 - 2) / 8192.0, 100, 0, 0.25 + 0.02 * k);
  }
  for (int k = 0; k < 8; ++k) {
    Context x;
    x.ctx = 24 + k;
    x.carrier = 0;
    x.sig = 2 * k + 1;
    x.h = 10 + 22 * k + (k & 1);
    x.base = slot + nw;
    x.r = 4;
    x.init_chip = x.base + late;
    x.kill_mode = late_kill_mode;
    x.group = 1;
    x.paired = 1;
    g_scn.contexts.push_back(x);
    for (int b = 0; b < 2; ++b) {
      Preamble p;
      p.carrier = b;
      p.sig = x.sig;
      p.first_half = 2 * (slot - 3 * int64_t(nw)) + x.h;
      p.words = 4;
      p.amplitude = b == 0 ? 2.5 : 1.7;
      p.phase = b == 0 ? 0.4 * k : 2.0 - 0.3 * k;
      g_scn.preambles.push_back(p);
    }
  }
}

void build(int test) {
  g_scn = Scenario();
  switch (test) {
    case 7:
    case 0: {
      // Basic: three carriers, edge hypotheses, offsets
      for (int c = 0; c < 3; ++c) g_scn.carriers.push_back(make_carrier(0, 1, 8, 10 + 3 * c, 7000));
      add_context(0, 0, 3, 0, 1200, 4, 0.0, 100, 0);
      add_context(1, 0, 9, 191, 1200, 4, 1.0 / 4096.0, 150, 0);
      add_context(2, 1, 0, 77, 1300, 4, -1.0 / 2048.0, 120, 0);
      add_context(3, 2, 15, 130, 1250, 4, 1.0 / 1024.0, 180, 0);
      add_context(4, 2, 6, 1, 1400, 4, 0.0, 90, 0);
      break;
    }
    case 1: {
      // Every word length and segment length
      int ctx = 0;
      for (int nw = 0; nw < 3; ++nw) {
        for (int m = 0; m < 3; ++m) {
          const int n = nw_chips(nw);
          const int c = int(g_scn.carriers.size());
          g_scn.carriers.push_back(make_carrier(nw, m, 12, 5 + c, int64_t(n) * 6 + 800));
          add_context(ctx++, c, (5 * c) & 15, 0, 300, 4, 1.0 / 8192.0, 100, 0);
          add_context(ctx++, c, (5 * c + 7) & 15, 191, 300, 4, -1.0 / 4096.0, 130, 0);
        }
      }
      break;
    }
    case 2: {
      // 64 contexts on 16 carriers
      for (int c = 0; c < 16; ++c) g_scn.carriers.push_back(make_carrier(0, c % 3, 40, 3 + c * 40 / 16, 7400));
      for (int k = 0; k < 64; ++k) {
        const int c = k % 16;
        const int h = (k * 37 + 11) % 192;
        add_context(k, c, (k * 7) & 15, h, 1100 + 10 * (k / 16), 4, (k % 5 - 2) / 8192.0,
                    100 + 7 * (k / 16), 0);
      }
      break;
    }
    case 3: {
      // Backlog of 0.8 word next to caught-up contexts
      for (int c = 0; c < 4; ++c) g_scn.carriers.push_back(make_carrier(1, 1, 20, 4 + c, 14500));
      add_context(0, 0, 5, 60, 1000, 4, 1.0 / 8192.0, 1638, 1);
      for (int k = 1; k < 12; ++k) add_context(k, k % 4, k, 20 + 13 * k, 1000, 4, 0.0, 100, 0);
      break;
    }
    case 4: {
      // Kill in mid-block
      g_scn.carriers.push_back(make_carrier(0, 1, 10, 7, 7000));
      add_context(0, 0, 2, 40, 1000, 4, 0.0, 100, 0);
      add_context(1, 0, 11, 150, 1000, 4, 0.0, 110, 0);
      g_scn.contexts[0].kill_mode = 1;
      break;
    }
    case 5: {
      // Eight contexts found in their last Cpre word, 56 others busy
      const int nw = 4096;
      for (int c = 0; c < 16; ++c)
        g_scn.carriers.push_back(make_carrier(2, 1, 83, 2 + c * 83 / 16, 2 * nw + 1800));
      int ctx = 0;
      for (int k = 0; k < 56; ++k) {
        const int c = 1 + k % 15;
        add_context(ctx++, c, k & 15, (k * 29 + 3) % 192, 200 + 16 * (k / 15), 4, 0.0, 100, 0);
      }
      for (int k = 0; k < 8; ++k) {
        Context x;
        x.ctx = ctx++;
        x.carrier = 0;
        x.sig = 2 * k;
        x.h = 10 + 22 * k;
        x.base = 200 + nw;
        x.r = 4;
        x.init_chip = x.base + (nw * 8) / 10;
        x.kill_mode = 2;
        x.group = 1;
        g_scn.contexts.push_back(x);
        Preamble p;
        p.carrier = 0;
        p.sig = x.sig;
        p.first_half = 2 * (200 - 3 * int64_t(nw)) + x.h;
        p.words = 4;
        g_scn.preambles.push_back(p);
      }
      break;
    }
    case 6: {
      // Blocks overwritten before they run
      g_scn.carriers.push_back(make_carrier(0, 0, 20, 5, 8200));
      const int64_t ring = nd::ring_chips(1024);
      add_context(0, 0, 4, 33, 1000, 4, 0.0, ring + 200, 1);
      g_scn.contexts[0].check_from = 2;
      break;
    }
    case 8: {
      // Context numbers used twice
      for (int c = 0; c < 2; ++c) g_scn.carriers.push_back(make_carrier(0, 0, 10, 4 + 5 * c, 10600));
      for (int k = 0; k < 8; ++k) {
        add_context(k, k % 2, k, 12 + 21 * k, 1000, 4, 0.0, 100, 0);
      }
      for (int k = 0; k < 8; ++k) {
        add_context(k, k % 2, 15 - k, 180 - 19 * k, 5200, 4, 1.0 / 8192.0, 100 + k, 0);
      }
      break;
    }
    case 9: {
      // Kills at random times, numbers reused
      for (int c = 0; c < 8; ++c) g_scn.carriers.push_back(make_carrier(0, c % 3, 30, 3 + 4 * c, 11000));
      for (int k = 0; k < 48; ++k) {
        const int c = k % 8;
        add_context(k, c, (k * 5) & 15, (k * 53 + 7) % 192, 1000 + 8 * (k / 8), 4, 0.0, 100 + k, 0);
        g_scn.contexts.back().kill_mode = 3;
      }
      for (int k = 0; k < 48; ++k) {
        const int c = k % 8;
        add_context(k, c, (k * 3 + 1) & 15, (k * 41 + 19) % 192, 5300, 4, 0.0, 100 + k, 0);
      }
      break;
    }
    case 10:
    case 12:
    case 13: {
      // Caught-up contexts around the wrap from 63 to 0. In test 10 the blocks of contexts 0
      // and 1 are ready three chips after the others, so that they wait while the pointer
      // passes 63. In tests 12 and 13 they are ready with the others, so that the pointer comes
      // back to 0 while context 0 waits beside later contexts. Test 12 writes a chip every 41
      // cycles, so that every lane is free again before the next blocks are ready, and so that
      // the 64-cycle scan finds them from a different context each round.
      g_scn.carriers.push_back(make_carrier(0, 1, test == 12 ? 41 : 21, 6, 6600));
      const int ids[] = {0, 1, 2, 3, 4, 5, 20, 21, 22, 23, 40, 41, 42, 43, 58, 59, 60, 61, 62, 63};
      int k = 0;
      for (int id : ids) {
        Context x;
        x.ctx = id;
        x.carrier = 0;
        x.sig = k & 15;
        x.h = (test == 10 && id < 2 ? 46 : 40) + (k & 1);
        x.base = 1000 + 1024;
        x.r = 4;
        x.init_chip = x.base + 100;
        g_scn.contexts.push_back(x);
        ++k;
      }
      Preamble p;
      p.sig = 0;
      p.first_half = 2 * 1000 + 46;
      g_scn.preambles.push_back(p);
      break;
    }
    case 11: {
      // Even and odd hypotheses at 1.28 Mcps on idle lanes, so that every block is dispatched
      // within a chip of its last chip being written. Hypotheses 0 and 32 start their blocks
      // on the last chip of a ring word and read three words.
      Carrier car = make_carrier(0, 1, 332, 9, 1200 + 5 * 1024 + 300);
      car.rate = 0;
      g_scn.carriers.push_back(car);
      const int hyps[] = {0, 1, 32, 33, 100, 191};
      for (int k = 0; k < 6; ++k) {
        add_context(k, 0, (3 * k + 1) & 15, hyps[k], 1200, 4, (k - 2) / 16384.0, 40 + 3 * k, 0);
      }
      break;
    }
    case 14: {
      // Restart of carrier 0 in word 1 of its 32 contexts, which the testbench kills one a
      // cycle afterwards as the controller does. The chips come every 21 cycles, so that blocks
      // of the carrier wait on busy lanes when it restarts. Carrier 1 runs on.
      g_scn.carriers.push_back(make_carrier(0, 1, 21, 6, 3400));
      g_scn.carriers.push_back(make_carrier(0, 1, 40, 9, 7400));
      for (int k = 0; k < 32; ++k) {
        add_context(k, 0, k & 15, (k * 37 + 5) % 192, 1000, 4, 0.0, 100, 0);
        g_scn.contexts.back().kill_mode = 4;
        g_scn.contexts.back().check_from = 99;
      }
      for (int k = 32; k < 40; ++k) {
        add_context(k, 1, k & 15, (k * 29 + 3) % 192, 1100, 4, 1.0 / 8192.0, 100 + k, 0);
      }
      break;
    }
    case 15: {
      // 64 contexts created at the latest lag on the least ring margin, N_W 1024 at 5.12 Mcps.
      // The job's samples are in 96 chips into word 1, its deadline is a word later, and its
      // last pass and the release take up to 2 * N_W + 25 cycles more (delta chips).
      const int nw = 1024;
      const int period = 83;
      const int delta = (2 * nw + 25 + period - 1) / period;
      const int lag = nw + 96 + delta;
      for (int c = 0; c < 16; ++c)
        g_scn.carriers.push_back(make_carrier(0, c % 3, period, 2 + c * period / 16, 5 * nw + 500));
      for (int k = 0; k < 64; ++k) {
        add_context(k, k % 16, (k * 7) & 15, (k * 3) % 192, 200 + 10 * (k / 16), 4,
                    (k % 5 - 2) / 8192.0, lag, 1);
      }
      break;
    }
    case 16: {
      // Pairs at N_W 1024 and 4096 with even and odd hypotheses, beside single carriers. The
      // third pair's secondary lags by ten chips, so that its blocks are often not ready when
      // the primary's block ends.
      add_pair(0, 1, 12, 5, 1000 + 5 * 1024 + 400);
      add_pair(2, 2, 12, 8, 1000 + 5 * 4096 + 400);
      add_pair(0, 0, 12, 11, 1000 + 5 * 1024 + 400, 120);
      g_scn.carriers.push_back(make_carrier(0, 1, 12, 14, 1000 + 5 * 1024 + 400));
      g_scn.carriers.push_back(make_carrier(2, 1, 12, 15, 1000 + 5 * 4096 + 400));
      add_pair_context(0, 0, 3, 0, 1000, 4, 1.0 / 8192.0, 100, 0, 0.5);
      add_pair_context(1, 0, 9, 191, 1000, 4, -1.0 / 4096.0, 140, 0, 0.75);
      add_pair_context(2, 0, 12, 77, 1010, 4, 0.0, 120, 0, 0.2);
      add_pair_context(3, 2, 5, 1, 1000, 4, 1.0 / 16384.0, 110, 0, 0.5);
      add_pair_context(4, 2, 14, 130, 1000, 4, -1.0 / 16384.0, 150, 0, 0.9);
      add_pair_context(5, 4, 7, 32, 1000, 4, 1.0 / 2048.0, 90, 0, 0.4);
      add_pair_context(6, 4, 0, 33, 1020, 4, 0.0, 130, 0, 0.6);
      add_context(7, 6, 11, 64, 1000, 4, 1.0 / 8192.0, 100, 0);
      add_context(8, 6, 2, 15, 1000, 4, 0.0, 160, 0);
      add_context(9, 7, 6, 150, 1000, 4, -1.0 / 8192.0, 120, 0);
      break;
    }
    case 17:
      build_pair_mix(2, (4096 * 8) / 10, 2);
      break;
    case 18:
      build_pair_mix(0, 1128, 0);
      break;
    default:
      break;
  }
}

}  // namespace

extern "C" {

void tbv_setup(int test, int seed) {
  g_codes = nd::make_codes(kGoldCode);
  build(test);
  render(uint32_t(seed) * 7919u + uint32_t(test));
  g_mismatches = 0;
  std::printf("tb_verify: test %d, %zu carriers, %zu contexts\n", test, g_scn.carriers.size(),
              g_scn.contexts.size());
}

int tbv_gold_code() { return kGoldCode; }

void tbv_table(int entry, int* gold_a, int* gold_b, int* cover) {
  const nd::CodeState& s = g_codes.table[size_t(entry)];
  *gold_a = s.gold_a;
  *gold_b = s.gold_b;
  *cover = s.cover;
}

int tbv_num_carriers() { return int(g_scn.carriers.size()); }

void tbv_carrier(int c, int* nw_code, int* period, int* start, int* rate, int* pair,
                 long long* length) {
  const Carrier& car = g_scn.carriers[size_t(c)];
  *nw_code = car.nw_code;
  *pair = car.pair;
  *period = car.period;
  *start = car.start;
  *rate = car.rate;
  *length = car.length;
}

int tbv_chip(int c, long long a) {
  const Carrier& car = g_scn.carriers[size_t(c)];
  if (a < 0 || a >= car.length) return 0;
  return car.chips[size_t(a)];
}

int tbv_num_ctx() { return int(g_scn.contexts.size()); }

void tbv_ctx(int i, int* ctx, int* carrier, int* sig, int* h, long long* base, int* nw_code,
             int* m_code, int* r, long long* init_chip, int* kill_mode, int* group,
             int* paired) {
  const Context& c = g_scn.contexts[size_t(i)];
  const Carrier& car = g_scn.carriers[size_t(c.carrier)];
  *ctx = c.ctx;
  *carrier = c.carrier;
  *sig = c.sig;
  *h = c.h;
  *base = c.base;
  *nw_code = car.nw_code;
  *m_code = car.m_code;
  *r = c.r;
  *init_chip = c.init_chip;
  *kill_mode = c.kill_mode;
  *group = c.group;
  *paired = c.paired;
}

// Compare one word statistic with the model, 1 on a mismatch
int tbv_check(int i, int word, int t_e, int t_o, int t_l, int u_e, int u_o, int u_l, int s_re,
              int s_im, int su_re, int su_im) {
  const Context& c = g_scn.contexts[size_t(i)];
  if (word < c.check_from) return 0;
  const Carrier& car = g_scn.carriers[size_t(c.carrier)];
  const int nw = nw_chips(car.nw_code);
  const int m = m_chips(car.m_code);
  const int64_t bw = c.base + int64_t(word - 1) * nw;
  const int64_t first_half = 2 * bw - 1;
  std::vector<nd::Cint> r(size_t(2 * nw + 200));
  for (size_t k = 0; k < r.size(); ++k) r[k] = sample(car, first_half + int64_t(k));
  nd::WordStats e;
  if (c.paired) {
    const Carrier& second = g_scn.carriers[size_t(c.carrier + 1)];
    std::vector<nd::Cint> q(r.size());
    for (size_t k = 0; k < q.size(); ++k) q[k] = sample(second, first_half + int64_t(k));
    e = nd::word_stats_pair(r, 1, q, 1, c.h, c.sig, nw, m, g_codes);
  } else {
    e = nd::word_stats(r, 1, c.h, c.sig, nw, m, g_codes);
  }
  const bool ok = uint32_t(t_e) == e.t_early && uint32_t(t_o) == e.t_ontime &&
                  uint32_t(t_l) == e.t_late && uint32_t(u_e) == e.u_early &&
                  uint32_t(u_o) == e.u_ontime && uint32_t(u_l) == e.u_late &&
                  s_re == e.s_ontime.re && s_im == e.s_ontime.im && su_re == e.su_ontime.re &&
                  su_im == e.su_ontime.im;
  if (!ok) {
    ++g_mismatches;
    std::printf(
        "MISMATCH ctx %d word %d: T %u %u %u U %u %u %u S %d %d SU %d %d, model T %u %u %u U %u "
        "%u %u S %lld %lld SU %lld %lld\n",
        c.ctx, word, uint32_t(t_e), uint32_t(t_o), uint32_t(t_l), uint32_t(u_e), uint32_t(u_o),
        uint32_t(u_l), s_re, s_im, su_re, su_im, e.t_early, e.t_ontime, e.t_late, e.u_early,
        e.u_ontime, e.u_late, (long long)e.s_ontime.re, (long long)e.s_ontime.im,
        (long long)e.su_ontime.re, (long long)e.su_ontime.im);
  }
  return ok ? 0 : 1;
}

int tbv_mismatches() { return g_mismatches; }

}  // extern "C"
