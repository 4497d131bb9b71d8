// Report path under errors, stalls, restarts and resets

#include <algorithm>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "tb_counts.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr double kLevel = -6.0;
const std::vector<uint32_t> kCapacities = {48, 56, 64, 72, 80, 88, 96, 112, 128, 166, 332};

// Commit through the registers without the write to ERROR that Env::commit makes first
uint32_t commit_keep_error(Env& env, int carrier, const nd::CarrierConfig& config) {
  uint32_t cfg3 = env.cfg3_value(carrier, config);
  env.bench.write(reg::carrier(carrier, reg::kCfg0), config.cfg0());
  env.bench.write(reg::carrier(carrier, reg::kCfg1), config.cfg1());
  env.bench.write(reg::carrier(carrier, reg::kCfg2), config.cfg2());
  env.bench.write(reg::carrier(carrier, reg::kCfg3), cfg3);
  ApbResponse r = env.bench.access(true, reg::carrier(carrier, reg::kCommit), 1);
  expect(!r.slverr, "commit of carrier %d: PSLVERR", carrier);
  uint32_t errors = env.bench.read(reg::kError) & (reg::kErrorConfig | reg::kErrorAdmission);
  if (errors == 0) {
    nd::CarrierConfig held =
        nd::CarrierConfig::from_regs(config.cfg0(), config.cfg1(), config.cfg2(), cfg3);
    env.cfg[carrier] = held;
    env.model.commit(carrier, held);
  }
  info("commit carrier %d cfg0 0x%08x, ERROR left as it was: refusal bits 0x%x", carrier,
       config.cfg0(), errors);
  return errors;
}

// Commit with the sample source held, so that no beat is taken in the cycle of a write
uint32_t commit_held(Env& env, int carrier, const nd::CarrierConfig& config) {
  env.bench.axis.hold = true;
  uint32_t errors = env.commit(carrier, config);
  env.bench.axis.hold = false;
  return errors;
}

// Answers an error instead of the slave's OKAY to chosen ring slots, SLVERR, DECERR and EXOKAY
// in turn. Each such slot fails its first write after an OKAY, up to a limit, and any other
// write fails at a given rate, up to a total. A failed slot is poisoned again, so that a RING_WR
// that moved over it shows a slot that was never written.
class BrespFault {
 public:
  BrespFault(Env& env, std::vector<uint32_t> slots, int limit, uint32_t random_pct,
             int random_limit)
      : env_(env), slots_(std::move(slots)), limit_(limit), random_pct_(random_pct),
        random_limit_(random_limit), rng_(env.seed * 11 + 5) {
    env_.bench.monitors.push_back([this] { watch(); });
  }

  ~BrespFault() { env_.bench.monitors.pop_back(); }

  struct Fault {
    uint64_t cycle;
    uint32_t slot;
  };
  std::vector<Fault> faults;

 private:
  void watch() {
    Dut* dut = env_.dut.get();
    if (!dut->i_rst_n) {
      addresses_.clear();
      return;
    }
    if (dut->i_m_axi_bvalid && dut->o_m_axi_bready && !addresses_.empty()) {
      uint64_t addr = addresses_.front();
      addresses_.pop_front();
      uint32_t slot = static_cast<uint32_t>((addr - env_.ring.base) / kReportBytes);
      bool chosen = std::find(slots_.begin(), slots_.end(), slot) != slots_.end();
      bool wrap = chosen && !last_failed_[slot] && failed_[slot] < limit_;
      bool random = !chosen && random_failed_ < random_limit_ && rng_() % 100 < random_pct_;
      random_failed_ += random ? 1 : 0;
      if (wrap || random) {
        static const uint8_t kResponses[] = {2, 3, 1};
        dut->i_m_axi_bresp = kResponses[faults.size() % 3];
        env_.bench.axi.poison(addr);
        ++failed_[slot];
        last_failed_[slot] = true;
        faults.push_back({env_.bench.now(), slot});
        info("response %u to the write of ring slot %u, %zu later bursts outstanding",
             dut->i_m_axi_bresp, slot, addresses_.size());
      } else {
        last_failed_[slot] = false;
      }
    }
    if (dut->o_m_axi_awvalid && dut->i_m_axi_awready) addresses_.push_back(dut->o_m_axi_awaddr);
  }

  Env& env_;
  std::vector<uint32_t> slots_;
  int limit_;
  uint32_t random_pct_;
  int random_limit_;
  int random_failed_ = 0;
  std::mt19937_64 rng_;
  std::deque<uint64_t> addresses_;
  std::map<uint32_t, int> failed_;
  std::map<uint32_t, bool> last_failed_;
};

// Software that reads the ring and, on an AXI error, waits, commits a carrier with ERROR.AXI
// still set and then clears it
class ErrorHandler {
 public:
  ErrorHandler(Env& env, int commit_carrier, nd::CarrierConfig commit_cfg)
      : env_(env), carrier_(commit_carrier), cfg_(commit_cfg) {}

  int halts = 0;

  void serve(uint64_t cycles) {
    uint64_t end = env_.bench.now() + cycles;
    while (env_.bench.now() < end) step();
  }

  void serve_stream(const std::vector<Lane>& lanes) {
    stream_lanes(env_, lanes, [this] { step(); });
  }

  bool halted() const { return halted_at_ != 0; }

 private:
  void step() {
    env_.bench.step();
    if (env_.bench.now() < next_) return;
    next_ = env_.bench.now() + 1000;
    uint32_t error_bits = env_.bench.read(reg::kError);
    uint32_t wr = env_.bench.read(reg::kRingWr);
    if ((error_bits & reg::kErrorAxi) && !halted()) {
      halted_at_ = env_.bench.now();
      halted_wr_ = wr;
      ++halts;
      info("ERROR.AXI set, RING_WR %u", wr);
      expect(env_.bench.read(reg::kStatus) & reg::kStatusDmaHalted,
             "STATUS.DMA_HALTED clear with ERROR.AXI set");
    }
    if (halted()) {
      expect_eq(wr, halted_wr_, "RING_WR while the DMA is halted");
      if (env_.bench.now() - halted_at_ >= 2500) release();
    }
    env_.ring.service();
  }

  // Commit a carrier during the halt, unless its last commit is still pending, then clear the
  // error
  void release() {
    if (env_.read_carrier(carrier_, reg::kCStatus) & reg::kCStatusPending) {
      info("carrier %d commit still pending, no commit in this halt", carrier_);
    } else {
      cfg_.r = cfg_.r == 4 ? 5 : 4;
      env_.bench.axis.hold = true;
      expect_eq(commit_keep_error(env_, carrier_, cfg_), 0, "commit while the DMA is halted");
      env_.bench.axis.hold = false;
    }
    expect(env_.bench.read(reg::kError) & reg::kErrorAxi, "ERROR.AXI lost across a commit");
    expect(env_.bench.read(reg::kStatus) & reg::kStatusDmaHalted,
           "DMA left its halt across a commit");
    expect_eq(env_.bench.read(reg::kRingWr), halted_wr_, "RING_WR after a commit in the halt");
    env_.bench.write(reg::kError, reg::kErrorAxi);
    info("ERROR.AXI cleared after %llu cycles halted",
         static_cast<unsigned long long>(env_.bench.now() - halted_at_));
    halted_at_ = 0;
  }

  Env& env_;
  int carrier_;
  nd::CarrierConfig cfg_;
  uint64_t halted_at_ = 0;
  uint32_t halted_wr_ = 0;
  uint64_t next_ = 0;
};

// Give the model the wait of each carrier's search job behind the jobs of carriers whose samples
// are ready earlier, so that noise updates fall on the block's side of the endings. Every lane
// must have the same chip rate and word length.
void set_queue_latency(Env& env, const std::vector<Lane>& lanes) {
  const nd::CarrierConfig& cfg = lanes.front().cfg;
  const uint64_t chip_cycles = env.capacity >> cfg.rate;
  const uint64_t job_cycles = env.model.search_job_cycles(cfg);
  std::vector<std::pair<uint64_t, int>> ready;
  for (const Lane& lane : lanes)
    ready.push_back({lane.cfg.window_offset * chip_cycles + 3 * lane.carrier, lane.carrier});
  std::sort(ready.begin(), ready.end());
  uint64_t done = 0;
  for (const auto& r : ready) {
    done = std::max(done, r.first) + job_cycles;
    uint64_t chips = (done - r.first + chip_cycles - 1) / chip_cycles;
    env.model.set_search_latency(r.second, static_cast<uint32_t>(chips));
    info("model: carrier %d search completes %llu chips after its samples", r.second,
         static_cast<unsigned long long>(chips));
  }
}

// Carriers at R 4 and N_MD 1
std::vector<Lane> fast_lanes(const std::vector<int>& carriers) {
  std::vector<Lane> lanes(carriers.size());
  for (size_t i = 0; i < carriers.size(); ++i) {
    lanes[i].carrier = carriers[i];
    lanes[i].cfg = fast_config(4, 1);
  }
  return lanes;
}

// Place four words and a CUW at the test level, and return the truth row they give
Truth place(Lane& lane, uint32_t slot, double h, int sig, double freq_hz, int ending = 1) {
  lane.terminals.push_back(terminal_at(lane.cfg, slot, h, sig, kLevel, freq_hz, 4, true));
  return {lane.carrier, sig, slot, h, freq_hz, ending};
}

// Set the least listed capacity that admits the lanes, and the model's search queue wait when
// asked
uint32_t admit(Env& env, const std::vector<Lane>& lanes, bool queue) {
  uint32_t capacity = admitting_capacity(lanes, kCapacities);
  expect(capacity != 0, "no capacity admits the carriers");
  env.set_capacity(capacity);
  if (queue) set_queue_latency(env, lanes);
  return capacity;
}

// Reports of a carrier in the ring so far
int reports_of(const Env& env, int carrier) {
  int count = 0;
  for (const SeenReport& s : env.ring.seen) count += decode(s.words).carrier == carrier ? 1 : 0;
  return count;
}

}  // namespace

TB_TEST(error_wrap, 1500000) {
  setup_block(env, 4, 1);
  env.bench.write(reg::kIntEnable, reg::kIntError | reg::kIntDrop);
  env.bench.axi.cfg.aw_ready_pct = 70;
  env.bench.axi.cfg.w_ready_pct = 60;
  env.bench.axi.cfg.latency = 1200;

  // Carriers 0 and 1 end in pairs, a slot apart, so that a failed write has another one
  // outstanding and the ring of four never fills
  std::vector<Lane> lanes = fast_lanes({0, 1, 8});
  std::vector<Truth> truth;
  for (int c = 0; c < 2; ++c) {
    for (int k = 0; k < 4; ++k) {
      double freq = k % 2 ? -500.0 : 300.0;
      truth.push_back(place(lanes[c], 1 + k, 30 + 40 * k + 4 * c, 4 * k + c, freq));
    }
  }

  // Carrier 8 carries noise and takes a commit in every halt
  lanes[2].cfg.window_offset = 450;
  uint32_t capacity = admit(env, lanes, false);
  info("capacity %u, ring of 4 slots, SLVERR to the first write of slots 3 and 0 in a lap and "
       "to a fifth of the others", capacity);

  BrespFault fault(env, {3, 0}, 2, 20, 4);
  ErrorHandler handler(env, 8, lanes[2].cfg);
  set_queue_latency(env, lanes);
  start_lanes(env, lanes, 10, 51);
  handler.serve_stream(lanes);
  uint64_t tail = word_cycles(env, lanes[0].cfg) / 4 + 20000;
  handler.serve(tail);
  while (handler.halted()) handler.serve(1000);
  env.set_ctrl(false, true);
  handler.serve(8000);
  env.ring.service();
  info("traffic done: %zu SLVERR responses, %d halts", fault.faults.size(), handler.halts);

  bool wrap_end = false, wrap_start = false;
  for (const BrespFault::Fault& f : fault.faults) {
    wrap_end = wrap_end || f.slot == 3;
    wrap_start = wrap_start || (f.slot == 0 && f.cycle > fault.faults.front().cycle);
  }
  expect(wrap_end && wrap_start, "no SLVERR on both sides of the ring wrap");
  expect(handler.halts >= 3, "only %d halts", handler.halts);
  expect_eq(env.bench.read(reg::kReportDrops), 0, "REPORT_DROPS");
  finish(env, truth);
  expect_eq(env.ring.seen.size(), 8, "reports read");
}

TB_TEST(stall_disable, 1500000) {
  setup_block(env, 32, 1);

  // Five reports on each of three carriers end within a few chips of each other
  std::vector<Lane> lanes = fast_lanes({0, 1, 2});
  std::vector<Truth> truth;
  for (int c = 0; c < 3; ++c) {
    for (int k = 0; k < 5; ++k)
      truth.push_back(place(lanes[c], 1, 8 + 36 * k + 2 * c, (5 * c + 3 * k) % 16, 200.0));
  }
  uint32_t capacity = admit(env, lanes, true);
  info("capacity %u, AXI slave takes no AW and no W", capacity);

  // Stall the write channels and let the fifteen reports queue in the block
  env.bench.axi.cfg.aw_ready_pct = 0;
  env.bench.axi.cfg.w_ready_pct = 0;
  start_lanes(env, lanes, 8, 52);
  env.bench.wait_until([&] { return env.model.reports.size() >= 15; }, 1200000,
                       "fifteen reports in the model");
  env.run(5000, 3000);
  expect_eq(env.bench.read(reg::kRingWr), 0, "RING_WR with the write channels stalled");
  expect(env.dut->o_m_axi_awvalid || env.dut->o_m_axi_wvalid, "no burst waits on the stall");
  info("%zu reports in the model, none written", env.model.reports.size());

  // Disable carrier 2 while its five reports wait. The commit takes effect at its next slot
  // boundary, so its samples run on until the end of its stream.
  info("disable carrier 2");
  nd::CarrierConfig off = lanes[2].cfg;
  off.enable = false;
  expect_eq(commit_held(env, 2, off), 0, "disabling commit of carrier 2");
  env.bench.wait_until([&] { return !env.bench.axis.streams[2].pending(); }, 200000,
                       "end of the carrier 2 stream");
  env.run(200, 3000);
  expect_eq(env.read_carrier(2, reg::kCStatus) & (reg::kCStatusActive | reg::kCStatusPending), 0,
            "carrier 2 active or pending after its disabling commit and slot boundary");
  expect(env.read_carrier(2, reg::kDiscards) > 0, "no beat of carrier 2 discarded");
  expect_eq(env.bench.read(reg::kRingWr), 0, "RING_WR with the write channels stalled");

  // Clear DMA_ENABLE with a burst waiting, then release the slave
  info("clear DMA_ENABLE and release the write channels");
  env.set_ctrl(true, false);
  env.bench.axi.cfg.aw_ready_pct = 100;
  env.bench.axi.cfg.w_ready_pct = 100;
  env.run(20000, 3000);
  size_t answered = env.bench.axi.bursts.size();
  info("%zu bursts answered with DMA_ENABLE clear", answered);
  expect(answered <= 1, "%zu bursts after DMA_ENABLE was cleared, the current one at most",
         answered);
  expect_eq(env.bench.axi.outstanding(), 0, "bursts outstanding with DMA_ENABLE clear");

  // Enable carrier 2 again with a new preamble, which sets DMA_ENABLE
  info("enable carrier 2 again");
  std::vector<Lane> again(1);
  again[0] = lanes[2];
  again[0].terminals.clear();
  Truth fresh = place(again[0], 1, 99, 7, -700.0);
  start_lanes(env, again, 7, 53);
  run_lanes(env, lanes);
  finish(env, truth);
  check_truth(env, {fresh});
  expect_eq(env.ring.seen.size(), 16, "reports read");
  expect_eq(reports_of(env, 2), 6, "reports of carrier 2");
}

TB_TEST(reset_burst, 1000000) {
  setup_block(env, 16, 1);
  std::vector<Lane> lanes = fast_lanes({4});
  place(lanes[0], 1, 70, 11, 0.0);
  uint32_t capacity = admit(env, lanes, false);
  env.bench.axi.cfg.aw_ready_pct = 0;
  env.bench.axi.cfg.w_ready_pct = 0;
  start_lanes(env, lanes, 7, 54);

  // Take the first W beat of the first report and hold its AW and second beat
  env.bench.wait_until([&] { return env.dut->o_m_axi_wvalid && env.dut->o_m_axi_awvalid; },
                       1000000, "first report burst");
  env.bench.axi.cfg.w_ready_pct = 100;
  env.bench.step();
  env.bench.axi.cfg.w_ready_pct = 0;
  env.bench.run(50);
  expect(env.dut->o_m_axi_wvalid && env.dut->o_m_axi_wlast, "second W beat not presented");
  expect(env.dut->o_m_axi_awvalid, "AW not held");

  // Stop the samples first, so that no beat is taken between the reset and the model's restart
  env.bench.axis.stop(4);
  env.bench.wait_until([&] { return env.bench.axis.idle(); }, 1000, "last beat taken");
  expect(env.dut->o_m_axi_wvalid && env.dut->o_m_axi_awvalid, "burst no longer waiting");

  // Reset between the beats, then answer a burst that no longer exists in the first cycle
  info("reset between the two W beats of a burst, AW waiting");
  bool injected = false;
  env.bench.monitors.push_back([&] {
    if (injected || env.bench.clock.in_reset || env.bench.clock.since_reset != 0) return;
    env.dut->i_m_axi_bvalid = 1;
    env.dut->i_m_axi_bresp = 2;
    env.dut->i_m_axi_bid = 0;
    injected = true;
  });
  env.bench.reset(5);
  env.bench.axi.cfg.aw_ready_pct = 100;
  env.bench.axi.cfg.w_ready_pct = 100;
  env.bench.run(1);
  env.bench.monitors.pop_back();
  expect(injected, "stray response not driven");
  env.bench.run(4100);
  expect_eq(env.bench.read(reg::kError), 0, "ERROR after a stray SLVERR response");
  expect_eq(env.bench.read(reg::kStatus) & reg::kStatusDmaHalted, 0, "STATUS.DMA_HALTED");
  expect_eq(env.bench.read(reg::kRingWr), 0, "RING_WR after reset");
  expect_eq(env.bench.axi.bursts.size(), 0, "responses before the reset");

  // Two preambles after the reset must take ring slots 0 and 1 in order
  info("run again from reset");
  env.reset_model();
  env.ring.seen.clear();
  env.set_capacity(capacity);
  env.ring.setup(env.ring.base, 16);
  lanes[0].terminals.clear();
  std::vector<Truth> truth = {place(lanes[0], 1, 30, 3, 100.0),
                             place(lanes[0], 2, 140, 12, -100.0)};
  start_lanes(env, lanes, 8, 55);
  run_lanes(env, lanes);
  finish(env, truth);
  expect_eq(env.ring.seen.size(), 2, "reports after reset");
  for (size_t i = 0; i < env.ring.seen.size(); ++i) {
    expect_eq(env.ring.seen[i].slot, i, "ring slot after reset");
    expect_eq(decode(env.ring.seen[i].words).seq, i, "sequence after reset");
  }
  expect_eq(env.bench.read(reg::kError), 0, "ERROR at the end");
}

TB_TEST(code_live, 1500000) {
  setup_block(env, 32, 1);

  // A preamble from slot 1 ends before the code write and one from slot 3 is live across it
  std::vector<Lane> lanes = fast_lanes({1, 3, 5});
  std::vector<Truth> truth;
  for (int c = 0; c < 3; ++c) {
    lanes[c].cfg.window_offset = static_cast<uint16_t>(40 * c);
    int sig = 3 * c + 1;
    double h = 20 + 40 * c;
    truth.push_back(place(lanes[c], 1, h, sig, 500.0));
    truth.push_back(place(lanes[c], 3, h + 60, sig + 1, -500.0, 0));
  }
  uint32_t capacity = admit(env, lanes, true);
  info("capacity %u, AW channel stalled", capacity);
  env.bench.axi.cfg.aw_ready_pct = 0;
  start_lanes(env, lanes, 8, 56);

  // Write the gateway code in the middle of slot 6, with the first reports waiting
  uint64_t mid = 2 * (slot_start(lanes[0].cfg, 6) + 500);
  env.bench.wait_until([&] { return env.bench.axis.streams[1].next >= mid; }, 1200000,
                       "slot 6 of carrier 1");
  int live = 0;
  for (const nd::Context& x : env.model.contexts()) live += x.live ? 1 : 0;
  info("model: %d live contexts, %zu reports, before the code write", live,
       env.model.reports.size());
  expect(live >= 3, "only %d live contexts at the code write", live);
  expect_eq(env.bench.read(reg::kRingWr), 0, "RING_WR with the AW channel stalled");
  env.bench.axis.hold = true;
  env.bench.write(reg::kGoldCode, 0x0b5d);
  env.glb.gold_code = 0x0b5d;
  env.model.set_global(env.glb);
  env.bench.axis.hold = false;
  env.bench.run(8);
  expect(env.bench.read(reg::kStatus) & reg::kStatusTableBuilding,
         "STATUS.TABLE_BUILDING clear after the code write");
  env.run(6000, 3000);
  env.bench.axi.cfg.aw_ready_pct = 100;
  info("AW channel released");
  env.drain(3000);
  env.run(30000, 3000);
  env.ring.service();
  env.compare_reports();
  env.check_counters();
  check_truth(env, truth);
  expect_eq(env.ring.seen.size(), 3, "reports of the preambles that ended before the write");

  // Two of the restarted carriers find a preamble of the new code
  info("send a preamble of the new code on carriers 1 and 5");
  env.set_ctrl(false, true);
  lanes = {lanes[0], lanes[2]};
  set_queue_latency(env, lanes);
  std::vector<Truth> fresh;
  for (Lane& lane : lanes) {
    lane.terminals.clear();
    fresh.push_back(place(lane, 1, 77, (lane.carrier + 7) % 16, 0.0));
  }
  start_lanes(env, lanes, 7, 57);
  run_lanes(env, lanes);
  finish(env, fresh);
  expect_eq(env.ring.seen.size(), 5, "reports read");
}

TB_TEST(stall_full, 1500000) {
  setup_block(env, 64, 1);

  // Thirty-five reports end within a few chips, past the 32 that the block holds
  std::vector<Lane> lanes = fast_lanes({0, 1, 2, 3, 4, 5, 6});
  std::vector<Truth> truth;
  for (int c = 0; c < 7; ++c) {
    for (int k = 0; k < 5; ++k)
      truth.push_back(place(lanes[c], 1, 8 + 36 * k + (c % 3), (c + 3 * k) % 16, -300.0));
  }
  uint32_t capacity = admit(env, lanes, true);
  info("capacity %u, DMA_ENABLE clear until every ending is due", capacity);
  start_lanes(env, lanes, 7, 58);
  env.set_ctrl(true, false);
  env.bench.wait_until([&] { return env.model.reports.size() >= 35; }, 1200000,
                       "thirty-five reports in the model");
  env.run(10000, 3000);
  expect_eq(env.bench.read(reg::kRingWr), 0, "RING_WR with DMA_ENABLE clear");
  expect_eq(env.bench.axi.bursts.size(), 0, "bursts with DMA_ENABLE clear");

  // Reconfigure carrier 6 with the block full of reports, and see the commit take effect
  info("commit carrier 6 with the report queue full");
  nd::CarrierConfig next = lanes[6].cfg;
  next.r = 5;
  expect_eq(commit_held(env, 6, next), 0, "carrier 6 commit");
  uint64_t limit = word_cycles(env, next) + 2000;
  env.bench.wait_until(
      [&] { return (env.read_carrier(6, reg::kCStatus) & reg::kCStatusPending) == 0; }, limit,
      "carrier 6 commit taking effect with the report queue full");
  expect_eq(env.read_carrier(6, reg::kActiveCfg0), next.cfg0(), "carrier 6 ACTIVE_CFG0");
  lanes[6].cfg = next;

  info("set DMA_ENABLE");
  env.set_ctrl(true, true);
  run_lanes(env, lanes);
  finish(env, truth);
  expect_eq(env.ring.seen.size(), 35, "reports read");

  // A stall that cut a candidate release short would show as drops the model does not have
  check_counter_ranges(env);
}

TB_TEST(stop_full, 1500000) {
  setup_block(env, 64, 1);

  // Thirty-five reports end within a few chips with DMA_ENABLE clear
  std::vector<Lane> lanes = fast_lanes({0, 1, 2, 3, 4, 5, 6});
  std::vector<Truth> truth;
  for (int c = 0; c < 7; ++c) {
    for (int k = 0; k < 5; ++k)
      truth.push_back(place(lanes[c], 1, 12 + 35 * k + (c % 4), (2 * c + 5 * k) % 16, 600.0));
  }
  uint32_t capacity = admit(env, lanes, true);
  info("capacity %u, DMA_ENABLE clear until every ending is due", capacity);
  start_lanes(env, lanes, 7, 59);
  env.set_ctrl(true, false);
  env.bench.wait_until([&] { return env.model.reports.size() >= 35; }, 1200000,
                       "thirty-five reports in the model");
  env.run(10000, 3000);
  expect_eq(env.bench.axi.bursts.size(), 0, "bursts with DMA_ENABLE clear");

  // Stop every carrier with the report queue full, then let the DMA run
  info("clear CTRL.ENABLE with the report queue full");
  for (const Lane& lane : lanes) env.bench.axis.stop(lane.carrier);
  env.bench.wait_until([&] { return env.bench.axis.idle(); }, 1000, "last beat taken");
  env.set_ctrl(false, false);
  env.run(5000, 3000);
  for (const Lane& lane : lanes)
    expect_eq(env.read_carrier(lane.carrier, reg::kCStatus) & reg::kCStatusActive, 0,
              "carrier active after CTRL.ENABLE was cleared");
  info("set DMA_ENABLE");
  env.set_ctrl(false, true);
  env.run(60000, 3000);
  env.ring.service();
  env.compare_reports();
  env.check_counters();
  check_truth(env, truth);
  expect_eq(env.ring.seen.size(), 35, "reports read after the stop");

  // The block runs again after the stop
  info("enable carrier 0 again with one more preamble");
  std::vector<Lane> again(1);
  again[0] = lanes[0];
  again[0].terminals.clear();
  Truth fresh = place(again[0], 1, 140, 1, 0.0);
  set_queue_latency(env, again);
  start_lanes(env, again, 7, 60);
  run_lanes(env, again);
  finish(env, {fresh});
  expect_eq(env.ring.seen.size(), 36, "reports read");
}

TB_TEST(error_disabled, 1000000) {
  setup_block(env, 16, 1);
  env.bench.axi.cfg.latency = 3000;

  // Two reports of one carrier a slot apart, the first one's write answered with SLVERR
  std::vector<Lane> lanes = fast_lanes({6});
  std::vector<Truth> truth = {place(lanes[0], 1, 60, 2, 800.0), place(lanes[0], 2, 120, 9, -800.0)};
  admit(env, lanes, false);
  BrespFault fault(env, {0}, 1, 0, 0);
  start_lanes(env, lanes, 8, 61);

  // Clear DMA_ENABLE while the failing burst waits for its response
  env.bench.wait_until([&] { return env.bench.axi.outstanding() > 0; }, 1000000,
                       "first report burst");
  info("clear DMA_ENABLE with the first burst outstanding");
  env.set_ctrl(true, false);
  env.bench.wait_until([&] { return !fault.faults.empty(); }, 5000, "SLVERR response");
  env.run(100, 3000);
  expect(env.bench.read(reg::kError) & reg::kErrorAxi, "ERROR.AXI clear after SLVERR");

  // Clear the error with DMA_ENABLE still clear, and expect no burst
  info("clear ERROR.AXI with DMA_ENABLE clear");
  env.bench.write(reg::kError, reg::kErrorAxi);
  size_t before = env.bench.axi.bursts.size();
  uint64_t quiet_from = env.bench.now();
  bool issued = false;
  env.bench.monitors.push_back(
      [&] { issued = issued || env.dut->o_m_axi_awvalid || env.dut->o_m_axi_wvalid; });
  env.run(20000, 3000);
  env.bench.monitors.pop_back();
  expect(!issued, "AW or W issued with DMA_ENABLE clear after the error was cleared");
  expect_eq(env.bench.axi.bursts.size(), before, "bursts answered with DMA_ENABLE clear");
  expect_eq(env.bench.read(reg::kRingWr), 0, "RING_WR with the first report failed");
  info("no burst in %llu cycles", static_cast<unsigned long long>(env.bench.now() - quiet_from));

  // Set DMA_ENABLE, and both reports must arrive in order
  info("set DMA_ENABLE");
  env.set_ctrl(true, true);
  run_lanes(env, lanes);
  finish(env, truth);
  expect_eq(env.ring.seen.size(), 2, "reports read");
  expect_eq(fault.faults.size(), 1, "SLVERR responses");
}

TB_TEST(resize_waiting, 1000000) {
  setup_block(env, 16, 1);

  // Four reports of one carrier end with DMA_ENABLE clear
  std::vector<Lane> lanes = fast_lanes({11});
  std::vector<Truth> truth;
  for (int k = 0; k < 4; ++k) truth.push_back(place(lanes[0], 1, 20 + 45 * k, 4 * k + 3, 100.0));
  admit(env, lanes, false);
  start_lanes(env, lanes, 7, 62);
  env.set_ctrl(true, false);
  env.bench.wait_until([&] { return env.model.reports.size() >= 4; }, 1000000,
                       "four reports in the model");
  env.run(5000, 3000);
  expect_eq(env.bench.axi.bursts.size(), 0, "bursts with DMA_ENABLE clear");

  // Move and shrink the ring while the reports wait, so that a write to the old ring shows
  info("move the ring and shrink it to five slots with four reports waiting");
  env.ring.setup(0x0000001200008000ull, 5);
  expect_eq(env.bench.read(reg::kRingSize), 5, "RING_SIZE");
  info("set DMA_ENABLE");
  env.set_ctrl(true, true);
  run_lanes(env, lanes);
  finish(env, truth);
  expect_eq(env.ring.seen.size(), 4, "reports read");
  for (size_t i = 0; i < env.ring.seen.size(); ++i)
    expect_eq(env.ring.seen[i].slot, i, "ring slot of a waiting report");
  for (const AxiBurst& b : env.bench.axi.bursts)
    expect(b.addr >= env.ring.base && b.addr < env.ring.addr(5), "write at 0x%llx outside the ring",
           static_cast<unsigned long long>(b.addr));
  expect_eq(env.bench.read(reg::kReportDrops), 0, "REPORT_DROPS");
}

TB_TEST(reset_full, 1500000) {
  setup_block(env, 64, 1);

  // Thirty-six reports of four carriers end in two slots with DMA_ENABLE clear
  std::vector<Lane> lanes = fast_lanes({0, 4, 8, 12});
  for (int c = 0; c < 4; ++c) {
    for (int k = 0; k < 9; ++k) {
      double h = k < 5 ? 10 + 38 * k : 30 + 38 * (k - 5);
      place(lanes[c], k < 5 ? 1 : 2, h, (3 * c + 7 * k) % 16, 0.0);
    }
  }
  uint32_t capacity = admit(env, lanes, true);
  info("capacity %u, DMA_ENABLE clear", capacity);
  start_lanes(env, lanes, 8, 63);
  env.set_ctrl(true, false);
  env.bench.wait_until([&] { return env.model.reports.size() >= 36; }, 1400000,
                       "thirty-six reports in the model");
  env.run(5000, 3000);
  expect_eq(env.bench.axi.bursts.size(), 0, "bursts with DMA_ENABLE clear");

  // Reset with the report queue full and the controller stalled
  info("reset with %zu reports due in the model and none written", env.model.reports.size());
  for (const Lane& lane : lanes) env.bench.axis.stop(lane.carrier);
  env.bench.wait_until([&] { return env.bench.axis.idle(); }, 1000, "last beat taken");
  env.bench.reset(5);
  env.bench.run(4100);
  expect_eq(env.bench.read(reg::kRingWr), 0, "RING_WR after reset");
  expect_eq(env.bench.read(reg::kReports), 0, "REPORTS after reset");

  // Only the one preamble sent after the reset may be reported
  info("run one carrier again from reset");
  env.reset_model();
  env.ring.seen.clear();
  std::vector<Lane> again(1);
  again[0] = lanes[1];
  again[0].terminals.clear();
  Truth fresh = place(again[0], 1, 88, 13, 0.0);
  admit(env, again, false);
  env.ring.setup(env.ring.base, 16);
  start_lanes(env, again, 7, 64);
  run_lanes(env, again);
  finish(env, {fresh});
  expect_eq(env.ring.seen.size(), 1, "reports after reset");
  expect_eq(env.bench.axi.bursts.size(), 1, "bursts after reset");
  if (!env.ring.seen.empty())
    expect_eq(decode(env.ring.seen[0].words).seq, 0, "sequence after reset");
}

TB_TEST(error_w_ahead, 1000000) {
  setup_block(env, 32, 1);

  // AW is taken rarely and W always, so that W bursts run ahead of their AW
  env.bench.axi.cfg.aw_ready_pct = 8;
  env.bench.axi.cfg.w_ready_pct = 100;
  env.bench.axi.cfg.latency = 40;
  std::vector<Lane> lanes = fast_lanes({12, 13, 14});
  std::vector<Truth> truth;
  for (int c = 0; c < 3; ++c) {
    for (int k = 0; k < 5; ++k)
      truth.push_back(place(lanes[c], 1, 14 + 36 * k + 2 * c, (7 * c + 3 * k) % 16, -900.0));
  }
  admit(env, lanes, true);

  // Count AW and complete W bursts, and note how far W ran ahead at each error response
  uint64_t aw_count = 0, w_count = 0, most_ahead = 0;
  std::vector<uint64_t> ahead_at_error;
  BrespFault fault(env, {0, 5}, 1, 0, 0);
  env.bench.monitors.push_back([&] {
    Dut* dut = env.dut.get();
    if (!dut->i_rst_n) return;
    if (dut->i_m_axi_bvalid && dut->o_m_axi_bready && dut->i_m_axi_bresp != 0)
      ahead_at_error.push_back(w_count > aw_count ? w_count - aw_count : 0);
    if (dut->o_m_axi_awvalid && dut->i_m_axi_awready) ++aw_count;
    if (dut->o_m_axi_wvalid && dut->i_m_axi_wready && dut->o_m_axi_wlast) ++w_count;
    if (w_count > aw_count) most_ahead = std::max(most_ahead, w_count - aw_count);
  });
  ErrorHandler handler(env, 14, lanes[2].cfg);
  start_lanes(env, lanes, 7, 65);
  handler.serve_stream(lanes);
  handler.serve(word_cycles(env, lanes[0].cfg) / 4 + 20000);
  while (handler.halted()) handler.serve(1000);
  env.set_ctrl(false, true);
  handler.serve(8000);
  env.ring.service();
  env.bench.monitors.pop_back();

  info("%llu AW and %llu W bursts, W at most %llu bursts ahead of AW",
       static_cast<unsigned long long>(aw_count), static_cast<unsigned long long>(w_count),
       static_cast<unsigned long long>(most_ahead));
  for (uint64_t a : ahead_at_error)
    info("error response with W %llu bursts ahead of AW", static_cast<unsigned long long>(a));
  expect(!ahead_at_error.empty() && *std::max_element(ahead_at_error.begin(),
                                                      ahead_at_error.end()) >= 1,
         "no error response came with a W burst ahead of its AW");
  expect_eq(w_count, aw_count, "W bursts against AW bursts at the end");
  expect_eq(fault.faults.size(), 2, "error responses");
  finish(env, truth);
  expect_eq(env.ring.seen.size(), 15, "reports read");
}

TB_TEST(code_after_commit, 1000000) {
  setup_block(env, 16, 1);

  // Reconfigure a running carrier, then write GOLD_CODE after the commit has taken effect
  std::vector<Lane> lanes = fast_lanes({3});
  lanes[0].cfg.window_offset = 100;
  admit(env, lanes, false);
  start_lanes(env, lanes, 3, 66, 500);
  nd::CarrierConfig next = lanes[0].cfg;
  next.r = 5;
  next.nmd = 2;
  next.window_offset = 300;
  uint64_t mid = 2 * (slot_start(lanes[0].cfg, 1) + 400);
  env.bench.wait_until([&] { return env.bench.axis.streams[3].next >= mid; }, 200000,
                       "slot 1 of carrier 3");
  info("reconfigure carrier 3 to R 5, N_MD 2, WINDOW_OFFSET 300");
  expect_eq(commit_held(env, 3, next), 0, "carrier 3 commit");
  env.drain(3000);
  expect_eq(env.read_carrier(3, reg::kActiveCfg0), next.cfg0(), "ACTIVE_CFG0 after the boundary");

  // Write the code with the stream stopped, so that the restart falls between two beats
  info("write GOLD_CODE");
  env.set_gold_code(0x0b5d);
  expect_eq(env.read_carrier(3, reg::kActiveCfg0), next.cfg0(), "ACTIVE_CFG0 after the code");

  // Stream a preamble of the new code placed by the configuration in force, with no new commit
  const uint64_t base = env.bench.axis.streams[3].tdata.size();
  nd::ChannelConfig ch;
  ch.chip_rate = 5.12e6;
  ch.noise_rms = kNoiseRms;
  ch.gold_code = env.glb.gold_code;
  ch.nw = next.nw();
  ch.seed = 67000;
  nd::Channel channel(ch);
  nd::Terminal t = terminal_at(next, 1, 133, 10, kLevel, -400.0, 5, true);
  channel.add(t);
  t.start_half += static_cast<double>(base);
  env.placed.push_back({3, t});
  env.stream(3, channel.next(2 * (slot_start(next, 8) + 40)), env.bench.now() + 10);
  run_lanes(env, {lanes[0]});
  finish(env, {{3, 10, 1, 133, -400.0, 1}});
  expect_eq(env.ring.seen.size(), 1, "reports read");
  if (!env.ring.seen.empty()) {
    Report d = decode(env.ring.seen[0].words);
    expect_eq(d.pw + d.md, 5, "PW + MD of the report, R of the committed configuration");
  }
}

TB_TEST(code_pending, 1000000) {
  setup_block(env, 16, 1);

  // Commit a new configuration mid-slot and write GOLD_CODE before the slot boundary comes
  std::vector<Lane> lanes = fast_lanes({9});
  lanes[0].cfg.window_offset = 100;
  admit(env, lanes, false);
  start_lanes(env, lanes, 1, 68, 400);
  env.drain(3000);
  nd::CarrierConfig next = lanes[0].cfg;
  next.r = 5;
  next.window_offset = 300;
  info("commit carrier 9 to R 5, WINDOW_OFFSET 300, then write GOLD_CODE while it is pending");
  expect_eq(env.commit(9, next), 0, "carrier 9 commit");
  expect(env.read_carrier(9, reg::kCStatus) & reg::kCStatusPending, "commit not pending");
  env.set_gold_code(0x0b5d);
  bool pending = env.read_carrier(9, reg::kCStatus) & reg::kCStatusPending;
  info("after the code write the commit is %s", pending ? "still pending" : "in force");

  // The model applies the commit at slot 0 of the restarted carrier, 100 chips after the write
  const uint64_t base = env.bench.axis.streams[9].tdata.size();
  nd::ChannelConfig ch;
  ch.chip_rate = 5.12e6;
  ch.noise_rms = kNoiseRms;
  ch.gold_code = env.glb.gold_code;
  ch.nw = next.nw();
  ch.seed = 69000;
  nd::Channel channel(ch);
  const double shift = 2.0 * lanes[0].cfg.window_offset;
  nd::Terminal t = terminal_at(next, 1, 61, 14, kLevel, 700.0, 5, true);
  t.start_half += shift;
  channel.add(t);
  t.start_half += static_cast<double>(base);
  env.placed.push_back({9, t});
  env.stream(9, channel.next(2 * (slot_start(next, 8) + 140)), env.bench.now() + 10);
  run_lanes(env, {lanes[0]});
  expect_eq(env.read_carrier(9, reg::kActiveCfg0), next.cfg0(), "ACTIVE_CFG0 at the end");
  finish(env, {{9, 14, 1, 61, 700.0, 1}});
  expect_eq(env.ring.seen.size(), 1, "reports read");
}

namespace {

// A ring register write must be refused while DMA_ENABLE is set or a burst is in flight (its AW
// or a W beat presented, its response not yet given), and accepted otherwise. The block can take
// a few cycles to see a burst start or a response retire, so a write within kLockSlack cycles of
// such a change may go either way and is only logged.
constexpr uint64_t kLockSlack = 4;

class RingLock {
 public:
  explicit RingLock(Env& env) : env_(env) {
    env_.bench.monitors.push_back([this] { sample(); });
  }

  ~RingLock() { env_.bench.monitors.pop_back(); }

  int refusals = 0;

  // Write a ring register as software must, retrying every gap cycles and reading the ring in
  // between until the block accepts it, and check every answer
  void write(uint16_t addr, uint32_t value, const char* what, uint64_t gap = 200,
             uint64_t limit = 100000) {
    uint32_t before = env_.bench.read(addr);
    uint64_t start = env_.bench.now();
    int refused = 0;
    for (;;) {
      ApbResponse r = env_.bench.access(true, addr, value);
      judge(r, what);
      if (!r.slverr) break;
      ++refused;
      expect_eq(env_.bench.read(addr), before, "ring register after a refused write");
      if (env_.bench.now() - start > limit)
        fatal("%s: still refused after %llu cycles", what, static_cast<unsigned long long>(limit));
      env_.run(gap, gap);
    }
    refusals += refused;
    info("%s: accepted after %d refusals in %llu cycles", what, refused,
         static_cast<unsigned long long>(env_.bench.now() - start));
  }

  // Write a ring register that the block must refuse, and check that it changes nothing
  void refuse(uint16_t addr, uint32_t value, const char* what) {
    uint32_t before = env_.bench.read(addr);
    ApbResponse r = env_.bench.access(true, addr, value);
    expect(r.slverr, "%s: accepted", what);
    if (!r.slverr) return;
    expect_eq(env_.bench.read(addr), before, "ring register after a refused write");
    info("%s: refused", what);
  }

  bool busy() const { return busy_; }

 private:
  void sample() {
    bool now = env_.bench.axi.in_flight() != 0;
    if (now != busy_) changed_at_ = env_.bench.now();
    busy_ = now;
  }

  void judge(const ApbResponse& r, const char* what) {
    if (env_.dma_enable) {
      expect(r.slverr, "%s with DMA_ENABLE set: accepted", what);
      return;
    }
    if (changed_at_ + kLockSlack >= r.setup_cycle) {
      info("%s: %s, %llu cycles after bursts in flight turned %s", what,
           r.slverr ? "refused" : "accepted",
           static_cast<unsigned long long>(r.done_cycle - changed_at_), busy_ ? "on" : "off");
      return;
    }
    if (busy_)
      expect(r.slverr, "%s with %llu bursts in flight: accepted", what,
             static_cast<unsigned long long>(env_.bench.axi.in_flight()));
    else
      expect(!r.slverr, "%s with DMA_ENABLE clear and no burst in flight: refused", what);
  }

  Env& env_;
  bool busy_ = false;
  uint64_t changed_at_ = 0;
};

// Whether a ring slot of the reader's base has a burst waiting for its response
bool unanswered(Env& env, uint32_t slot) {
  std::vector<uint64_t> list = env.bench.axi.unanswered();
  return std::find(list.begin(), list.end(), env.ring.addr(slot)) != list.end();
}

// Check the ring slots that the reports were read from, in order
void expect_slots(Env& env, const std::vector<uint32_t>& slots) {
  if (!expect(env.ring.seen.size() == slots.size(), "%zu reports read, %zu expected",
              env.ring.seen.size(), slots.size()))
    return;
  for (size_t i = 0; i < slots.size(); ++i) expect_eq(env.ring.seen[i].slot, slots[i], "ring slot");
}

// Run and read the ring until a condition holds
template <class Pred>
void serve_until(Env& env, Pred pred, uint64_t limit, const char* what) {
  uint64_t end = env.bench.now() + limit;
  while (!pred()) {
    if (env.bench.now() >= end)
      fatal("%s: not seen within %llu cycles", what, static_cast<unsigned long long>(limit));
    env.run(100, 100);
  }
}

}  // namespace

TB_TEST(ring_enlarge, 1000000) {
  setup_block(env, 4, 1);

  // One report a word period, six in all
  std::vector<Lane> lanes = fast_lanes({2});
  std::vector<Truth> truth;
  for (int k = 0; k < 6; ++k)
    truth.push_back(place(lanes[0], 1 + k, 20 + 30 * k, (5 * k + 1) % 16, k % 2 ? 400.0 : -300.0));
  uint32_t capacity = admit(env, lanes, false);
  info("capacity %u, ring of 4 slots", capacity);
  RingLock lock(env);
  start_lanes(env, lanes, 12, 71);

  // Stop the DMA once the first three reports are read and every burst is answered
  serve_until(env, [&] { return env.ring.rd == 3 && !lock.busy(); }, 900000,
              "three reports read");
  env.set_ctrl(true, false);
  env.ring.service();
  expect_eq(env.bench.read(reg::kRingWr), 3, "RING_WR before the resize");

  // Grow the ring and let the last three reports take slots 3 to 5
  lock.write(reg::kRingSize, 16, "RING_SIZE 16 at RING_WR 3");
  env.ring.service();
  env.ring.adopt(env.ring.base, 16);
  env.set_ctrl(true, true);
  run_lanes(env, lanes);
  finish(env, truth);
  expect_slots(env, {0, 1, 2, 3, 4, 5});
  expect_eq(env.bench.read(reg::kRingWr), 6, "RING_WR at the end");
  expect_eq(env.bench.read(reg::kReportDrops), 0, "REPORT_DROPS");
}

TB_TEST(ring_shrink, 1000000) {
  setup_block(env, 16, 1);

  // One report a word period, nine in all
  std::vector<Lane> lanes = fast_lanes({5});
  std::vector<Truth> truth;
  for (int k = 0; k < 9; ++k)
    truth.push_back(place(lanes[0], 1 + k, 15 + 20 * k, (7 * k + 2) % 16, k % 2 ? -600.0 : 250.0));
  uint32_t capacity = admit(env, lanes, false);
  info("capacity %u, ring of 16 slots", capacity);
  RingLock lock(env);
  start_lanes(env, lanes, 15, 72);

  // Stop the DMA with RING_WR and RING_RD at 3 and nothing in flight
  serve_until(env, [&] { return env.ring.rd == 3 && !lock.busy(); }, 900000,
              "three reports read");
  env.set_ctrl(true, false);
  env.ring.service();
  expect_eq(env.bench.read(reg::kRingWr), 3, "RING_WR before the resize");
  expect_eq(env.bench.read(reg::kRingRd), 3, "RING_RD before the resize");

  // Shrink the ring to four slots; the next reports wrap after slot 3
  lock.write(reg::kRingSize, 4, "RING_SIZE 4 at RING_WR 3");
  env.ring.adopt(env.ring.base, 4);
  env.set_ctrl(true, true);
  run_lanes(env, lanes);
  finish(env, truth);
  expect_slots(env, {0, 1, 2, 3, 0, 1, 2, 3, 0});
  expect_eq(env.bench.read(reg::kRingWr), 1, "RING_WR at the end");
  expect_eq(env.bench.read(reg::kReportDrops), 0, "REPORT_DROPS");
}

TB_TEST(ring_resize_flight, 1000000) {
  setup_block(env, 4, 1);
  env.bench.axi.cfg.latency = 4000;

  // Three reports a word period, a few hundred cycles apart, so that the second group's bursts
  // to slots 3 and 0 wait for their responses together
  std::vector<Lane> lanes = fast_lanes({7});
  std::vector<Truth> truth;
  for (int s = 0; s < 4; ++s) {
    for (int k = 0; k < 3; ++k)
      truth.push_back(place(lanes[0], 1 + s, 12 + 60 * k + 15 * s, (5 * s + 3 * k) % 16,
                            k == 1 ? -450.0 : 350.0));
  }
  uint32_t capacity = admit(env, lanes, false);
  info("capacity %u, ring of 4 slots, responses 4,000 cycles after the data", capacity);
  RingLock lock(env);
  start_lanes(env, lanes, 10, 73);

  // Clear DMA_ENABLE with the writes of slots 3 and 0 unanswered
  serve_until(env, [&] { return unanswered(env, 3) && unanswered(env, 0); }, 900000,
              "bursts to slots 3 and 0 outstanding");
  info("%zu bursts unanswered, RING_WR %u, RING_RD %u", env.bench.axi.unanswered().size(),
       env.bench.read(reg::kRingWr), env.ring.rd);
  env.set_ctrl(true, false);

  // Grow the ring to 11 slots; refused until the responses are in
  lock.write(reg::kRingSize, 11, "RING_SIZE 11 with slots 3 and 0 in flight");
  expect(lock.refusals > 0, "RING_SIZE accepted with slots 3 and 0 in flight");
  env.ring.service();
  uint32_t wr = env.bench.read(reg::kRingWr);
  info("resized at RING_WR %u", wr);
  env.ring.adopt(env.ring.base, 11);
  env.set_ctrl(true, true);
  run_lanes(env, lanes);
  finish(env, truth);
  expect_slots(env, {0, 1, 2, 3, 0, 1, 2, 3, 4, 5, 6, 7});
  expect_eq(env.bench.read(reg::kReportDrops), 0, "REPORT_DROPS");
}

TB_TEST(ring_move_flight, 1500000) {
  setup_block(env, 16, 1);
  env.bench.axi.cfg.latency = 1500;
  env.bench.axi.cfg.latency_max = 3000;

  // Four reports a word period
  std::vector<Lane> lanes = fast_lanes({9});
  std::vector<Truth> truth;
  for (int s = 0; s < 5; ++s) {
    for (int k = 0; k < 4; ++k)
      truth.push_back(place(lanes[0], 1 + s, 8 + 45 * k + 9 * s, (3 * s + 5 * k) % 16,
                            k % 2 ? 500.0 : -200.0));
  }
  uint32_t capacity = admit(env, lanes, false);
  info("capacity %u, ring of 16 slots, responses 1,500 to 3,000 cycles after the data",
       capacity);
  RingLock lock(env);
  start_lanes(env, lanes, 11, 74);

  // Move the ring twice with two or more bursts unanswered, the first time low word first
  const uint64_t bases[] = {0x0000004500001000ull, 0x0000004500023000ull, 0x0000003100007c00ull};
  for (int move = 0; move < 2; ++move) {
    size_t before = env.ring.seen.size();
    serve_until(env,
                [&] {
                  return env.ring.seen.size() >= before + 2 &&
                         env.bench.axi.unanswered().size() >= 2;
                },
                900000, "two bursts unanswered");
    uint64_t next = bases[move + 1];
    info("move %d to 0x%010llx with %zu bursts unanswered, RING_WR %u", move,
         static_cast<unsigned long long>(next), env.bench.axi.unanswered().size(),
         env.bench.read(reg::kRingWr));
    env.set_ctrl(true, false);
    uint16_t first = move == 0 ? reg::kRingBaseLo : reg::kRingBaseHi;
    uint16_t second = move == 0 ? reg::kRingBaseHi : reg::kRingBaseLo;
    uint32_t low = static_cast<uint32_t>(next);
    uint32_t high = static_cast<uint32_t>(next >> 32);
    uint32_t first_value = move == 0 ? low : high;
    uint32_t second_value = move == 0 ? high : low;
    int refused = lock.refusals;
    lock.write(first, first_value, move == 0 ? "RING_BASE_LO in flight" : "RING_BASE_HI in flight");
    expect(lock.refusals > refused, "ring base accepted with bursts in flight");

    // Read the old ring up to RING_WR, which no response can move now, then take the new one
    env.ring.service();
    lock.write(second, second_value, move == 0 ? "RING_BASE_HI" : "RING_BASE_LO");
    env.ring.adopt(next, 16);
    info("ring moved at RING_WR %u", env.bench.read(reg::kRingWr));
    env.set_ctrl(true, true);
  }
  run_lanes(env, lanes);
  finish(env, truth);
  std::vector<uint32_t> slots;
  for (uint32_t slot = 0; slots.size() < 20; ++slot) slots.push_back(slot % 16);
  expect_slots(env, slots);
  expect_eq(env.bench.read(reg::kReportDrops), 0, "REPORT_DROPS");
  for (const AxiBurst& b : env.bench.axi.bursts) {
    bool known = false;
    for (uint64_t base : bases)
      known = known || (b.addr >= base && b.addr < base + 16 * kReportBytes);
    expect(known, "write at 0x%llx outside every ring", static_cast<unsigned long long>(b.addr));
  }
}

TB_TEST(ring_move_halted, 1500000) {
  setup_block(env, 16, 1);
  env.bench.axi.cfg.latency = 1500;

  // Four reports a word period. The write of slot 4 fails, and the response to slot 5 comes
  // 3,000 cycles later, so that bursts are still outstanding in the halt.
  env.bench.axi.error_ordinals.insert(4);
  env.bench.axi.extra_latency[5] = 3000;
  std::vector<Lane> lanes = fast_lanes({13});
  std::vector<Truth> truth;
  for (int s = 0; s < 3; ++s) {
    for (int k = 0; k < 4; ++k)
      truth.push_back(place(lanes[0], 1 + s, 14 + 45 * k + 12 * s, (7 * s + 5 * k) % 16,
                            k % 2 ? -350.0 : 150.0));
  }
  uint32_t capacity = admit(env, lanes, false);
  info("capacity %u, ring of 16 slots, SLVERR to the write of slot 4", capacity);
  RingLock lock(env);
  start_lanes(env, lanes, 9, 75);

  // The ring stays put while DMA_ENABLE is set, nothing in flight or not
  serve_until(env, [&] { return env.ring.seen.size() >= 4 && !lock.busy(); }, 900000,
              "first four reports");
  lock.refuse(reg::kRingBaseLo, 0x00002000, "RING_BASE_LO with DMA_ENABLE set");
  lock.refuse(reg::kRingBaseHi, 0x12, "RING_BASE_HI with DMA_ENABLE set");
  lock.refuse(reg::kRingSize, 32, "RING_SIZE with DMA_ENABLE set");

  // Wait for the halt, then try a move with DMA_ENABLE still set
  serve_until(env, [&] { return (env.bench.read(reg::kError) & reg::kErrorAxi) != 0; }, 400000,
              "ERROR.AXI");
  uint32_t wr = env.bench.read(reg::kRingWr);
  info("ERROR.AXI set, RING_WR %u, %zu bursts unanswered", wr,
       env.bench.axi.unanswered().size());
  expect_eq(wr, 4, "RING_WR at the failed report");
  expect(env.bench.read(reg::kStatus) & reg::kStatusDmaHalted, "STATUS.DMA_HALTED clear");
  expect(lock.busy(), "no burst outstanding after the error response");
  lock.refuse(reg::kRingBaseLo, 0x00002000, "RING_BASE_LO halted, DMA_ENABLE set");
  lock.refuse(reg::kRingSize, 8, "RING_SIZE halted, DMA_ENABLE set");

  // Clear DMA_ENABLE, then move and shrink the ring once every response is collected
  const uint64_t next = 0x0000002200002000ull;
  env.set_ctrl(true, false);
  lock.write(reg::kRingBaseLo, static_cast<uint32_t>(next), "RING_BASE_LO halted");
  expect(lock.refusals > 0, "ring base accepted with bursts outstanding in the halt");
  expect_eq(env.bench.read(reg::kRingWr), wr, "RING_WR once the responses are collected");
  for (uint32_t slot = 5; slot < 8; ++slot)
    expect(env.bench.axi.okay_cycle(env.ring.addr(slot)) != 0,
           "slot %u after the failed one not written in the old ring", slot);
  env.ring.service();
  lock.write(reg::kRingBaseHi, static_cast<uint32_t>(next >> 32), "RING_BASE_HI halted");
  lock.write(reg::kRingSize, 8, "RING_SIZE 8 halted");
  env.ring.adopt(next, 8);
  expect(env.bench.read(reg::kError) & reg::kErrorAxi, "ERROR.AXI lost across the move");

  // Clear the error and let the DMA issue again from slot 4 of the new ring
  env.bench.write(reg::kError, reg::kErrorAxi);
  env.set_ctrl(true, true);
  info("ERROR.AXI cleared and DMA_ENABLE set");
  run_lanes(env, lanes);
  finish(env, truth);
  expect_slots(env, {0, 1, 2, 3, 4, 5, 6, 7, 0, 1, 2, 3});
  for (size_t i = 4; i < env.ring.seen.size() && i < 8; ++i)
    expect(env.ring.seen[i].bresp_cycle > env.bench.axi.bursts[7].b_cycle,
           "report in slot %u of the new ring not rewritten after the move",
           env.ring.seen[i].slot);
  expect_eq(env.bench.read(reg::kReportDrops), 0, "REPORT_DROPS");
  expect_eq(env.bench.read(reg::kError), 0, "ERROR at the end");
}
