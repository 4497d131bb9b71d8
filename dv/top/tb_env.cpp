// Top-level test environment

#include "tb_env.h"

#include <algorithm>
#include <cmath>
#include <map>
#include <string>
#include <tuple>

namespace tb {

namespace {

const char* reason_name(nd::Reason r) {
  static const char* names[] = {"none",     "missed",    "timeout",  "reconfigured",
                                "disabled", "duplicate", "displaced", "near-far",
                                "running"};
  const int i = static_cast<int>(r);
  return i <= 8 ? names[i] : "unknown";
}

// Print what the model did with a terminal's signature and position: the search statistic and
// thresholds of each job in its slots, and each context at its position with its words and the
// contexts of the carrier within the near-far span that were live beside it
void explain_miss(const nd::Model& model, int carrier, int sig, uint32_t pos, double h, int nw,
                  int64_t low, int64_t high) {
  int h_low = std::max(0, static_cast<int>(std::floor(h)) - 1);
  int h_high = std::min(nd::kNumHyps - 1, static_cast<int>(std::ceil(h)) + 1);
  for (const nd::JobRecord& j : model.jobs) {
    if (j.carrier != carrier || static_cast<int64_t>(j.slot) < low ||
        static_cast<int64_t>(j.slot) > high)
      continue;
    uint32_t best = 0;
    int best_h = -1;
    for (int x = h_low; x <= h_high && j.t.size() == nd::kNumHyps; ++x) {
      if (j.t[x][sig] > best) {
        best = j.t[x][sig];
        best_h = x;
      }
    }
    const char* found = "no candidate";
    for (const nd::Candidate& cand : j.peaks.released)
      if (cand.sig == sig && nd::pos_distance(cand.pos, pos, nw) <= 2) found = "released";
    info("  model job slot %u (start chip %llu): T %u at h %d, Th_Cpre %u, Tprev %u, Lmax %u, "
         "Th_search %u, Tjob %u, %s%s",
         j.slot, static_cast<unsigned long long>(j.start_chip), best, best_h, j.th_cpre,
         j.tprev, j.lmax, j.th_search, j.tjob, found, j.race & nd::kRaceSearch ? ", race" : "");
  }
  for (const nd::EndingRecord& e : model.endings) {
    if (e.carrier != carrier || e.sig != sig || nd::pos_distance(e.pos, pos, nw) > 2 ||
        static_cast<int64_t>(e.context.slot) < low || static_cast<int64_t>(e.context.slot) > high)
      continue;
    const nd::Context& x = e.context;
    info("  model context %d from slot %u pos %u: ending %d reason %s at chip %llu, PW %d MD %d, "
         "Cpre level %u",
         e.ctx, x.slot, x.pos, static_cast<int>(e.ending), reason_name(e.reason),
         static_cast<unsigned long long>(e.chip), x.pw, x.md, x.live_cpre);
    for (const nd::WordRecord& w : model.words) {
      if (w.ctx != e.ctx || w.carrier != carrier || w.end_chip < x.created_chip ||
          w.end_chip > e.chip)
        continue;
      info("    word %d at chip %llu: Cpre %u, CUW %u, Th_ver %u, Th_CUW %u, %s", w.word,
           static_cast<unsigned long long>(w.end_chip), w.stats.cpre(), w.stats.cuw(), w.th_ver,
           w.th_cuw, w.decision.passed ? "passed" : "missed");
    }
    for (const nd::EndingRecord& y : model.endings) {
      if (y.carrier != carrier || &y == &e || nd::pos_distance(y.pos, x.pos, nw) > nd::kNearFarSpan)
        continue;
      if (y.context.created_chip > e.chip || y.chip < x.created_chip) continue;
      info("    beside it: sig %d pos %u from slot %u, ending %d reason %s at chip %llu, Cpre "
           "level %u, near-far value %u",
           y.sig, y.pos, y.context.slot, static_cast<int>(y.ending), reason_name(y.reason),
           static_cast<unsigned long long>(y.chip), y.context.live_cpre, y.context.near_cpre);
    }
  }
}

}  // namespace

Env::Env(uint64_t seed)
    : dut(new Dut), bench(dut.get(), seed), ring(bench), seed(seed) {
  bench.finished = [] { return Verilated::gotFinish(); };
  bench.resume = [] { Verilated::gotFinish(false); };
  bench.progress_every = 250000;
  bench.axis.on_beat = [this](int carrier, uint32_t tdata, uint64_t) {
    model.beat_tdata(carrier, tdata);
  };
  bench.axis.on_tick = [this](uint64_t) { model.frame_tick(); };
  for (int c = 0; c < kCarriers; ++c) cfg[c] = nd::CarrierConfig();
}

Env::~Env() { dut->final(); }

void Env::power_on() {
  info("reset");
  bench.reset(8);
  reset_model();
  ctrl_enable = false;
  dma_enable = false;
  capacity = kCapacityReal;

  // Wait for the segment-start table built after reset
  uint64_t start = bench.now();
  bench.wait_until(
      [&] {
        return bench.now() - start >= kTableBuildCycles &&
               (bench.read(reg::kStatus) & reg::kStatusTableBuilding) == 0;
      },
      3 * kTableBuildCycles, "segment-start table built after reset");
  info("segment-start table built");
}

void Env::reset_model() {
  model = nd::Model();
  glb = nd::GlobalConfig();
  placed.clear();
  for (int c = 0; c < kCarriers; ++c) beat_base[c] = bench.axis.streams[c].taken.size();
}

void Env::use_pairs() {
  pairs = true;
  Log::get().error_limit = std::max(Log::get().error_limit, 100);
  bench.on_apb_edge = [this](const ApbRequest& request) {
    if (!request.write || request.addr != edge_addr_ || !edge_action_) return;
    std::function<void()> action = std::move(edge_action_);
    edge_action_ = nullptr;
    edge_cycle = bench.now();
    action();
  };
  uint32_t version = bench.read(reg::kVersion);
  info("pair mode, VERSION 0x%08x", version);
  expect_eq(version, reg::kVersionValue, "VERSION of the block that pairs carriers");
}

void Env::set_ctrl(bool enable, bool dma) {
  glb.enable = enable;
  if (pairs) at_write(reg::kCtrl, [this] { model.set_global(glb); });
  bench.write(reg::kCtrl, (enable ? reg::kCtrlEnable : 0) | (dma ? reg::kCtrlDmaEnable : 0));
  ctrl_enable = enable;
  dma_enable = dma;
  if (!pairs) model.set_global(glb);
}

void Env::set_gold_code(uint16_t code) {
  glb.gold_code = code;
  if (pairs) at_write(reg::kGoldCode, [this] { model.set_global(glb); });
  bench.write(reg::kGoldCode, code);
  if (!pairs) model.set_global(glb);
  uint64_t start = bench.now();
  bench.wait_until(
      [&] {
        return bench.now() - start >= kTableBuildCycles &&
               (bench.read(reg::kStatus) & reg::kStatusTableBuilding) == 0;
      },
      3 * kTableBuildCycles, "segment-start table rebuilt");
}

void Env::set_capacity(uint32_t value) {
  bench.write(reg::kCapacity, value);
  capacity = value;
  glb.capacity = static_cast<uint16_t>(value);
  model.set_global(glb);
}

void Env::set_search(uint8_t exclusion, uint8_t sidelobe, int noise_shift, uint32_t floor) {
  bench.write(reg::kSearchCfg,
              exclusion | (uint32_t{sidelobe} << 8) | (static_cast<uint32_t>(noise_shift) << 16));
  bench.write(reg::kNoiseFloor, floor);
  glb.exclusion = exclusion;
  glb.sidelobe = sidelobe;
  glb.noise_shift = noise_shift;
  glb.noise_floor = floor;
  model.set_global(glb);
}

uint32_t Env::cfg3_value(int carrier, const nd::CarrierConfig& config) const {
  return (config.cfg3() & ~reg::kCfg3NearfarMask) |
         (static_cast<uint32_t>(nearfar[carrier]) << reg::kCfg3NearfarLsb & reg::kCfg3NearfarMask);
}

uint32_t Env::commit(int carrier, const nd::CarrierConfig& config) {
  stage_commit(carrier, config);
  return commit_staged(carrier, config);
}

void Env::stage_commit(int carrier, const nd::CarrierConfig& config) {
  uint32_t cfg3 = cfg3_value(carrier, config);
  bench.write(reg::carrier(carrier, reg::kCfg0), config.cfg0());
  bench.write(reg::carrier(carrier, reg::kCfg1), config.cfg1());
  bench.write(reg::carrier(carrier, reg::kCfg2), config.cfg2());
  bench.write(reg::carrier(carrier, reg::kCfg3), cfg3);
  bench.write(reg::kError, 0x7);
}

uint32_t Env::commit_staged(int carrier, const nd::CarrierConfig& config) {
  uint32_t cfg3 = cfg3_value(carrier, config);

  // In pair mode the model decides the commit at its edge, and the block must agree
  nd::CarrierConfig held =
      nd::CarrierConfig::from_regs(config.cfg0(), config.cfg1(), config.cfg2(), cfg3);
  model_admitted = true;
  if (pairs)
    at_write(reg::carrier(carrier, reg::kCommit),
             [this, carrier, held] { model_admitted = model.commit(carrier, held); });
  ApbResponse r = bench.access(true, reg::carrier(carrier, reg::kCommit), 1);
  expect(!r.slverr, "commit of carrier %d: PSLVERR", carrier);
  expect(r.waits <= 64, "commit of carrier %d took %u wait states", carrier, r.waits);
  uint32_t errors = bench.read(reg::kError);
  if (pairs) {
    bool refused = (errors & (reg::kErrorConfig | reg::kErrorAdmission)) != 0;
    expect(refused != model_admitted, "commit of carrier %d cfg0 0x%08x: block %s it, model %s it",
           carrier, config.cfg0(), refused ? "refused" : "admitted",
           model_admitted ? "admitted" : "refused");
    if (model_admitted) {
      cfg[carrier] = held;
      if (held.pair && carrier % 2 == 0) cfg[carrier + 1] = held;
    }
    info("commit carrier %d cfg0 0x%08x cfg3 0x%08x (NEARFAR %u): error 0x%x, model %s", carrier,
         config.cfg0(), cfg3, nearfar[carrier], errors, model_admitted ? "admitted" : "refused");
    return errors & (reg::kErrorConfig | reg::kErrorAdmission);
  }

  // Give the model the configuration as the registers hold it, NEARFAR included
  if ((errors & (reg::kErrorConfig | reg::kErrorAdmission)) == 0) {
    cfg[carrier] = held;
    model.commit(carrier, held);
  }
  info("commit carrier %d cfg0 0x%08x cfg3 0x%08x (NEARFAR %u): error 0x%x", carrier,
       config.cfg0(), cfg3, nearfar[carrier], errors);
  return errors & (reg::kErrorConfig | reg::kErrorAdmission);
}

void Env::stream(int carrier, const std::vector<nd::Iq>& samples, uint64_t start) {
  bench.axis.append(carrier, to_tdata(samples));
  bench.axis.pace(carrier, start, chip_num(), chip_den(carrier));
}

uint64_t Env::beat_cycle(int carrier, size_t index) const {
  const auto& taken = bench.axis.streams[carrier].taken;
  if (index >= taken.size()) fatal("beat %zu of carrier %d was never taken", index, carrier);
  return taken[index];
}

void Env::drain(uint64_t serve_every) {
  uint64_t next = bench.now() + serve_every;
  while (!bench.axis.idle()) {
    bench.step();
    if (bench.now() >= next) {
      ring.service();
      next = bench.now() + serve_every;
    }
  }
}

void Env::run(uint64_t cycles, uint64_t serve_every) {
  uint64_t end = bench.now() + cycles;
  uint64_t next = bench.now() + serve_every;
  while (bench.now() < end) {
    bench.step();
    if (bench.now() >= next) {
      ring.service();
      next = bench.now() + serve_every;
    }
  }
}

uint64_t Env::beats_by(int carrier, uint64_t cycle) const {
  const auto& taken = bench.axis.streams[carrier].taken;
  return static_cast<uint64_t>(std::upper_bound(taken.begin(), taken.end(), cycle) - taken.begin());
}

uint32_t Env::carrier_race(int c) const {
  uint32_t race = 0;
  for (const nd::JobRecord& j : model.jobs)
    if (j.carrier == c) race |= j.race;
  for (const nd::WordRecord& w : model.words)
    if (w.carrier == c) race |= w.race;
  for (const nd::EndingRecord& e : model.endings)
    if (e.carrier == c) race |= e.race;
  return race;
}

std::vector<Epoch> Env::epochs(int c) const {
  std::vector<Epoch> list;
  const auto& restarts = model.restarts[c];
  for (size_t i = 0; i < restarts.size(); ++i) {
    Epoch e;
    e.begin = beat_base[c] + restarts[i].beat;
    e.end = i + 1 < restarts.size() ? beat_base[c] + restarts[i + 1].beat : ~0ull;
    e.cfg = restarts[i].cfg;
    e.running = restarts[i].running;
    list.push_back(e);
  }
  return list;
}

double Env::report_half(const SeenReport& s, const Epoch& epoch) const {
  if (bench.axis.ticks) return -1.0;
  Report d = decode(s.words);
  int64_t ring_half = 2 * epoch.cfg.nw();
  int64_t start = 2 * (static_cast<int64_t>(epoch.cfg.window_offset) +
                       static_cast<int64_t>(d.slot) * epoch.cfg.nw());
  int64_t h = ((static_cast<int64_t>(d.pos) - start) % ring_half + ring_half) % ring_half;
  if (h > 191) return -1.0;
  return static_cast<double>(epoch.begin) + static_cast<double>(start + h);
}

int Env::report_epoch(const SeenReport& s) const {
  Report d = decode(s.words);
  uint64_t when = s.bresp_cycle ? s.bresp_cycle : s.read_cycle;
  double late = static_cast<double>(beats_by(d.carrier, when));
  std::vector<Epoch> list = epochs(d.carrier);
  int fallback = -1;
  for (int e = static_cast<int>(list.size()) - 1; e >= 0; --e) {
    const Epoch& ep = list[e];
    if (!ep.running || static_cast<double>(ep.begin) > late) continue;
    if (bench.axis.ticks) return e;

    // The final word, pw + md, ends a word period after its start
    double at = report_half(s, ep);
    if (at < 0) continue;
    double ended = at + 2.0 * ep.cfg.nw() * (d.pw + d.md + 1);
    if (ended <= late + 4.0) return e;
    if (fallback < 0) fallback = e;
  }
  return fallback;
}

int Env::compare_reports() {
  int extra = 0;
  using Key = std::tuple<int, int, uint32_t, uint32_t>;
  std::multimap<Key, size_t> expected;
  for (size_t i = 0; i < model.reports.size(); ++i) {
    const nd::ReportRecord& m = model.reports[i];
    expected.emplace(Key{m.fields.carrier, m.fields.sig, m.fields.pos, m.fields.slot}, i);
  }
  std::vector<bool> matched(model.reports.size(), false);
  for (const SeenReport& s : ring.seen) {
    Report d = decode(s.words);
    auto range = expected.equal_range(Key{d.carrier, d.sig, d.pos, d.slot});
    auto it = range.first;
    while (it != range.second && matched[it->second]) ++it;
    if (it == range.second) {
      ++extra;
      if (carrier_race(d.carrier) &
          (nd::kRaceContext | nd::kRaceOwnership | nd::kRaceConverge | nd::kRaceSearch))
        info("report not predicted, carrier has context, ownership, convergence or search "
             "reference races: %s",
             describe(s.words).c_str());
      else
        error("report not predicted by the model: %s", describe(s.words).c_str());
      continue;
    }
    const nd::ReportRecord& m = model.reports[it->second];
    matched[it->second] = true;
    for (int w = 0; w < 8; ++w) {
      uint32_t seen = s.words[w];
      uint32_t want = m.words[w];
      if (w == 0) {
        seen &= 0xffff0000u;
        want &= 0xffff0000u;
      }
      if (seen == want) continue;
      if (w == 5 && (m.race & nd::kRaceNoise)) continue;
      if (m.race & nd::kRaceThreshold) {
        info("word %d differs on a report the model flags as a threshold race", w);
        continue;
      }
      error("report word %d: expected 0x%08x, seen 0x%08x", w, want, seen);
      error("  expected %s", describe(m.words).c_str());
      error("  seen     %s", describe(s.words).c_str());
      break;
    }
  }
  for (size_t i = 0; i < model.reports.size(); ++i) {
    if (matched[i]) continue;
    const nd::ReportRecord& m = model.reports[i];
    if (m.race & ~nd::kRaceOrder)
      info("model report with race flags 0x%x not seen: %s", m.race, describe(m.words).c_str());
    else
      error("missing report: %s", describe(m.words).c_str());
  }
  info("%zu reports seen, %zu predicted", ring.seen.size(), model.reports.size());
  return extra;
}

bool Env::check_counters() {
  int before = Log::get().errors;
  uint32_t reports = bench.read(reg::kReports);
  uint32_t drops = bench.read(reg::kReportDrops);
  uint32_t endings_seen = 0;
  char what[96];
  for (int c = 0; c < kCarriers; ++c) {
    uint32_t detects = read_carrier(c, reg::kDetects);
    uint32_t mdps = read_carrier(c, reg::kMdps);
    uint32_t rejects = read_carrier(c, reg::kRejects);
    uint32_t dropped_hyps = read_carrier(c, reg::kDroppedHyps);
    uint32_t dropped_cands = read_carrier(c, reg::kDroppedCands);
    uint32_t discards = read_carrier(c, reg::kDiscards);
    uint32_t overflows = read_carrier(c, reg::kOverflows);
    const nd::CarrierCounters& m = model.counters(c);
    endings_seen += detects + mdps;

    // Compare the counters that no race of the model can change
    snprintf(what, sizeof what, "carrier %d DISCARDS", c);
    expect_eq(discards, m.discards, what);
    snprintf(what, sizeof what, "carrier %d OVERFLOWS", c);
    expect_eq(overflows, 0, what);
    snprintf(what, sizeof what, "carrier %d DROPPED_HYPS", c);
    expect_eq(dropped_hyps, m.dropped_hyps, what);

    // Count the endings against the reports read from the ring
    if (drops == 0) {
      uint32_t pti = 0, mdp = 0;
      for (const SeenReport& r : ring.seen) {
        Report d = decode(r.words);
        if (d.carrier != c) continue;
        if (d.ending == 1) ++pti;
        if (d.ending == 2) ++mdp;
      }
      snprintf(what, sizeof what, "carrier %d DETECTS against the PTI reports read", c);
      expect_eq(detects, pti, what);
      snprintf(what, sizeof what, "carrier %d MDPS against the MDP reports read", c);
      expect_eq(mdps, mdp, what);
    }

    uint32_t race = carrier_race(c);
    if (race) {
      info("carrier %d: model race flags 0x%x, DETECTS %u MDPS %u REJECTS %u DROPPED_CANDS %u "
           "(model %u %u %u %u) not compared",
           c, race, detects, mdps, rejects, dropped_cands, m.detects, m.mdps, m.rejects,
           m.dropped_cands);
      continue;
    }
    snprintf(what, sizeof what, "carrier %d DETECTS", c);
    expect_eq(detects, m.detects, what);
    snprintf(what, sizeof what, "carrier %d MDPS", c);
    expect_eq(mdps, m.mdps, what);
    snprintf(what, sizeof what, "carrier %d REJECTS", c);
    expect_eq(rejects, m.rejects, what);
    snprintf(what, sizeof what, "carrier %d DROPPED_CANDS", c);
    expect_eq(dropped_cands, m.dropped_cands, what);

    // Every context the model created has ended exactly once, or is live while carriers run
    uint32_t ended = 0, live = 0;
    for (const nd::EndingRecord& e : model.endings)
      if (e.carrier == c) ++ended;
    for (const nd::Context& x : model.contexts())
      if (x.live && x.carrier == c) ++live;
    uint32_t sum = detects + mdps + rejects;
    bool stopped = !ctrl_enable || live == 0;
    expect(stopped ? sum == ended + live : sum >= ended && sum <= ended + live,
           "carrier %d: DETECTS + MDPS + REJECTS = %u, contexts ended %u and live %u in the model",
           c, sum, ended, live);
  }
  expect(reports == ring.seen.size(), "REPORTS %u, reports read from the ring %zu", reports,
         ring.seen.size());
  expect(endings_seen == reports + drops, "PTI and MDP endings %u, REPORTS + REPORT_DROPS %u",
         endings_seen, reports + drops);
  last_report_drops = drops;

  // Flag a second report of one position that comes before the first one's tombstone expired
  std::vector<int> restart(ring.seen.size());
  for (size_t i = 0; i < ring.seen.size(); ++i) restart[i] = report_epoch(ring.seen[i]);
  for (size_t i = 0; i < ring.seen.size(); ++i) {
    Report a = decode(ring.seen[i].words);
    nd::CarrierConfig k = cfg[a.carrier];
    if (restart[i] >= 0) k = epochs(a.carrier)[restart[i]].cfg;
    int nw = k.nw();
    int words = a.ending == 2 ? k.r : a.pw + a.md;
    for (size_t j = 0; j < ring.seen.size(); ++j) {
      Report b = decode(ring.seen[j].words);
      if (i == j || a.carrier != b.carrier || a.sig != b.sig || b.slot < a.slot) continue;

      // Slots count again from a restart
      if (restart[i] != restart[j]) continue;
      uint32_t d = (a.pos - b.pos) & static_cast<uint32_t>(2 * nw - 1);
      d = std::min<uint32_t>(d, static_cast<uint32_t>(2 * nw) - d);
      if (d <= 2 && b.slot <= a.slot + words + 1)
        error("preamble reported twice: %s", describe(ring.seen[j].words).c_str());
    }
  }
  for (int c = 0; c < kCarriers; ++c)
    for (const nd::Context& x : model.contexts())
      if (x.live && x.carrier == c) info("model context still live on carrier %d", c);
  if (pairs) check_pair_registers();
  return Log::get().errors == before;
}

bool Env::check_pair_registers() {
  int before = Log::get().errors;
  char what[96];
  for (int k = 0; k < kCarriers / 2; ++k) {
    ApbResponse r = bench.access(false, reg::pair_order(k));
    if (!expect(!r.slverr, "PAIR_ORDER%d read: PSLVERR, PAIR_ORDER0 to 7 not compared", k)) break;
    snprintf(what, sizeof what, "PAIR_ORDER%d", k);
    expect_eq(r.rdata, model.pair_order(k), what);
  }
  uint32_t error_bits = bench.read(reg::kError);
  expect_eq((error_bits & reg::kErrorPairOrder) != 0, model.pair_order_error(),
            "ERROR.PAIR_ORDER");
  for (int c = 0; c < kCarriers; ++c) {
    uint32_t active = read_carrier(c, reg::kActiveCfg0);
    snprintf(what, sizeof what, "carrier %d ACTIVE_CFG0[16]", c);
    expect_eq((active & reg::kCfg0Pair) != 0, model.paired(c), what);

    // The model starts a carrier with a configuration of its own, not the reset value, so the
    // whole register is compared once the carrier has restarted
    if (model.restarts[c].size() < 2) continue;
    snprintf(what, sizeof what, "carrier %d ACTIVE_CFG0", c);
    expect_eq(active, model.config(c).cfg0(), what);
  }
  return Log::get().errors == before;
}

void Env::check_once() {
  if (placed.empty()) return;
  int before = Log::get().errors;
  uint32_t drops = bench.read(reg::kReportDrops);

  // With frame ticks the slot starts move with the anchor, so reports are placed by pos alone
  bool ticks = bench.axis.ticks != 0;
  std::vector<Epoch> restarts[kCarriers];
  for (int c = 0; c < kCarriers; ++c) restarts[c] = epochs(c);
  auto epoch_of = [&](int c, double beat) -> int {
    int found = -1;
    for (size_t e = 0; e < restarts[c].size(); ++e)
      if (static_cast<double>(restarts[c][e].begin) <= beat) found = static_cast<int>(e);
    return found;
  };
  auto span_end = [](const Placed& p, int nw) {
    return p.terminal.start_half + 2.0 * nw * (p.terminal.words + (p.terminal.cuw ? 1 : 0));
  };
  auto slot_half = [](const Epoch& ep, double slot) {
    return static_cast<double>(ep.begin) + 2.0 * (ep.cfg.window_offset + slot * ep.cfg.nw());
  };
  auto slot_of = [](const Epoch& ep, double beat) {
    double rel = beat - static_cast<double>(ep.begin);
    return std::floor((rel / 2.0 - ep.cfg.window_offset) / ep.cfg.nw());
  };
  auto pos_offset = [](double a, double b, int nw) {
    double ring_half = 2.0 * nw;
    double d = std::fmod(a - b, ring_half);
    if (d < 0) d += ring_half;
    return d > nw ? d - ring_half : d;
  };
  auto terminal_pos = [&](const Placed& p, const Epoch& ep) {
    double q = pos_offset(p.terminal.start_half - static_cast<double>(ep.begin), 0.0, ep.cfg.nw());
    return q < 0 ? q + 2.0 * ep.cfg.nw() : q;
  };
  auto margin_of = [](const nd::Terminal& t, const nd::CarrierConfig& k) {
    return t.ec_n0_db - crossing_db(k, t.freq_hz);
  };

  // Decide which terminals must be reported
  std::vector<bool> expected(placed.size(), false);
  std::vector<bool> strong(placed.size(), false);
  std::vector<int> home(placed.size(), -1);
  for (size_t i = 0; i < placed.size(); ++i) {
    const Placed& p = placed[i];
    const nd::Terminal& t = p.terminal;
    int e = epoch_of(p.carrier, t.start_half);
    home[i] = e;
    if (e < 0) continue;
    const Epoch& ep = restarts[p.carrier][e];
    const nd::CarrierConfig& k = ep.cfg;
    int nw = k.nw();
    int64_t slot = static_cast<int64_t>(slot_of(ep, t.start_half));
    double h = t.start_half - slot_half(ep, static_cast<double>(slot));
    double end = span_end(p, nw) + 400.0;
    double margin = margin_of(t, k);
    const char* why = nullptr;
    if (!ep.running) why = "carrier not running";
    else if (t.words != k.r) why = "not R words";
    else if (slot < 1 || h < 0 || h > 191) why = "outside the window of slot 1 or later";
    else if (static_cast<double>(ep.end) <= end) why = "carrier restarted before its end";
    else if (static_cast<double>(bench.axis.streams[p.carrier].taken.size()) <= end)
      why = "stream ends before it";
    else if (t.ec_n0_db < expected_level(k, t.freq_hz)) why = "level";

    // A merging neighbour of the same signature, or a much stronger one at the same timing
    int same_slot = 0;
    for (size_t j = 0; j < placed.size() && !why; ++j) {
      const Placed& q = placed[j];
      if (j == i || q.carrier != p.carrier) continue;
      bool overlap = q.terminal.start_half < span_end(p, nw) && t.start_half < span_end(q, nw);
      if (!overlap) continue;
      double d = std::fabs(q.terminal.start_half - t.start_half);
      if (q.terminal.sig == t.sig && d <= 6) why = "same signature within 3 chips";
      if (q.terminal.sig != t.sig && d <= 3 && q.terminal.ec_n0_db > t.ec_n0_db + 4.0)
        why = "stronger signature at its timing";
      if (slot_of(ep, q.terminal.start_half) == static_cast<double>(slot)) ++same_slot;
    }
    if (!why && same_slot >= 6) why = "more than five others in its slot";

    // A stronger terminal of the carrier on the air at the same time raises Th_search over the
    // whole window, and its context ends one within 192 half-chips whose Cpre level falls below
    // its near-far value. The mean statistic must stay the expected margin above NEARFAR/4096
    // of the other's, both taken as their level over the crossing. The next job takes the
    // other's last word as Tprev, so its preamble counts until one word after its end.
    if (!why && k.nearfar != 0) {
      double cost = 10.0 * std::log10(4096.0 / k.nearfar);
      double least = kExpectedMarginDb;
      size_t strongest = i;
      for (size_t j = 0; j < placed.size(); ++j) {
        const Placed& q = placed[j];
        if (j == i || q.carrier != p.carrier) continue;
        double reach = span_end(q, nw) + 2.0 * nw;
        if (q.terminal.start_half >= span_end(p, nw) || t.start_half >= reach) continue;
        double over = margin - (margin_of(q.terminal, k) - cost);
        if (over < least) {
          least = over;
          strongest = j;
        }
      }
      if (strongest != i) {
        const nd::Terminal& q = placed[strongest].terminal;
        why = "near-far";
        info("terminal %zu: %.1f dB over NEARFAR/4096 (%.1f dB) of the statistic of terminal %zu "
             "(sig %d beat %.1f), below %.1f dB",
             i, least, -cost, strongest, q.sig, q.start_half, kExpectedMarginDb);
      }
    }

    expected[i] = !why;
    strong[i] = !why && margin >= kStrongMarginDb;
    info("terminal %zu: carrier %d sig %d beat %.1f slot %lld h %.1f, %.1f dB over the crossing: "
         "%s%s",
         i, p.carrier, t.sig, t.start_half, static_cast<long long>(slot), h, margin,
         why ? "not expected, " : "expected", why ? why : "");
  }

  // Find the terminals each report can belong to. A report found a preamble when it carries its
  // signature, a pos within 2 half-chips of its first chip and a search slot inside it, so its
  // slot and pos name the first chip of one of the preamble's words.
  struct Claim {
    size_t terminal;
    int word;       // the preamble's word at the report's slot and pos, -1 with ticks
    double offset;  // half-chips from that word's first chip
  };
  size_t count = ring.seen.size();
  std::vector<int> restart(count, -1);
  std::vector<double> at(count, -1.0);
  std::vector<std::vector<Claim>> claims(count);
  for (size_t r = 0; r < count; ++r) {
    const SeenReport& s = ring.seen[r];
    Report d = decode(s.words);
    int e = report_epoch(s);
    restart[r] = e;
    if (e < 0) continue;
    const Epoch& ep = restarts[d.carrier][e];
    int nw = ep.cfg.nw();
    at[r] = report_half(s, ep);
    uint64_t when = s.bresp_cycle ? s.bresp_cycle : s.read_cycle;
    double late = static_cast<double>(beats_by(d.carrier, when));
    for (size_t i = 0; i < placed.size(); ++i) {
      const Placed& p = placed[i];
      if (p.carrier != d.carrier || p.terminal.sig != d.sig || home[i] < 0) continue;
      if (ticks) {
        double off = pos_offset(d.pos, terminal_pos(p, ep), nw);
        double end = span_end(p, restarts[d.carrier][home[i]].cfg.nw());
        if (std::fabs(off) > 2.0 || p.terminal.start_half >= late ||
            late > end + 2.0 * nw * (ep.cfg.r + 2) + 400.0)
          continue;
        claims[r].push_back({i, -1, off});
        continue;
      }
      // The terminal's words keep the word length of the restart it started in
      if (at[r] < 0) continue;
      int word_half = 2 * restarts[d.carrier][home[i]].cfg.nw();
      double rel = at[r] - p.terminal.start_half;
      int word = static_cast<int>(std::lround(rel / word_half));
      int last = p.terminal.words - (p.terminal.cuw ? 0 : 1);
      double off = rel - static_cast<double>(word_half) * word;
      if (word < 0 || word > last || std::fabs(off) > 2.0) continue;
      claims[r].push_back({i, word, off});
    }
  }

  // Give each report to one of its terminals, those with one choice first, then the terminal
  // with fewer reports so far, the later start and the smaller offset. A restart clears the
  // tombstones, so a terminal can be found once in each restart.
  std::map<std::pair<size_t, int>, std::vector<size_t>> owner;
  std::vector<int> chosen(count, -1);

  // Count without inserting, because an empty entry would stand for a terminal with a report
  auto held = [&](size_t terminal, int epoch) {
    auto found = owner.find({terminal, epoch});
    return found == owner.end() ? size_t{0} : found->second.size();
  };
  for (int pass = 0; pass < 2; ++pass) {
    for (size_t r = 0; r < count; ++r) {
      const std::vector<Claim>& list = claims[r];
      if (list.empty() || (pass == 0) != (list.size() == 1)) continue;
      int best = 0;
      for (size_t n = 1; n < list.size(); ++n) {
        const Claim& a = list[n];
        const Claim& b = list[best];
        auto rank = [&](const Claim& x) {
          return std::make_tuple(held(x.terminal, restart[r]),
                                 -placed[x.terminal].terminal.start_half, std::fabs(x.offset));
        };
        if (rank(a) < rank(b)) best = static_cast<int>(n);
      }
      chosen[r] = best;
      owner[{list[best].terminal, restart[r]}].push_back(r);
    }
  }

  // At most one report for each terminal and restart
  for (const auto& entry : owner) {
    if (entry.second.size() <= 1) continue;
    const Placed& p = placed[entry.first.first];
    error("carrier %d sig %d terminal at beat %.1f reported %zu times", p.carrier,
          p.terminal.sig, p.terminal.start_half, entry.second.size());
    for (size_t r : entry.second) error("  %s", describe(ring.seen[r].words).c_str());
  }

  // A model context flagged for a convergence race, with a search slot in a range
  auto converge_flagged = [&](int c, int sig, uint32_t pos, int nw, int64_t low, int64_t high) {
    for (const nd::EndingRecord& e : model.endings)
      if (e.carrier == c && e.sig == sig && nd::pos_distance(e.pos, pos, nw) <= 2 &&
          static_cast<int64_t>(e.context.slot) >= low &&
          static_cast<int64_t>(e.context.slot) <= high &&
          ((e.race | e.context.race) & nd::kRaceConverge))
        return true;
    return false;
  };

  // Exactly one for each expected terminal, with its ending, timing and frequency
  uint32_t missing = 0;
  uint32_t race_pairs = 0;
  size_t expected_count = 0;
  for (size_t i = 0; i < placed.size(); ++i) {
    if (!expected[i]) continue;
    ++expected_count;
    const Placed& p = placed[i];
    const nd::Terminal& t = p.terminal;
    const Epoch& ep = restarts[p.carrier][home[i]];
    const nd::CarrierConfig& k = ep.cfg;
    int nw = k.nw();
    auto it = owner.find({i, home[i]});
    if (it == owner.end()) {
      // Either context of a pair that the model flags for a convergence race can end as the
      // duplicate, so a report of the other one stands for both
      uint32_t pos = static_cast<uint32_t>(std::lround(terminal_pos(p, ep))) % (2 * nw);
      int64_t low = ticks ? 0 : static_cast<int64_t>(slot_of(ep, t.start_half));
      int64_t high = ticks ? 0xffff : low + t.words;
      int partner = -1;
      if (converge_flagged(p.carrier, t.sig, pos, nw, low, high)) {
        for (size_t r = 0; r < count && partner < 0; ++r) {
          Report d = decode(ring.seen[r].words);
          if (d.carrier != p.carrier || d.sig == t.sig || restart[r] != home[i] ||
              nd::pos_distance(d.pos, pos, nw) > 2)
            continue;
          if (converge_flagged(p.carrier, d.sig, d.pos, nw, low - k.r - 1, high))
            partner = static_cast<int>(r);
        }
      }
      if (partner >= 0) {
        ++race_pairs;
        info("carrier %d sig %d terminal at beat %.1f: not reported, and its context and that of "
             "%s are a pair that the model flags for a convergence race",
             p.carrier, t.sig, t.start_half, describe(ring.seen[partner].words).c_str());
        continue;
      }
      ++missing;
      if (missing > drops)
        error("carrier %d sig %d terminal at beat %.1f (%.1f dB): expected, not reported",
              p.carrier, t.sig, t.start_half, t.ec_n0_db);
      explain_miss(model, p.carrier, t.sig, pos, t.start_half - slot_half(ep, low), nw, low, high);

      // Name a report of its signature and position, from a slot outside the preamble or given
      // to another terminal
      for (size_t r = 0; r < count; ++r) {
        Report d = decode(ring.seen[r].words);
        if (d.carrier != p.carrier || d.sig != t.sig || restart[r] != home[i] ||
            nd::pos_distance(d.pos, pos, nw) > 2)
          continue;
        bool inside = d.slot >= low && d.slot <= high;
        info("  its signature and position are in a report from slot %u, %s the preamble's slots "
             "%lld to %lld: %s",
             d.slot, inside ? "inside" : "outside", static_cast<long long>(low),
             static_cast<long long>(high), describe(ring.seen[r].words).c_str());
        if (inside && chosen[r] >= 0) {
          const Placed& q = placed[claims[r][chosen[r]].terminal];
          info("  that report went to the terminal at beat %.1f", q.terminal.start_half);
        }
      }
      continue;
    }
    size_t r = it->second.front();
    Report d = decode(ring.seen[r].words);
    const Claim& claim = claims[r][chosen[r]];
    if (margin_of(t, k) >= kExpectedMarginDb)
      expect_eq(d.ending, t.cuw ? 1 : 2, "ending of an expected terminal");
    expect_eq(d.m_code, k.m_code, "M code of an expected terminal's report");
    if (!strong[i] || ticks) continue;

    // The sums hold the words that passed and the CUW-code values of a PTI word. With PW 1 they
    // hold the final word alone, so the report carries the preamble's timing and frequency
    // only when that word is its CUW, and otherwise the hypothesis alone.
    int final_word = claim.word + d.pw + d.md;
    bool carried = d.pw > 1 || (d.ending == 1 && t.cuw && final_word == t.words);
    double start = slot_half(ep, d.slot);
    double truth = 64.0 * (t.start_half + 2.0 * nw * claim.word - start);
    if (!carried) {
      double h = at[r] - start;
      expect(std::fabs(64.0 * h - truth) <= 32.0 + kTimingTolerance,
             "carrier %d sig %d: hypothesis %.0f, truth %.1f/64 (word %d, PW 1 %s at word %d)",
             p.carrier, t.sig, h, truth, claim.word, d.ending == 1 ? "PTI" : "MDP", final_word);
      if (d.ending == 2)
        expect(d.freq == 0, "carrier %d sig %d: MDP with PW 1 has frequency %d, not 0",
               p.carrier, t.sig, d.freq);
      info("carrier %d sig %d: PW 1 %s on preamble word %d carries the hypothesis alone, timing "
           "%d and frequency %d not compared",
           p.carrier, t.sig, d.ending == 1 ? "PTI" : "MDP", final_word, d.timing, d.freq);
      continue;
    }
    expect(std::fabs(d.timing - truth) <= kTimingTolerance,
           "carrier %d sig %d: timing %d, truth %.1f (word %d)", p.carrier, t.sig, d.timing,
           truth, claim.word);
    double full = 1.28e6 * (1 << k.rate) / (2.0 * k.m());
    double freq = t.freq_hz / full * 32768.0;
    double err = std::fmod(std::fabs(d.freq - freq), 65536.0);
    err = std::min(err, 65536.0 - err);
    expect(err <= kFreqTolerance, "carrier %d sig %d: frequency %d, truth %.0f (%.0f Hz)",
           p.carrier, t.sig, d.freq, freq, t.freq_hz);
  }

  // Reports of no terminal are false reports. An MDP at word R is what the controller rules give
  // every context that is not ended otherwise when N_MD >= R - 1. Any other is counted near a
  // preamble that its search or words overlap within one segment, or else on noise alone,
  // where the specification limits the rate at the operating point.
  struct FalseCount {
    uint32_t word_r = 0;
    uint32_t near = 0;
    uint32_t noise = 0;
    uint32_t noise_op = 0;
    double periods = 0;
    double periods_op = 0;
  };
  FalseCount counts[kCarriers];
  const nd::CarrierConfig op = operating_point();
  auto at_operating_point = [&](const nd::CarrierConfig& k) {
    return k.rate == op.rate && k.nw_code == op.nw_code && k.m_code == op.m_code &&
           k.r == op.r && k.nmd == op.nmd && k.xi_cpre == op.xi_cpre && k.xi_ver == op.xi_ver &&
           k.xi_cuw == op.xi_cuw && glb.exclusion == 0x30 && glb.sidelobe == 0x40 &&
           glb.noise_shift == 4 && glb.noise_floor == 1;
  };
  for (int c = 0; c < kCarriers; ++c) {
    double taken = static_cast<double>(bench.axis.streams[c].taken.size());
    for (const Epoch& ep : restarts[c]) {
      if (!ep.running) continue;
      double span = std::min(static_cast<double>(ep.end), taken) - static_cast<double>(ep.begin);
      if (span <= 0) continue;
      double periods = span / (2.0 * ep.cfg.nw());
      counts[c].periods += periods;
      if (at_operating_point(ep.cfg)) counts[c].periods_op += periods;
    }
  }
  int unplaced = 0;
  for (size_t r = 0; r < count; ++r) {
    if (!claims[r].empty()) continue;
    const SeenReport& s = ring.seen[r];
    Report d = decode(s.words);
    int c = d.carrier;
    if (restart[r] < 0) {
      ++unplaced;
      error("report in no running restart of its carrier: %s", describe(s.words).c_str());
      continue;
    }
    const Epoch& ep = restarts[c][restart[r]];
    int nw = ep.cfg.nw();
    uint64_t when = s.bresp_cycle ? s.bresp_cycle : s.read_cycle;
    double late = static_cast<double>(beats_by(c, when));

    // Strongest placed preamble within one segment that the report's search or words overlap,
    // and the nearest of its own signature
    int near = -1;
    int own = -1;
    std::vector<double> offset(placed.size(), 0.0);
    for (size_t i = 0; i < placed.size(); ++i) {
      const Placed& p = placed[i];
      if (p.carrier != c || home[i] < 0) continue;
      double end = span_end(p, restarts[c][home[i]].cfg.nw());
      bool overlap = ticks ? p.terminal.start_half < late &&
                                 late <= end + 2.0 * nw * (ep.cfg.r + 2) + 400.0
                           : p.terminal.start_half < at[r] + 2.0 * nw * (ep.cfg.r + 1) &&
                                 at[r] < end;
      if (!overlap) continue;
      offset[i] = ticks ? pos_offset(d.pos, terminal_pos(p, ep), nw)
                        : pos_offset(at[r], p.terminal.start_half, nw);
      if (std::fabs(offset[i]) > 2.0 * ep.cfg.m()) continue;
      if (near < 0 || margin_of(p.terminal, ep.cfg) > margin_of(placed[near].terminal, ep.cfg))
        near = static_cast<int>(i);
      if (p.terminal.sig == d.sig && (own < 0 || std::fabs(offset[i]) < std::fabs(offset[own])))
        own = static_cast<int>(i);
    }
    auto relation = [&](int i) {
      const nd::Terminal& t = placed[i].terminal;
      char text[160];
      snprintf(text, sizeof text,
               "%+.1f chips from the sig %d terminal at beat %.1f (%.1f dB, %.1f over the "
               "crossing), %s",
               offset[i] / 2.0, t.sig, t.start_half, t.ec_n0_db, margin_of(t, ep.cfg),
               t.sig == d.sig ? "its signature" : "another signature");
      return std::string(text);
    };
    std::string where = near < 0 ? "on noise alone" : relation(near);
    if (own >= 0 && own != near) where += ", and " + relation(own);

    const char* kind;
    if (d.ending == 2 && ep.cfg.nmd >= ep.cfg.r - 1) {
      ++counts[c].word_r;
      kind = "MDP at word R with N_MD >= R - 1";
      expect(d.pw + d.md == ep.cfg.r, "carrier %d: MDP report with PW %d and MD %d, not at word %d",
             c, d.pw, d.md, ep.cfg.r);
    } else if (near >= 0) {
      ++counts[c].near;
      kind = "near a placed preamble";
    } else {
      ++counts[c].noise;
      if (at_operating_point(ep.cfg)) ++counts[c].noise_op;
      kind = "on noise alone";
    }
    info("false report, %s: %s, %s", kind, describe(s.words).c_str(), where.c_str());
  }

  // Counts per carrier and word period against the specification
  for (int c = 0; c < kCarriers; ++c) {
    const FalseCount& n = counts[c];
    uint32_t total = n.word_r + n.near + n.noise;
    if (total == 0) continue;
    info("carrier %d: %u false reports in %.1f word periods (%.2e a word period), %u MDP at word "
         "R with N_MD >= R - 1, %u near a placed preamble, %u on noise alone",
         c, total, n.periods, total / std::max(n.periods, 1.0), n.word_r, n.near, n.noise);
    if (n.near)
      error("carrier %d: %u false reports near a placed preamble, where the specification sets "
            "no limit (its rate of 1e-3 a word period holds on noise alone at the operating "
            "point)",
            c, n.near);
    if (n.noise_op) {
      // Chance of so many at the specified rate, Poisson with its mean
      double mean = kFalseReportRate * n.periods_op;
      double below = 0;
      double term = std::exp(-mean);
      for (uint32_t m = 0; m < n.noise_op; ++m) {
        below += term;
        term *= mean / (m + 1);
      }
      double chance = std::max(0.0, 1.0 - below);
      expect(chance >= 0.01,
             "carrier %d: %u false reports on noise alone in %.1f word periods at the operating "
             "point, chance %.1e at the specified rate of %.0e a word period",
             c, n.noise_op, n.periods_op, chance, kFalseReportRate);
    }
  }
  info("exactly once: %zu terminals, %zu expected, %u of them not reported, %u in a flagged "
       "convergence pair, %d reports in no restart, %u dropped for a full ring",
       placed.size(), expected_count, missing, race_pairs, unplaced, drops);
  if (Log::get().errors != before) info("exactly-once check failed");
}

std::vector<uint32_t> to_tdata(const std::vector<nd::Iq>& samples) {
  std::vector<uint32_t> out;
  out.reserve(samples.size());
  for (const nd::Iq& x : samples) out.push_back(pack_tdata(x.i, x.q));
  return out;
}

}  // namespace tb
