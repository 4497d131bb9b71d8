// Paired-carrier helpers

#ifndef TB_PAIRS_H
#define TB_PAIRS_H

#include <cmath>
#include <cstdint>
#include <memory>
#include <vector>

#include "tb_scenario.h"

namespace tb {

// Configuration with PAIR set, for carrier 2k of a pair
inline nd::CarrierConfig paired(nd::CarrierConfig c) {
  c.pair = true;
  return c;
}

// Branch gains of a fixed split with given phases
inline nd::BranchGains split_gains(double primary_share, double phase0, double phase1) {
  nd::BranchGains g;
  g.gain[0] = std::polar(std::sqrt(2.0 * primary_share), phase0);
  g.gain[1] = std::polar(std::sqrt(2.0 * (1.0 - primary_share)), phase1);
  return g;
}

// Reports of pairs seen against the model's, and every paired carrier's reports flagged
inline void check_pair_flags(Env& env) {
  size_t seen_pairs = 0, model_pairs = 0;
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    const bool pair_carrier = d.carrier % 2 == 0 && env.model.paired(d.carrier + 1);
    if (d.pair) ++seen_pairs;
    if (d.pair) expect(d.carrier % 2 == 0, "pair report on odd carrier %d", d.carrier);
    if (pair_carrier && !d.pair)
      info("report of carrier %d without the pair flag while the pair is in force: %s", d.carrier,
           describe(s.words).c_str());
  }
  for (const nd::ReportRecord& m : env.model.reports)
    if (m.fields.pair) ++model_pairs;
  info("pair reports: %zu seen, %zu predicted", seen_pairs, model_pairs);
  expect_eq(seen_pairs, model_pairs, "reports with the pair flag against the model");
}

// Compare the primary's NOISE and STATUS.NOISE_VALID with the model when no job is near
inline void check_pair_noise(Env& env, int primary, const char* when) {
  uint32_t status = env.read_carrier(primary, reg::kCStatus);
  uint32_t noise = env.read_carrier(primary, reg::kNoise);
  bool valid = (status & reg::kCStatusNoiseValid) != 0;
  info("%s: carrier %d NOISE %u valid %d, model %u valid %d", when, primary, noise, valid,
       env.model.noise(primary), env.model.noise_valid(primary));
  expect_eq(valid, env.model.noise_valid(primary), "STATUS.NOISE_VALID of the pair");
  if (valid && env.model.noise_valid(primary))
    expect_eq(noise, env.model.noise(primary), "NOISE of the pair");
}

// PAIR_ORDERk as read, PSLVERR counted as an error
inline uint32_t read_pair_order(Env& env, int pair) {
  ApbResponse r = env.bench.access(false, reg::pair_order(pair));
  expect(!r.slverr, "PAIR_ORDER%d read: PSLVERR", pair);
  return r.rdata;
}

// Noise on both branches of a pair, topped up as it runs out
class PairNoise {
 public:
  PairNoise(Env& env, int primary, const nd::CarrierConfig& cfg, uint64_t seed)
      : env_(env), primary_(primary) {
    nd::ChannelConfig ch;
    ch.chip_rate = 1.28e6 * (1 << cfg.rate);
    ch.noise_rms = kNoiseRms;
    ch.gold_code = env.glb.gold_code;
    ch.nw = cfg.nw();
    ch.seed = seed;
    channel_.reset(new nd::DualChannel(ch));
  }

  // Queue beats on both branches
  void queue(size_t beats) {
    std::vector<nd::Iq> first, second;
    channel_->next(beats, first, second);
    env_.bench.axis.append(primary_, to_tdata(first));
    env_.bench.axis.append(primary_ + 1, to_tdata(second));
  }

  // Keep at least some beats queued on the primary
  void top_up(size_t least, size_t chunk) {
    const auto& s = env_.bench.axis.streams[primary_];
    if (s.tdata.size() - s.next < least) queue(chunk);
  }

 private:
  Env& env_;
  int primary_;
  std::unique_ptr<nd::DualChannel> channel_;
};

}  // namespace tb

#endif
