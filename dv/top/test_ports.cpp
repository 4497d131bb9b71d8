// Reset, register and discard tests

#include <algorithm>
#include <vector>

#include "tb_tests.h"

using namespace tb;

namespace {

struct RegValue {
  uint16_t offset;
  uint32_t value;
  const char* name;
};

// CFG0 reset from the package fields (R 8, N_MD 1)
constexpr uint32_t kCfg0Reset = (8u << 7) | (1u << 12);

const RegValue kGlobalReset[] = {
    {reg::kId, 0x4e445241, "ID"},
    {reg::kVersion, reg::kVersionValue, "VERSION"},
    {reg::kCtrl, 0, "CTRL"},
    {reg::kGoldCode, 1, "GOLD_CODE"},
    {reg::kCapacity, 332, "CAPACITY"},
    {reg::kSearchCfg, 0x00044030, "SEARCH_CFG"},
    {reg::kNoiseFloor, 1, "NOISE_FLOOR"},
    {reg::kStatus, 0, "STATUS"},
    {reg::kError, 0, "ERROR"},
    {reg::kIntStatus, 0, "INT_STATUS"},
    {reg::kIntEnable, 0, "INT_ENABLE"},
    {reg::kRingBaseLo, 0, "RING_BASE_LO"},
    {reg::kRingBaseHi, 0, "RING_BASE_HI"},
    {reg::kRingSize, 16, "RING_SIZE"},
    {reg::kRingWr, 0, "RING_WR"},
    {reg::kRingRd, 0, "RING_RD"},
    {reg::kCoalCount, 1, "COAL_COUNT"},
    {reg::kCoalTimer, 0, "COAL_TIMER"},
    {reg::kReports, 0, "REPORTS"},
    {reg::kReportDrops, 0, "REPORT_DROPS"},
};

const RegValue kCarrierReset[] = {
    {reg::kCfg0, kCfg0Reset, "CFG0"},
    {reg::kCfg1, 0x00503030, "CFG1"},
    {reg::kCfg2, 0x00001000, "CFG2"},
    {reg::kCommit, 0, "COMMIT"},
    {reg::kCStatus, 0, "STATUS"},
    {reg::kNoise, 0, "NOISE"},
    {reg::kGain, 0, "GAIN"},
    {reg::kActiveCfg0, kCfg0Reset, "ACTIVE_CFG0"},
    {reg::kDetects, 0, "DETECTS"},
    {reg::kMdps, 0, "MDPS"},
    {reg::kRejects, 0, "REJECTS"},
    {reg::kDroppedHyps, 0, "DROPPED_HYPS"},
    {reg::kDroppedCands, 0, "DROPPED_CANDS"},
    {reg::kDiscards, 0, "DISCARDS"},
    {reg::kOverflows, 0, "OVERFLOWS"},
    {reg::kCfg3, 0x00000030, "CFG3"},
};

void check_reset_values(Env& env) {
  char what[64];
  for (const RegValue& r : kGlobalReset) {
    snprintf(what, sizeof what, "%s reset value", r.name);
    expect_eq(env.bench.read(r.offset), r.value, what);
  }
  for (int c = 0; c < kCarriers; ++c) {
    for (const RegValue& r : kCarrierReset) {
      snprintf(what, sizeof what, "carrier %d %s reset value", c, r.name);
      expect_eq(env.bench.read(reg::carrier(c, r.offset)), r.value, what);
    }
  }
}

// Legal carrier configuration used as a base
nd::CarrierConfig base_config() {
  nd::CarrierConfig c;
  c.enable = true;
  c.rate = 2;
  c.nw_code = 0;
  c.m_code = 1;
  c.r = 4;
  c.nmd = 1;
  c.agc_gain_init = 0x190;
  c.window_offset = 0;
  return c;
}

// Admission check written from the interface specification
bool admitted(const std::vector<nd::CarrierConfig>& set, uint32_t capacity) {
  struct Load {
    uint64_t pass, job;
    int s, w;
  };
  std::vector<Load> loads;
  bool has128 = false, has_other = false;
  for (const nd::CarrierConfig& c : set) {
    if (!c.enable) continue;
    (c.m() == 128 ? has128 : has_other) = true;
  }
  for (const nd::CarrierConfig& c : set) {
    if (!c.enable) continue;
    int log_nw = 10 + c.nw_code;
    uint64_t passes = c.m() == 128 ? 6 : 4;
    uint64_t q = static_cast<uint64_t>(c.nw()) + 25 + (has128 && has_other ? 64 : 0);
    loads.push_back({q, passes * q, c.rate + 16 - log_nw, log_nw - c.rate});
  }
  uint64_t load = 0;
  for (const Load& j : loads) load += j.job << j.s;
  uint64_t block = 0;
  for (const Load& c : loads) {
    uint64_t job = 0, pass = 0;
    for (const Load& j : loads) {
      if (j.w <= c.w) continue;
      pass = std::max(pass, j.pass);
      bool longer = false;
      for (const Load& i : loads) longer = longer || i.w > j.w;
      if (longer) job = std::max(job, j.job);
    }
    block = std::max(block, (job + pass) << c.s);
  }
  return load + block <= uint64_t{capacity} * 62259;
}

// Smallest capacity that admits a set
uint32_t min_capacity(const std::vector<nd::CarrierConfig>& set) {
  uint32_t low = 1, high = 65535;
  while (low < high) {
    uint32_t mid = (low + high) / 2;
    if (admitted(set, mid))
      high = mid;
    else
      low = mid + 1;
  }
  return low;
}

void expect_refused(Env& env, uint16_t addr, uint32_t data, uint8_t strb, const char* what) {
  uint32_t before = env.bench.read(addr);
  ApbResponse r = env.bench.access(true, addr, data, strb);
  expect(r.slverr, "%s: no PSLVERR", what);
  expect(r.waits == 1, "%s: %u wait states", what, r.waits);
  expect_eq(env.bench.read(addr), before, what);
}

void expect_readback(Env& env, uint16_t addr, uint32_t data, uint32_t expected, const char* what) {
  ApbResponse w = env.bench.access(true, addr, data);
  expect(!w.slverr, "%s: PSLVERR on write", what);
  expect(w.waits == 1, "%s: write took %u wait states", what, w.waits);
  ApbResponse r = env.bench.access(false, addr);
  expect(!r.slverr, "%s: PSLVERR on read", what);
  expect(r.waits == 1, "%s: read took %u wait states", what, r.waits);
  expect_eq(r.rdata, expected, what);
}

// Commit a configuration that must be refused for a bad field
void expect_config_refused(Env& env, int carrier, const nd::CarrierConfig& c, const char* what) {
  uint32_t active = env.read_carrier(carrier, reg::kActiveCfg0);
  uint32_t errors = env.commit(carrier, c);
  expect(errors == reg::kErrorConfig, "%s: ERROR 0x%x, expected CONFIG", what, errors);
  expect_eq(env.read_carrier(carrier, reg::kActiveCfg0), active, what);
  expect((env.read_carrier(carrier, reg::kCStatus) & reg::kCStatusPending) == 0,
         "%s: commit left pending", what);
  expect(env.bench.read(reg::kIntStatus) & reg::kIntError, "%s: INT_STATUS.ERROR clear", what);
  env.bench.write(reg::kError, reg::kErrorConfig);
  expect_eq(env.bench.read(reg::kError), 0, "ERROR after write one to clear");
  expect_eq(env.bench.read(reg::kIntStatus) & reg::kIntError, 0, "INT_STATUS.ERROR after clear");
}

}  // namespace

TB_TEST(regs, 400000) {
  env.power_on();

  info("reset values of every register");
  check_reset_values(env);

  info("unmapped addresses");
  const uint16_t unmapped[] = {0x02c, 0x054, 0x0fc, 0x500, 0x53c, 0x7fc, 0xffc};
  for (uint16_t a : unmapped) {
    ApbResponse r = env.bench.access(false, a);
    expect(r.slverr, "read of unmapped 0x%03x: no PSLVERR", a);
    r = env.bench.access(true, a, 0xffffffff);
    expect(r.slverr, "write of unmapped 0x%03x: no PSLVERR", a);
  }

  info("address bits [1:0] ignored");
  expect_eq(env.bench.read(0x001), reg::kIdValue, "ID at 0x001");
  expect_eq(env.bench.read(0x003), reg::kIdValue, "ID at 0x003");

  info("writes to read-only registers");
  const uint16_t read_only[] = {reg::kId, reg::kVersion, reg::kStatus, reg::kRingWr, reg::kReports};
  for (uint16_t a : read_only) expect_refused(env, a, 0x5a5a5a5a, 0xf, "read-only write");
  const uint16_t carrier_ro[] = {reg::kCStatus, reg::kNoise, reg::kGain, reg::kActiveCfg0};
  for (uint16_t o : carrier_ro)
    expect_refused(env, reg::carrier(7, o), 0x5a5a5a5a, 0xf, "carrier read-only write");

  info("writes with PSTRB not all ones");
  expect_refused(env, reg::kCapacity, 0x1234, 0xe, "CAPACITY with PSTRB 0xe");
  expect_refused(env, reg::kCapacity, 0x1234, 0x0, "CAPACITY with PSTRB 0x0");
  expect_refused(env, reg::carrier(3, reg::kCfg1), 0x1234, 0x1, "CFG1 with PSTRB 0x1");
  expect_refused(env, reg::carrier(3, reg::kCfg3), 0x12, 0x1, "CFG3 with PSTRB 0x1");
  expect_refused(env, reg::kCoalTimer, 0x1234, 0x7, "COAL_TIMER with PSTRB 0x7");

  info("refused values");
  expect_refused(env, reg::kGoldCode, 0, 0xf, "GOLD_CODE 0");
  expect_refused(env, reg::kSearchCfg, 0x0007ff2f, 0xf, "SEARCH_CFG with EXCLUSION 0x2f");
  expect_refused(env, reg::kNoiseFloor, 0, 0xf, "NOISE_FLOOR 0");
  expect_refused(env, reg::kRingSize, 1, 0xf, "RING_SIZE 1");
  expect_refused(env, reg::kRingSize, 0, 0xf, "RING_SIZE 0");
  expect_refused(env, reg::kRingRd, 16, 0xf, "RING_RD equal to RING_SIZE");

  info("write and read back");
  expect_readback(env, reg::kCapacity, 0xffff1234, 0x1234, "CAPACITY");
  expect_readback(env, reg::kCapacity, 332, 332, "CAPACITY");
  expect_readback(env, reg::kSearchCfg, 0xffffffff, 0x0007ffff, "SEARCH_CFG");
  expect_readback(env, reg::kSearchCfg, 0x00044030, 0x00044030, "SEARCH_CFG");
  expect_readback(env, reg::kNoiseFloor, 0xdeadbeef, 0xdeadbeef, "NOISE_FLOOR");
  expect_readback(env, reg::kNoiseFloor, 1, 1, "NOISE_FLOOR");
  expect_readback(env, reg::kIntEnable, 0xffffffff, 0xf, "INT_ENABLE");
  expect_readback(env, reg::kIntEnable, 0, 0, "INT_ENABLE");
  expect_readback(env, reg::kRingBaseLo, 0xffffffff, 0xffffffe0, "RING_BASE_LO");
  expect_readback(env, reg::kRingBaseHi, 0xffffffff, 0xff, "RING_BASE_HI");
  expect_readback(env, reg::kRingSize, 0xffff0004, 4, "RING_SIZE");
  expect_readback(env, reg::kCoalCount, 0xffffffff, 0xffff, "COAL_COUNT");
  expect_readback(env, reg::kCoalTimer, 0xffffffff, 0xffffffff, "COAL_TIMER");
  expect_readback(env, reg::kReportDrops, 0xffffffff, 0, "REPORT_DROPS cleared by a write");
  expect_readback(env, reg::carrier(5, reg::kCfg0), 0xfffeffff, 0xffff, "CFG0 shadow, PAIR clear");
  expect_readback(env, reg::carrier(5, reg::kCfg1), 0xffffffff, 0x01ffffff, "CFG1 shadow");
  expect_readback(env, reg::carrier(5, reg::kCfg2), 0xffffffff, 0x0fffffff, "CFG2 shadow");
  expect_readback(env, reg::carrier(5, reg::kCfg3), 0xffffffff, 0x0fff00ff, "CFG3 shadow, XI_VER and NEARFAR");
  expect_readback(env, reg::carrier(5, reg::kCfg3), 0, 0, "CFG3 shadow 0, refused only at commit");
  expect_readback(env, reg::carrier(5, reg::kCfg3), 0x30, 0x30, "CFG3 shadow back at reset");
  expect_eq(env.read_carrier(6, reg::kCfg3), 0x30, "CFG3 of the next carrier untouched");
  expect_eq(env.read_carrier(5, reg::kActiveCfg0), kCfg0Reset, "ACTIVE_CFG0 after shadow write");
  expect_readback(env, reg::carrier(9, reg::kDetects), 0x1234, 0, "DETECTS cleared by a write");
  expect_eq(env.read_carrier(9, reg::kCommit), 0, "COMMIT reads zero");

  info("RING_RD against RING_SIZE 4 and the unread count");
  expect_refused(env, reg::kRingRd, 4, 0xf, "RING_RD 4 in a ring of 4");
  env.bench.write(reg::kCoalCount, 1);
  expect_readback(env, reg::kRingRd, 3, 3, "RING_RD");
  expect(env.bench.read(reg::kIntStatus) & reg::kIntCount,
         "INT_STATUS.COUNT clear with one unread slot (RING_WR 0, RING_RD 3, size 4)");
  env.bench.write(reg::kRingRd, 0);
  expect_eq(env.bench.read(reg::kIntStatus) & reg::kIntCount, 0, "INT_STATUS.COUNT, ring empty");

  info("RING_SIZE, RING_BASE_LO and RING_BASE_HI refused while DMA_ENABLE is set");
  expect_readback(env, reg::kCtrl, 0xfffffffe, 0x2, "CTRL");
  expect_refused(env, reg::kRingSize, 8, 0xf, "RING_SIZE with DMA_ENABLE set");
  expect_refused(env, reg::kRingBaseLo, 0x12345600, 0xf, "RING_BASE_LO with DMA_ENABLE set");
  expect_refused(env, reg::kRingBaseHi, 0x5a, 0xf, "RING_BASE_HI with DMA_ENABLE set");
  env.bench.write(reg::kCtrl, 0);
  expect_readback(env, reg::kRingSize, 16, 16, "RING_SIZE with DMA_ENABLE clear");
  expect_readback(env, reg::kRingBaseLo, 0, 0, "RING_BASE_LO with DMA_ENABLE clear");
  expect_readback(env, reg::kRingBaseHi, 0, 0, "RING_BASE_HI with DMA_ENABLE clear");

  info("GOLD_CODE write rebuilds the table");
  expect_readback(env, reg::kGoldCode, 0xffffffff, 0x1fff, "GOLD_CODE");
  env.bench.run(4);
  expect(env.bench.read(reg::kStatus) & reg::kStatusTableBuilding,
         "STATUS.TABLE_BUILDING clear just after a GOLD_CODE write");
  env.set_gold_code(1);

  info("illegal fields refused at commit");
  env.bench.write(reg::kIntEnable, reg::kIntError);
  nd::CarrierConfig c = base_config();
  c.r = 3;
  expect_config_refused(env, 2, c, "R 3");
  c = base_config();
  c.r = 17;
  expect_config_refused(env, 2, c, "R 17");
  c = base_config();
  c.rate = 3;
  expect_config_refused(env, 2, c, "RATE 3");
  c = base_config();
  c.nw_code = 3;
  expect_config_refused(env, 2, c, "NW 3");
  c = base_config();
  c.m_code = 3;
  expect_config_refused(env, 2, c, "M 3");
  c = base_config();
  c.window_offset = 1024;
  expect_config_refused(env, 2, c, "WINDOW_OFFSET equal to N_W");
  c = base_config();
  c.agc_gain_init = 15;
  expect_config_refused(env, 2, c, "AGC_GAIN_INIT 15");
  c = base_config();
  c.xi_cpre = 0;
  expect_config_refused(env, 2, c, "XI_CPRE 0");
  c = base_config();
  c.xi_cuw = 0;
  expect_config_refused(env, 2, c, "XI_CUW 0");
  c = base_config();
  c.xi_ver = 0;
  expect_config_refused(env, 2, c, "XI_VER 0");
  expect_eq(env.read_carrier(2, reg::kCfg3), 0, "CFG3 shadow keeps the refused XI_VER");
  c.xi_ver = 1;
  expect_eq(env.commit(4, c), 0, "carrier 4 commit with XI_VER 1");
  expect_eq(env.read_carrier(4, reg::kCfg3), 1, "carrier 4 CFG3 after the commit");
  c.enable = false;
  expect_eq(env.commit(4, c), 0, "commit that disables carrier 4 again");

  info("irq follows INT_STATUS.ERROR");
  c = base_config();
  c.r = 2;
  env.commit(2, c);
  env.bench.run(2);
  expect(env.dut->o_irq == 1, "irq low with ERROR.CONFIG set and enabled");
  env.bench.write(reg::kError, reg::kErrorConfig);
  env.bench.run(2);
  expect(env.dut->o_irq == 0, "irq high after ERROR cleared");
  env.bench.write(reg::kIntEnable, 0);

  info("admission boundary, one carrier");
  std::vector<nd::CarrierConfig> set(kCarriers);
  for (auto& x : set) x.enable = false;
  set[2] = base_config();
  uint32_t need = min_capacity(set);
  info("capacity needed %u", need);
  env.set_capacity(need - 1);
  expect_eq(env.commit(2, set[2]), reg::kErrorAdmission, "commit below the admission boundary");
  expect_eq(env.read_carrier(2, reg::kActiveCfg0), kCfg0Reset, "ACTIVE_CFG0 after refusal");
  env.set_capacity(need);
  expect_eq(env.commit(2, set[2]), 0, "commit at the admission boundary");
  env.bench.run(2);
  expect_eq(env.read_carrier(2, reg::kActiveCfg0), set[2].cfg0(), "ACTIVE_CFG0 after commit");

  info("admission boundary, mixed word periods and M");
  set[6] = base_config();
  set[6].rate = 0;
  set[6].nw_code = 2;
  set[6].m_code = 0;
  set[6].r = 8;
  need = min_capacity(set);
  info("capacity needed %u", need);
  env.set_capacity(need - 1);
  expect_eq(env.commit(6, set[6]), reg::kErrorAdmission, "second carrier below the boundary");
  env.set_capacity(need);
  expect_eq(env.commit(6, set[6]), 0, "second carrier at the boundary");

  info("a commit that disables is always admitted");
  env.set_capacity(1);
  nd::CarrierConfig off = set[6];
  off.enable = false;
  expect_eq(env.commit(6, off), 0, "disabling commit");
  env.set_capacity(332);

  info("commit pending until the slot boundary");
  c = base_config();
  c.window_offset = 8;
  expect_eq(env.commit(0, c), 0, "carrier 0 commit");
  env.set_ctrl(true, false);
  env.bench.run(4);
  expect(env.read_carrier(0, reg::kCStatus) & reg::kCStatusActive, "carrier 0 not active");
  expect_eq(env.read_carrier(0, reg::kGain), c.agc_gain_init, "GAIN after restart");
  nd::CarrierConfig next = c;
  next.window_offset = 16;
  next.r = 6;
  expect_eq(env.commit(0, next), 0, "carrier 0 second commit");
  expect(env.read_carrier(0, reg::kCStatus) & reg::kCStatusPending, "commit not pending");
  expect_refused(env, reg::carrier(0, reg::kCfg0), 0x1, 0xf, "CFG0 while pending");
  expect_refused(env, reg::carrier(0, reg::kCfg2), 0x1, 0xf, "CFG2 while pending");
  expect_refused(env, reg::carrier(0, reg::kCfg3), 0x44, 0xf, "CFG3 while pending");
  expect_eq(env.read_carrier(0, reg::kCfg3), next.xi_ver, "CFG3 after the refused write");
  std::vector<nd::Iq> beats(14);
  env.bench.axis.append(0, to_tdata(beats));
  env.bench.axis.burst(0, env.bench.now());
  env.bench.run(40);
  expect(env.read_carrier(0, reg::kCStatus) & reg::kCStatusPending,
         "commit applied before the slot boundary");
  expect_eq(env.read_carrier(0, reg::kActiveCfg0), c.cfg0(), "ACTIVE_CFG0 before the boundary");
  beats.assign(4, nd::Iq());
  env.bench.axis.append(0, to_tdata(beats));
  env.bench.axis.burst(0, env.bench.now());
  env.bench.run(40);
  expect_eq(env.read_carrier(0, reg::kCStatus) & reg::kCStatusPending, 0,
            "STATUS.PENDING after the slot boundary");
  expect_eq(env.read_carrier(0, reg::kActiveCfg0), next.cfg0(), "ACTIVE_CFG0 after the boundary");
  expect_eq(env.read_carrier(0, reg::kDiscards), 0, "DISCARDS of a running carrier");

  info("CTRL.ENABLE clear stops every carrier");
  env.set_ctrl(false, false);
  env.bench.run(4);
  expect_eq(env.read_carrier(0, reg::kCStatus) & reg::kCStatusActive, 0, "carrier 0 active");
}

TB_TEST(discards, 200000) {
  env.power_on();

  info("beats of disabled carriers, paced and back to back");
  std::vector<nd::Iq> beats(100);
  env.bench.axis.append(3, to_tdata(beats));
  env.bench.axis.pace_real(3, env.bench.now(), 2);
  beats.resize(37);
  env.bench.axis.append(9, to_tdata(beats));
  env.bench.axis.burst(9, env.bench.now() + 50);
  env.bench.wait_until([&] { return env.bench.axis.idle(); }, 10000, "beats sent");
  env.bench.run(10);
  for (int c = 0; c < kCarriers; ++c) {
    uint32_t want = c == 3 ? 100 : c == 9 ? 37 : 0;
    char what[64];
    snprintf(what, sizeof what, "carrier %d DISCARDS", c);
    expect_eq(env.read_carrier(c, reg::kDiscards), want, what);
  }

  info("an enabled carrier with CTRL.ENABLE low still discards");
  nd::CarrierConfig c = base_config();
  expect_eq(env.commit(3, c), 0, "carrier 3 commit");
  beats.assign(20, nd::Iq());
  env.bench.axis.append(3, to_tdata(beats));
  env.bench.axis.burst(3, env.bench.now());
  env.bench.run(40);
  expect_eq(env.read_carrier(3, reg::kDiscards), 120, "carrier 3 DISCARDS, CTRL.ENABLE low");

  info("a running carrier does not discard");
  env.set_ctrl(true, false);
  env.bench.run(4);
  env.bench.axis.append(3, to_tdata(beats));
  env.bench.axis.burst(3, env.bench.now());
  env.bench.axis.append(9, to_tdata(beats));
  env.bench.axis.burst(9, env.bench.now());
  env.bench.run(60);
  expect_eq(env.read_carrier(3, reg::kDiscards), 120, "carrier 3 DISCARDS while running");
  expect_eq(env.read_carrier(9, reg::kDiscards), 57, "carrier 9 DISCARDS");

  info("a counter write clears it");
  env.bench.write(reg::carrier(9, reg::kDiscards), 0);
  expect_eq(env.read_carrier(9, reg::kDiscards), 0, "carrier 9 DISCARDS after a write");

  info("clear during back-to-back beats keeps the increments after it");
  beats.assign(400, nd::Iq());
  env.bench.axis.append(9, to_tdata(beats));
  env.bench.axis.burst(9, env.bench.now());
  env.bench.run(150);
  ApbResponse w = env.bench.access(true, reg::carrier(9, reg::kDiscards), 0);
  env.bench.wait_until([&] { return env.bench.axis.idle(); }, 2000, "burst sent");
  env.bench.run(10);
  const auto& taken = env.bench.axis.streams[9].taken;
  uint64_t after = 0;
  for (size_t i = taken.size() - 400; i < taken.size(); ++i)
    if (taken[i] >= w.done_cycle) ++after;
  uint32_t seen = env.read_carrier(9, reg::kDiscards);
  info("beats at or after the clearing edge %llu, DISCARDS %u",
       static_cast<unsigned long long>(after), seen);
  expect(seen + 4 >= after && seen <= after + 4,
         "DISCARDS %u after a clear in mid-burst, beats from the clear on %llu", seen,
         static_cast<unsigned long long>(after));

  info("model agrees on every carrier");
  for (int k = 0; k < kCarriers; ++k) {
    if (k == 9) continue;
    char what[64];
    snprintf(what, sizeof what, "carrier %d DISCARDS against the model", k);
    expect_eq(env.read_carrier(k, reg::kDiscards), env.model.counters(k).discards, what);
  }
}

TB_TEST(reset, 400000) {
  env.power_on();

  info("traffic on an enabled and a disabled carrier");
  nd::CarrierConfig c = base_config();
  expect_eq(env.commit(2, c), 0, "carrier 2 commit");
  env.set_ctrl(true, true);
  env.bench.write(reg::kIntEnable, 0xf);
  std::vector<nd::Iq> beats(4000);
  env.bench.axis.append(2, to_tdata(beats));
  env.bench.axis.pace_real(2, env.bench.now(), 2);
  env.bench.axis.append(5, to_tdata(beats));
  env.bench.axis.pace_real(5, env.bench.now() + 7, 2);
  for (int i = 0; i < 50; ++i) env.bench.read(reg::carrier(2, reg::kGain));

  info("reset with an APB access and a beat in flight");
  env.bench.axis.stop(2);
  env.bench.axis.stop(5);
  beats.assign(64, nd::Iq());
  env.bench.axis.append(5, to_tdata(beats));
  env.bench.axis.burst(5, env.bench.now());
  env.bench.apb.start({false, reg::kId, 0, 0xf});
  env.bench.step();
  env.bench.step();
  uint64_t before_reset = env.bench.axis.beats_taken[5];
  env.dut->i_rst_n = 0;
  env.bench.run(6);
  expect_eq(env.bench.axis.beats_taken[5], before_reset, "beats taken during reset");

  // Release reset with an APB read queued and a beat held valid
  env.dut->i_rst_n = 1;
  env.bench.apb.abort();
  env.bench.apb.start({false, reg::kId, 0, 0xf});
  uint64_t release = env.bench.now();
  env.dut->i_clk = 0;
  env.dut->eval();
  expect(env.dut->o_s_axis_tready == 1, "s_axis_tready low in the first cycle after reset");
  expect(env.dut->o_m_axi_bready == 1, "bready low in the first cycle after reset");
  env.bench.step();
  expect_eq(env.bench.axis.beats_taken[5], before_reset + 1,
            "beat presented in the first cycle after reset taken at the next edge");
  while (env.bench.apb.busy()) env.bench.step();
  ApbResponse r = env.bench.apb.last;
  expect_eq(r.setup_cycle, release, "APB setup phase in the first cycle after reset");
  expect_eq(r.done_cycle, release + 2, "APB read completion cycle");
  expect_eq(r.rdata, reg::kIdValue, "ID read in the first cycle after reset");
  env.reset_model();

  env.bench.wait_until([&] { return env.bench.axis.idle(); }, 1000, "burst sent");
  uint64_t after_reset = env.bench.axis.beats_taken[5] - before_reset;
  env.bench.run(4100);

  info("registers back at reset values");
  for (const RegValue& v : kGlobalReset) {
    if (v.offset == reg::kStatus) continue;
    char what[64];
    snprintf(what, sizeof what, "%s after reset in traffic", v.name);
    expect_eq(env.bench.read(v.offset), v.value, what);
  }
  expect_eq(env.read_carrier(2, reg::kActiveCfg0), kCfg0Reset, "carrier 2 ACTIVE_CFG0 after reset");
  expect_eq(env.read_carrier(2, reg::kCStatus), 0, "carrier 2 STATUS after reset");
  expect_eq(env.read_carrier(5, reg::kDiscards), after_reset, "carrier 5 DISCARDS after reset");
  expect_eq(env.dut->o_irq, 0, "irq after reset");

  info("the block runs again");
  expect_eq(env.commit(2, c), 0, "carrier 2 commit after reset");
  env.set_ctrl(true, false);
  env.bench.run(4);
  expect(env.read_carrier(2, reg::kCStatus) & reg::kCStatusActive, "carrier 2 not active");
}
