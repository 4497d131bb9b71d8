// Top-level test environment

#include "tb_env.h"

#include <algorithm>
#include <map>
#include <tuple>

namespace tb {

Env::Env(uint64_t seed)
    : dut(new Dut), bench(dut.get(), seed), ring(bench) {
  bench.finished = [] { return Verilated::gotFinish(); };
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
  model = nd::Model();
  glb = nd::GlobalConfig();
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
  bench.write(reg::kError, 0x7);
  ApbResponse r = bench.access(true, reg::carrier(carrier, reg::kCommit), 1);
  expect(!r.slverr, "commit of carrier %d: PSLVERR", carrier);
  expect(r.waits <= 64, "commit of carrier %d took %u wait states", carrier, r.waits);
  uint32_t errors = bench.read(reg::kError);
  if ((errors & (reg::kErrorConfig | reg::kErrorAdmission)) == 0) {
    cfg[carrier] = config;
    model.commit(carrier, config);
  }
  info("commit carrier %d cfg0 0x%08x: error 0x%x", carrier, config.cfg0(), errors);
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
      if (carrier_race(d.carrier) & (nd::kRaceContext | nd::kRaceOwnership))
        info("report not predicted, carrier has context or ownership races: %s",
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
  uint32_t endings_seen = 0;
  for (int c = 0; c < kCarriers; ++c) {
    uint32_t race = carrier_race(c);
    if (race) info("carrier %d: model race flags 0x%x, its counters are not compared", c, race);
    uint32_t detects = read_carrier(c, reg::kDetects);
    uint32_t mdps = read_carrier(c, reg::kMdps);
    uint32_t rejects = read_carrier(c, reg::kRejects);
    uint32_t dropped_hyps = read_carrier(c, reg::kDroppedHyps);
    uint32_t dropped_cands = read_carrier(c, reg::kDroppedCands);
    uint32_t discards = read_carrier(c, reg::kDiscards);
    uint32_t overflows = read_carrier(c, reg::kOverflows);
    const nd::CarrierCounters& m = model.counters(c);
    char what[64];
    if (race) {
      endings_seen += detects + mdps;
      continue;
    }
    snprintf(what, sizeof what, "carrier %d DETECTS", c);
    expect_eq(detects, m.detects, what);
    snprintf(what, sizeof what, "carrier %d MDPS", c);
    expect_eq(mdps, m.mdps, what);
    snprintf(what, sizeof what, "carrier %d REJECTS", c);
    expect_eq(rejects, m.rejects, what);
    snprintf(what, sizeof what, "carrier %d DROPPED_HYPS", c);
    expect_eq(dropped_hyps, m.dropped_hyps, what);
    snprintf(what, sizeof what, "carrier %d DROPPED_CANDS", c);
    expect_eq(dropped_cands, m.dropped_cands, what);
    snprintf(what, sizeof what, "carrier %d DISCARDS", c);
    expect_eq(discards, m.discards, what);
    snprintf(what, sizeof what, "carrier %d OVERFLOWS", c);
    expect_eq(overflows, 0, what);

    // Every context the model created has ended exactly once
    uint32_t created = 0;
    for (const nd::EndingRecord& e : model.endings)
      if (e.carrier == c) ++created;
    for (const nd::Context& x : model.contexts())
      if (x.live && x.carrier == c) ++created;
    expect(detects + mdps + rejects == created,
           "carrier %d: DETECTS + MDPS + REJECTS = %u, contexts created %u", c,
           detects + mdps + rejects, created);
    endings_seen += detects + mdps;
  }
  uint32_t reports = bench.read(reg::kReports);
  uint32_t drops = bench.read(reg::kReportDrops);
  expect(reports == ring.seen.size(), "REPORTS %u, reports read from the ring %zu", reports,
         ring.seen.size());
  expect(endings_seen == reports + drops, "PTI and MDP endings %u, REPORTS + REPORT_DROPS %u",
         endings_seen, reports + drops);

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

std::vector<uint32_t> to_tdata(const std::vector<nd::Iq>& samples) {
  std::vector<uint32_t> out;
  out.reserve(samples.size());
  for (const nd::Iq& x : samples) out.push_back(pack_tdata(x.i, x.q));
  return out;
}

}  // namespace tb
