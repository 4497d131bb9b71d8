// Word statistics at the expected level

#include <cmath>
#include <cstdio>
#include <vector>

#include "nd_channel.h"
#include "nd_model.h"
#include "tb_levels.h"

namespace {

constexpr double kMinSigmas = 4.5;
constexpr int kTrials = 120;

// Sampling spread of a sigma count over 120 trials
constexpr double kSureSpread = 0.3;

std::vector<nd::Cint> requantize(const std::vector<nd::Iq>& samples) {
  nd::Agc agc;
  agc.restart(0x190, 0x50, true);
  std::vector<nd::Cint> v;
  for (const nd::Iq& x : samples) {
    int u_i = 0, u_q = 0;
    agc.take(x, u_i, u_q);
    v.push_back(nd::Cint{nd::level_value(u_i), nd::level_value(u_q)});
  }
  return v;
}

// Mean over standard deviation of the distance to the threshold
double sigmas(const std::vector<double>& x, double threshold) {
  double sum = 0, squares = 0;
  for (double v : x) {
    sum += v;
    squares += v * v;
  }
  double mean = sum / x.size();
  double spread = std::sqrt(std::max(1e-9, squares / x.size() - mean * mean));
  return (mean - threshold) / spread;
}

struct Sigmas {
  double cpre = 0;
  double cuw = 0;
};

// Cpre and CUW statistics of terminals at a level, in sigmas over the thresholds
Sigmas measure(const nd::Codes& codes, const nd::CarrierConfig& cfg, double level, double freq) {
  int nw = cfg.nw();

  // Estimate the noise from the search statistics of one noise-only slot
  nd::ChannelConfig ch;
  ch.nw = nw;
  ch.seed = 7 + cfg.nw_code;
  nd::Channel noise(ch);
  std::vector<nd::Cint> v = requantize(noise.next(2 * (nw + 100)));
  nd::StatGrid t = nd::search_stats(v, 2, nw, cfg.m(), codes);
  double sum = 0;
  for (const auto& row : t)
    for (uint32_t x : row) sum += x;
  double mean = sum / nd::kStatsPerJob;

  std::vector<double> cpre, cuw;
  for (int k = 0; k < kTrials; ++k) {
    ch.seed = 1000 + k;
    nd::Channel channel(ch);
    nd::Terminal term;
    term.sig = k % 16;
    term.start_half = 200;
    term.ec_n0_db = level;
    term.freq_hz = (k % 2 ? 1 : -1) * freq;
    term.phase = 0.1 * k;
    term.words = 1;
    term.cuw = true;
    channel.add(term);
    std::vector<nd::Cint> r = requantize(channel.next(2 * (2 * nw + 200)));
    cpre.push_back(nd::word_stats(r, 200, 0, term.sig, nw, cfg.m(), codes).cpre());
    cuw.push_back(nd::word_stats(r, 200 + 2 * nw, 0, term.sig, nw, cfg.m(), codes).cuw());
  }
  return {sigmas(cpre, cfg.xi_cpre / 16.0 * mean), sigmas(cuw, cfg.xi_cuw / 16.0 * mean)};
}

}  // namespace

int main() {
  nd::Codes codes = nd::make_codes(1);
  int failures = 0;

  // Statistics at the expected level over the crossing
  for (int nw_code = 0; nw_code < 3; ++nw_code) {
    for (int m_code = 0; m_code < 3; ++m_code) {
      for (int xi : {0x50, 0xa0}) {
        for (double edge : {0.0, 0.96}) {
          nd::CarrierConfig cfg;
          cfg.rate = 2;
          cfg.nw_code = nw_code;
          cfg.m_code = m_code;
          cfg.xi_cpre = static_cast<uint8_t>(xi);
          cfg.xi_cuw = static_cast<uint8_t>(xi);
          double freq = edge * 5.12e6 / (2.0 * cfg.m());
          double level = tb::crossing_db(cfg, freq) + tb::kExpectedMarginDb;
          Sigmas z = measure(codes, cfg, level, freq);
          bool ok = z.cpre >= kMinSigmas && z.cuw >= kMinSigmas;
          if (!ok) ++failures;
          printf("top_levels: N_W %4d M %3d xi 0x%02x offset %.2f: %6.2f dB, Cpre %5.2f and CUW "
                 "%5.2f sigmas over the threshold%s\n",
                 cfg.nw(), cfg.m(), xi, edge, level, z.cpre, z.cuw, ok ? "" : "  FAILED");
          fflush(stdout);
        }
      }
    }
  }

  // Statistics at the level of a sure report, no closer to the thresholds than the study's
  nd::CarrierConfig op = tb::operating_point();
  Sigmas base = measure(codes, op, tb::kSureEcN0Db, 0.0);
  printf("top_levels: operating point at %.2f dB: Cpre %5.2f and CUW %5.2f sigmas\n",
         tb::kSureEcN0Db, base.cpre, base.cuw);
  for (int nw_code = 1; nw_code < 3; ++nw_code) {
    for (int m_code = 0; m_code < nw_code; ++m_code) {
      for (double edge : {0.0, 0.96}) {
        nd::CarrierConfig cfg = op;
        cfg.nw_code = nw_code;
        cfg.m_code = m_code;
        double freq = edge * 5.12e6 / (2.0 * cfg.m());
        double level = tb::sure_level(cfg, freq);
        Sigmas z = measure(codes, cfg, level, freq);
        bool ok = z.cpre >= base.cpre - kSureSpread && z.cuw >= base.cuw - kSureSpread;
        if (!ok) ++failures;
        printf("top_levels: sure level N_W %4d M %3d offset %.2f: %6.2f dB, Cpre %5.2f and CUW "
               "%5.2f sigmas%s\n",
               cfg.nw(), cfg.m(), edge, level, z.cpre, z.cuw, ok ? "" : "  FAILED");
        fflush(stdout);
      }
    }
  }
  printf("top_levels: %s (%d failed)\n", failures ? "FAILED" : "PASSED", failures);
  return failures ? 1 : 0;
}
