// Top-level test environment

#include "tb_env.h"

#include <algorithm>
#include <cmath>
#include <map>
#include <tuple>

namespace tb {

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

void Env::set_ctrl(bool enable, bool dma) {
  bench.write(reg::kCtrl, (enable ? reg::kCtrlEnable : 0) | (dma ? reg::kCtrlDmaEnable : 0));
  ctrl_enable = enable;
  dma_enable = dma;
  glb.enable = enable;
  model.set_global(glb);
}

void Env::set_gold_code(uint16_t code) {
  bench.write(reg::kGoldCode, code);
  glb.gold_code = code;
  model.set_global(glb);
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

uint32_t Env::commit(int carrier, const nd::CarrierConfig& config) {
  bench.write(reg::carrier(carrier, reg::kCfg0), config.cfg0());
  bench.write(reg::carrier(carrier, reg::kCfg1), config.cfg1());
  bench.write(reg::carrier(carrier, reg::kCfg2), config.cfg2());
  bench.write(reg::carrier(carrier, reg::kCfg3), config.cfg3());
  bench.write(reg::kError, 0x7);
  ApbResponse r = bench.access(true, reg::carrier(carrier, reg::kCommit), 1);
  expect(!r.slverr, "commit of carrier %d: PSLVERR", carrier);
  expect(r.waits <= 64, "commit of carrier %d took %u wait states", carrier, r.waits);
  uint32_t errors = bench.read(reg::kError);
  if ((errors & (reg::kErrorConfig | reg::kErrorAdmission)) == 0) {
    cfg[carrier] = config;
    model.commit(carrier, config);
  }
  info("commit carrier %d cfg0 0x%08x cfg3 0x%08x: error 0x%x", carrier, config.cfg0(),
       config.cfg3(), errors);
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
      if (carrier_race(d.carrier) & (nd::kRaceContext | nd::kRaceOwnership | nd::kRaceConverge))
        info("report not predicted, carrier has context, ownership or convergence races: %s",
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
  for (size_t i = 0; i < ring.seen.size(); ++i) {
    Report a = decode(ring.seen[i].words);
    int nw = cfg[a.carrier].nw();
    int words = a.ending == 2 ? cfg[a.carrier].r : a.pw + a.md;
    for (size_t j = 0; j < ring.seen.size(); ++j) {
      Report b = decode(ring.seen[j].words);
      if (i == j || a.carrier != b.carrier || a.sig != b.sig || b.slot < a.slot) continue;
      uint32_t d = (a.pos - b.pos) & static_cast<uint32_t>(2 * nw - 1);
      d = std::min<uint32_t>(d, static_cast<uint32_t>(2 * nw) - d);
      if (d <= 2 && b.slot <= a.slot + words + 1)
        error("preamble reported twice: %s", describe(ring.seen[j].words).c_str());
    }
  }
  for (int c = 0; c < kCarriers; ++c)
    for (const nd::Context& x : model.contexts())
      if (x.live && x.carrier == c) info("model context still live on carrier %d", c);
  return Log::get().errors == before;
}

void Env::check_once() {
  if (placed.empty()) return;
  int before = Log::get().errors;
  uint32_t drops = bench.read(reg::kReportDrops);

  // Configurations in force between restarts, in stream beats
  struct Epoch {
    uint64_t begin;
    uint64_t end;
    nd::CarrierConfig cfg;
    bool running;
  };
  std::vector<Epoch> epochs[kCarriers];
  for (int c = 0; c < kCarriers; ++c) {
    const auto& list = model.restarts[c];
    for (size_t i = 0; i < list.size(); ++i) {
      uint64_t end = i + 1 < list.size() ? beat_base[c] + list[i + 1].beat : ~0ull;
      epochs[c].push_back({beat_base[c] + list[i].beat, end, list[i].cfg, list[i].running});
    }
  }
  auto epoch_of = [&](int c, double beat) -> int {
    int found = -1;
    for (size_t e = 0; e < epochs[c].size(); ++e)
      if (static_cast<double>(epochs[c][e].begin) <= beat) found = static_cast<int>(e);
    return found;
  };
  auto span_end = [](const Placed& p, int nw) {
    return p.terminal.start_half + 2.0 * nw * (p.terminal.words + (p.terminal.cuw ? 1 : 0));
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
    const Epoch& ep = epochs[p.carrier][e];
    const nd::CarrierConfig& k = ep.cfg;
    int nw = k.nw();
    double rel = t.start_half - static_cast<double>(ep.begin);
    int64_t slot = static_cast<int64_t>(std::floor((rel / 2.0 - k.window_offset) / nw));
    double h = rel - 2.0 * (k.window_offset + static_cast<double>(slot) * nw);
    double end = span_end(p, nw) + 400.0;
    double margin = t.ec_n0_db - crossing_db(k, t.freq_hz);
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
      double qrel = q.terminal.start_half - static_cast<double>(ep.begin);
      if (std::floor((qrel / 2.0 - k.window_offset) / nw) == static_cast<double>(slot))
        ++same_slot;
    }
    if (!why && same_slot >= 6) why = "more than five others in its slot";
    expected[i] = !why;
    strong[i] = !why && margin >= kStrongMarginDb;
    info("terminal %zu: carrier %d sig %d beat %.1f slot %lld h %.1f, %.1f dB over the crossing: "
         "%s%s",
         i, p.carrier, t.sig, t.start_half, static_cast<long long>(slot), h, margin,
         why ? "not expected, " : "expected", why ? why : "");
  }

  // Give each report to the nearest terminal of its carrier and signature within a segment
  std::map<std::pair<size_t, int>, std::vector<size_t>> owner;
  int unplaced = 0;
  int noise_mdp = 0;
  for (size_t r = 0; r < ring.seen.size(); ++r) {
    const SeenReport& s = ring.seen[r];
    Report d = decode(s.words);
    int c = d.carrier;

    // An MDP ending with no passed word followed noise alone, as N_MD >= R - 1 allows
    if (d.ending == 2 && d.pw <= 1) {
      ++noise_mdp;
      continue;
    }
    uint64_t when = s.bresp_cycle ? s.bresp_cycle : s.read_cycle;
    uint64_t late = beats_by(c, when);
    uint64_t early = beats_by(c, when > 20000 ? when - 20000 : 0);
    double best = 1e18;
    std::pair<size_t, int> key{0, -1};
    for (size_t e = 0; e < epochs[c].size(); ++e) {
      const Epoch& ep = epochs[c][e];
      if (!ep.running || ep.begin > late || ep.end < early) continue;
      int nw = ep.cfg.nw();
      double ring_half = 2.0 * nw;
      for (size_t i = 0; i < placed.size(); ++i) {
        const Placed& p = placed[i];
        if (p.carrier != c || p.terminal.sig != d.sig) continue;
        if (p.terminal.start_half >= static_cast<double>(late)) continue;
        if (static_cast<double>(late) > span_end(p, nw) + 2.0 * nw * (ep.cfg.r + 2) + 400.0)
          continue;
        double q =
            std::fmod(p.terminal.start_half - static_cast<double>(ep.begin), ring_half);
        if (q < 0) q += ring_half;
        double dist = std::fabs(q - d.pos);
        dist = std::min(dist, ring_half - dist);
        if (dist >= 2.0 * ep.cfg.m()) continue;

        // Of terminals at one position in different slots, take the latest that starts by the
        // report's slot
        double rel = p.terminal.start_half - static_cast<double>(ep.begin);
        double slot = std::floor((rel / 2.0 - ep.cfg.window_offset) / nw);
        double score = dist * 1e6 + (slot <= d.slot ? d.slot - slot : 1e5);
        if (score < best) {
          best = score;
          key = {i, static_cast<int>(e)};
        }
      }
    }
    if (key.second < 0) {
      ++unplaced;
      continue;
    }
    owner[key].push_back(r);
  }

  // At most one report for each terminal and restart
  for (const auto& entry : owner) {
    if (entry.second.size() <= 1) continue;
    const Placed& p = placed[entry.first.first];
    error("carrier %d sig %d terminal at beat %.1f reported %zu times", p.carrier,
          p.terminal.sig, p.terminal.start_half, entry.second.size());
    for (size_t r : entry.second) error("  %s", describe(ring.seen[r].words).c_str());
  }

  // Exactly one for each expected terminal, with its ending, timing and frequency
  uint32_t missing = 0;
  size_t expected_count = 0;
  for (size_t i = 0; i < placed.size(); ++i) {
    if (!expected[i]) continue;
    ++expected_count;
    const Placed& p = placed[i];
    const nd::Terminal& t = p.terminal;
    auto it = owner.find({i, home[i]});
    if (it == owner.end()) {
      ++missing;
      if (missing > drops)
        error("carrier %d sig %d terminal at beat %.1f (%.1f dB): expected, not reported",
              p.carrier, t.sig, t.start_half, t.ec_n0_db);
      continue;
    }
    Report d = decode(ring.seen[it->second.front()].words);
    const nd::CarrierConfig& k = epochs[p.carrier][home[i]].cfg;
    if (t.ec_n0_db - crossing_db(k, t.freq_hz) >= kExpectedMarginDb)
      expect_eq(d.ending, t.cuw ? 1 : 2, "ending of an expected terminal");
    expect_eq(d.m_code, k.m_code, "M code of an expected terminal's report");
    if (!strong[i] || bench.axis.ticks) continue;
    double rel = t.start_half - static_cast<double>(epochs[p.carrier][home[i]].begin);
    double start = 2.0 * (k.window_offset + static_cast<double>(d.slot) * k.nw());
    double timing = 64.0 * (rel - start);
    expect(std::fabs(d.timing - timing) <= kTimingTolerance,
           "carrier %d sig %d: timing %d, truth %.1f", p.carrier, t.sig, d.timing, timing);
    double full = 1.28e6 * (1 << k.rate) / (2.0 * k.m());
    double freq = t.freq_hz / full * 32768.0;
    double err = std::fmod(std::fabs(d.freq - freq), 65536.0);
    err = std::min(err, 65536.0 - err);
    expect(err <= kFreqTolerance, "carrier %d sig %d: frequency %d, truth %.0f (%.0f Hz)",
           p.carrier, t.sig, d.freq, freq, t.freq_hz);
  }
  info("exactly once: %zu terminals, %zu expected, %u of them not reported, %d reports from no "
       "placed terminal, %d MDP reports with no passed word, %u dropped for a full ring",
       placed.size(), expected_count, missing, unplaced, noise_mdp, drops);
  if (Log::get().errors != before) info("exactly-once check failed");
}

std::vector<uint32_t> to_tdata(const std::vector<nd::Iq>& samples) {
  std::vector<uint32_t> out;
  out.reserve(samples.size());
  for (const nd::Iq& x : samples) out.push_back(pack_tdata(x.i, x.q));
  return out;
}

}  // namespace tb
