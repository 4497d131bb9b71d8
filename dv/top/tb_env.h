// Top-level test environment

#ifndef TB_ENV_H
#define TB_ENV_H

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vnd_rach_top.h"
#include "nd_channel.h"
#include "nd_model.h"
#include "tb_bench.h"
#include "tb_check.h"
#include "tb_host.h"
#include "tb_levels.h"
#include "tb_regs.h"
#include "verilated.h"

namespace tb {

using Dut = Vnd_rach_top;

constexpr uint32_t kTableBuildCycles = 3968;
constexpr uint32_t kCapacityReal = 332;

// A terminal as placed in a carrier's sample stream, start_half counting its beats
struct Placed {
  int carrier = 0;
  nd::Terminal terminal;
};

// Configuration of a carrier between two restarts, in stream beats
struct Epoch {
  uint64_t begin = 0;
  uint64_t end = ~0ull;
  nd::CarrierConfig cfg;
  bool running = false;
};

class Env {
 public:
  explicit Env(uint64_t seed);
  ~Env();

  std::unique_ptr<Dut> dut;
  Bench<Dut> bench;
  RingReader<Dut> ring;
  uint64_t seed;
  nd::Model model;
  nd::GlobalConfig glb;
  nd::CarrierConfig cfg[kCarriers];
  uint32_t capacity = kCapacityReal;
  uint16_t nearfar[kCarriers] = {};  // CFG3 NEARFAR that each carrier's next commit writes
  bool ctrl_enable = false;
  bool dma_enable = false;

  // Pair mode: the model takes every commit, CTRL and GOLD_CODE write at the edge that completes
  // it, ahead of a beat at that edge, and the counters include the pair registers
  bool pairs = false;

  std::vector<Placed> placed;
  uint64_t beat_base[kCarriers] = {};  // stream beats taken before the model was last reset
  uint32_t last_report_drops = 0;

  // Reset, then wait for the segment-start table
  void power_on();

  // Start the model and the placed terminals afresh after a block reset
  void reset_model();

  // Every placed terminal is reported at most once, and every expected one exactly once
  void check_once();

  // Global registers, model updated when the write completes
  void set_ctrl(bool enable, bool dma);
  void set_gold_code(uint16_t code);
  void set_capacity(uint32_t value);
  void set_search(uint8_t exclusion, uint8_t sidelobe, int noise_shift, uint32_t floor);

  // Enter pair mode and check VERSION of the block that pairs carriers
  void use_pairs();

  // Run an action at the edge that completes the next write to an address
  void at_write(uint16_t addr, std::function<void()> action) {
    edge_addr_ = addr;
    edge_action_ = std::move(action);
  }

  // Commit that the model decided at the COMMIT edge; false when the model refused it
  bool model_admitted = true;

  // Cycle of the latest edge at which a write ran its model action
  uint64_t edge_cycle = 0;

  // Carrier commit with the carrier's NEARFAR; returns the ERROR bits it raised
  uint32_t commit(int carrier, const nd::CarrierConfig& config);
  uint32_t commit(int carrier, const nd::CarrierConfig& config, uint16_t nearfar_value) {
    nearfar[carrier] = nearfar_value;
    return commit(carrier, config);
  }

  // Write a commit's CFG0 to CFG3 and clear ERROR, then write COMMIT alone, so that a test can
  // place the COMMIT edge
  void stage_commit(int carrier, const nd::CarrierConfig& config);
  uint32_t commit_staged(int carrier, const nd::CarrierConfig& config);

  // CFG3 as a commit of a carrier writes it
  uint32_t cfg3_value(int carrier, const nd::CarrierConfig& config) const;

  // Cycles per chip of a carrier, as the block counts them
  uint64_t chip_num() const { return capacity; }
  uint64_t chip_den(int carrier) const { return uint64_t{1} << cfg[carrier].rate; }

  // Queue samples of a carrier at its chip rate from a start cycle
  void stream(int carrier, const std::vector<nd::Iq>& samples, uint64_t start);

  // Cycle at which a carrier's beat was taken
  uint64_t beat_cycle(int carrier, size_t index) const;

  // Run until every queued beat is in, serving the ring every so often
  void drain(uint64_t serve_every);

  // Run a number of cycles, serving the ring
  void run(uint64_t cycles, uint64_t serve_every);

  // Stream beats of a carrier taken at or before a cycle
  uint64_t beats_by(int carrier, uint64_t cycle) const;

  // Restarts of a carrier that the model saw
  std::vector<Epoch> epochs(int carrier) const;

  // Half-chip in the stream named by a report's slot and pos in a restart, negative when the
  // hypothesis lies past 191 (with frame ticks the slot starts are not known)
  double report_half(const SeenReport& s, const Epoch& epoch) const;

  // Restart a report's context ran in: the latest in which its slot and pos name a hypothesis
  // of the window and its final word ended before the report was written; -1 for none
  int report_epoch(const SeenReport& s) const;

  // Model race flags of every record of a carrier
  uint32_t carrier_race(int carrier) const;

  // Compare the reports seen with the model's; returns the reports the model did not predict
  int compare_reports();

  // Check counters against the reports seen and the model
  bool check_counters();

  // Check PAIR_ORDERk, ERROR.PAIR_ORDER and every ACTIVE_CFG0 against the model
  bool check_pair_registers();

  uint32_t read_carrier(int carrier, uint16_t offset) {
    return bench.read(reg::carrier(carrier, offset));
  }

 private:
  uint16_t edge_addr_ = 0;
  std::function<void()> edge_action_;
};

// Samples of the carrier as 12-bit beats
std::vector<uint32_t> to_tdata(const std::vector<nd::Iq>& samples);

}  // namespace tb

#endif
