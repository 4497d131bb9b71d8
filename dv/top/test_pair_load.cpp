// Paired carriers under load

#include <algorithm>
#include <cmath>
#include <vector>

#include "tb_counts.h"
#include "tb_pairs.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint64_t kLatencyLimit = 4250;  // 10 us at 425 MHz

// Eight pairs of one configuration on all sixteen carriers
std::vector<Lane> eight_pairs(const nd::CarrierConfig& cfg, int offset_step) {
  std::vector<Lane> lanes(kCarriers / 2);
  for (int k = 0; k < kCarriers / 2; ++k) {
    lanes[k].carrier = 2 * k;
    lanes[k].cfg = paired(cfg);
    lanes[k].cfg.agc_gain_init = kGainInit;
    lanes[k].cfg.window_offset = static_cast<uint16_t>(offset_step * 2 * k);
  }
  return lanes;
}

// No dropped hypothesis and no ring overflow on any carrier
void check_no_drops(Env& env, const char* what) {
  uint32_t dropped_hyps = 0, overflows = 0, dropped_cands = 0;
  for (int c = 0; c < kCarriers; ++c) {
    dropped_hyps += env.read_carrier(c, reg::kDroppedHyps);
    overflows += env.read_carrier(c, reg::kOverflows);
    dropped_cands += env.read_carrier(c, reg::kDroppedCands);
  }
  info("%s: %zu reports, %u dropped hypotheses, %u overflows, %u dropped candidates", what,
       env.ring.seen.size(), dropped_hyps, overflows, dropped_cands);
  expect_eq(dropped_hyps, 0, "DROPPED_HYPS");
  expect_eq(overflows, 0, "OVERFLOWS");
}

// Paired contexts of the model that stayed live together for three word periods from the
// latest creation among them
size_t paired_busy(const Env& env, int nw) {
  uint64_t latest = 0;
  for (const nd::EndingRecord& e : env.model.endings)
    if (e.context.paired && e.ending != nd::Ending::kReject)
      latest = std::max(latest, e.context.created_chip);
  size_t busy = 0;
  for (const nd::EndingRecord& e : env.model.endings)
    if (e.context.paired && e.context.created_chip <= latest &&
        e.chip >= latest + 3 * static_cast<uint64_t>(nw))
      ++busy;
  return busy;
}

}  // namespace

TB_TEST(pair_envelope, 8000000) {
  setup_block(env, 128, 1);
  env.use_pairs();

  // Let every mismatch through, so that the drops and latencies are still measured
  Log::get().error_limit = 1000;
  std::vector<Lane> lanes = eight_pairs(operating_point(), 37);
  std::vector<Truth> truth;
  for (Lane& lane : lanes) {
    const int c = lane.carrier;

    // Two terminals at the level of a sure report, two strong enough for the truth check
    for (int k = 0; k < 4; ++k) {
      int sig = (c + 5 * k) % 16;
      double h = 8 + 45 * k + (c % 3);
      double freq = 700.0 * k - 1000.0;
      double level = k % 2 ? -12.0 : sure_level(lane.cfg, freq);
      lane.terminals.push_back(terminal_at(lane.cfg, 1, h, sig, level, freq, 8, true));
      if (k % 2) truth.push_back({c, sig, 1, h, freq, 1});
    }
  }
  info("eight pairs at 5.12 Mcps, N_W 4096, R 8, terminals at %.2f dB and -12 dB per branch",
       sure_level(lanes[0].cfg, -1000.0));
  recommend_nearfar(lanes);
  expect(admitting_capacity(lanes, {kCapacityReal}) == kCapacityReal, "pair envelope refused");
  start_lanes(env, lanes, 11, 22);
  run_lanes(env, lanes);
  finish(env, truth);
  check_pair_flags(env);
  check_counter_ranges(env);
  check_no_drops(env, "pair envelope");
  size_t busy = paired_busy(env, lanes[0].cfg.nw());
  info("model: %zu paired contexts live together for three word periods", busy);
  expect(busy >= 32, "model: %zu paired contexts busy for three word periods, 32 wanted", busy);
  Latency l = measure_latency(env, lanes, kLatencyLimit);
  info("pair envelope latency: worst %llu cycles (%.2f us), mean %.0f cycles, %zu reports",
       static_cast<unsigned long long>(l.worst), l.worst / 425.0, l.mean, l.count);
}

// Eight paired contexts first found in their last Cpre word beside 24 busy paired contexts
TB_TEST(pair_late_find, 8000000) {
  setup_block(env, 128, 1);
  env.use_pairs();

  // Let every mismatch through, so that the drops and latencies are still measured
  Log::get().error_limit = 1000;
  std::vector<Lane> lanes = eight_pairs(operating_point(), 37);
  const int r = lanes[0].cfg.r;
  const int nw = lanes[0].cfg.nw();
  std::vector<Truth> truth;

  // Four busy preambles on each of pairs 0 to 5, pair 6 on noise alone
  for (int p = 0; p < 6; ++p) {
    Lane& lane = lanes[p];
    const int c = lane.carrier;
    for (int k = 0; k < 4; ++k) {
      int sig = (c + 5 * k) % 16;
      double h = 8 + 45 * k + (c % 3);
      double freq = 700.0 * k - 1000.0;
      lane.terminals.push_back(
          terminal_at(lane.cfg, 1, h, sig, sure_level(lane.cfg, freq), freq, r, true));
    }
  }

  // Eight preambles on pair 7 cut at its restart two word periods later, so that its slot 1
  // holds their word R and the busy contexts have caught up when the late ones are created. The
  // job of slot 0 releases no candidate, because the noise estimate is not yet valid.
  Lane& late = lanes[7];
  late.delay = 2 * word_cycles(env, late.cfg);
  late.slots = 5;
  for (int k = 0; k < 8; ++k) {
    double h = 6 + 23 * k;
    double freq = 400.0 * k - 1500.0;
    nd::Terminal t =
        terminal_at(late.cfg, 1, h, 2 * k, sure_level(late.cfg, freq), freq, r, true);
    t.start_half -= 2.0 * nw * (r - 1);
    late.terminals.push_back(t);
    truth.push_back({late.carrier, 2 * k, 1, h, freq, 1});
  }
  info("24 busy paired contexts on pairs 0 to 5, 8 late ones on pair 7 first searched at word %d",
       r);
  recommend_nearfar(lanes);
  start_lanes(env, lanes, 11, 24);
  run_lanes(env, lanes);
  finish(env, truth);
  check_pair_flags(env);
  check_counter_ranges(env);
  check_no_drops(env, "pair late find");

  // Creation of the late contexts in the model, against the slot-2 start of pair 7
  const uint64_t slot2 = slot_start(late.cfg, 2);
  for (const nd::EndingRecord& e : env.model.endings)
    if (e.carrier == late.carrier && e.context.slot == 1)
      info("model: pair 7 sig %d context created at chip %llu, %.2f word into verification "
           "word 1",
           e.sig, static_cast<unsigned long long>(e.context.created_chip),
           (static_cast<double>(e.context.created_chip) - static_cast<double>(slot2)) / nw);
  Latency l = measure_latency(env, lanes, kLatencyLimit);
  info("pair late-find latency: worst %llu cycles (%.2f us), mean %.0f cycles, %zu reports",
       static_cast<unsigned long long>(l.worst), l.worst / 425.0, l.mean, l.count);
}

// Running reject on pair 0 while eight new paired contexts catch up on pair 7, at N_W 1024
TB_TEST(pair_running_reject, 4000000) {
  setup_block(env, 16, 1);
  env.use_pairs();

  // Thresholds of a pair at L 4
  nd::CarrierConfig cfg = fast_config(6, 3);
  cfg.xi_cpre = 0x60;
  cfg.xi_ver = 0x28;
  cfg.xi_cuw = 0x60;
  std::vector<Lane> lanes = eight_pairs(cfg, 0);
  const int r = cfg.r;
  const int nw = cfg.nw();

  // A at h 46 from slot 1, B at the same cell three words later and 3 dB stronger, offsets one
  // turn a word period apart
  const int sig = 4;
  const double h = 46;
  const uint32_t lag = 3;
  lanes[0].terminals.push_back(terminal_at(cfg, 1, h, sig, -9.0, 2000.0, r, true));
  lanes[0].terminals.push_back(terminal_at(cfg, 1 + lag, h, sig, -6.0, -3000.0, r, true));

  // Eight preambles on pair 7 from slot R, found by the job that runs while A's last word ends
  for (int k = 0; k < 8; ++k)
    lanes[7].terminals.push_back(
        terminal_at(cfg, static_cast<uint32_t>(r), 10 + 22 * k, 8 + k, -6.0, 500.0 * k - 1800.0,
                    r, true));
  recommend_nearfar(lanes);
  expect(admitting_capacity(lanes, {kCapacityReal}) == kCapacityReal, "eight pairs refused");
  start_lanes(env, lanes, 1 + lag + static_cast<uint32_t>(r) + 2, 62, 300);
  run_lanes(env, lanes);

  // A's context ends as a running reject, and B is reported from its cell
  const uint32_t cell =
      static_cast<uint32_t>(2 * slot_start(cfg, 1) + static_cast<uint64_t>(h)) %
      static_cast<uint32_t>(2 * nw);
  int at_cell = 0;
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    if (d.carrier != 0 || d.sig != sig || nd::pos_distance(d.pos, cell, nw) > 2) continue;
    ++at_cell;
    info("pair 0 report at the cell: %s", describe(s.words).c_str());
  }
  int model_at_cell = 0;
  for (const nd::ReportRecord& m : env.model.reports)
    if (m.fields.carrier == 0 && m.fields.sig == sig &&
        nd::pos_distance(m.fields.pos, cell, nw) <= 2)
      ++model_at_cell;
  for (const nd::EndingRecord& e : env.model.endings) {
    if (e.carrier == 0 && e.sig == sig)
      info("model: pair 0 context from slot %u ended %d reason %d at chip %llu", e.context.slot,
           static_cast<int>(e.ending), static_cast<int>(e.reason),
           static_cast<unsigned long long>(e.chip));
    if (e.carrier == 14 && e.context.slot == static_cast<uint32_t>(r))
      info("model: pair 7 sig %d context created at chip %llu", e.sig,
           static_cast<unsigned long long>(e.context.created_chip));
  }
  info("reports at the cell: %d seen, %d predicted", at_cell, model_at_cell);
  expect(model_at_cell >= 1, "model: no report at the cell of B");
  expect_eq(at_cell, model_at_cell, "reports at the cell of A and B");
  env.compare_reports();
  env.check_counters();
  check_pair_flags(env);
  check_counter_ranges(env);
}
