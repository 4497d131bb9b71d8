// AXI4-Stream sample driver and frame ticks

#ifndef TB_AXIS_H
#define TB_AXIS_H

#include <cstdint>
#include <functional>
#include <random>
#include <vector>

#include "tb_check.h"
#include "tb_clock.h"

namespace tb {

constexpr int kCarriers = 16;

// Cycles per chip at 425 MHz is 10625 / (32 << rate)
constexpr uint64_t kChipNum425 = 10625;
constexpr uint64_t kChipDen425 = 32;

inline uint32_t pack_tdata(int i, int q) {
  return (static_cast<uint32_t>(i) & 0xfffu) | ((static_cast<uint32_t>(q) & 0xfffu) << 16);
}

template <class Dut>
class AxisDriver {
 public:
  struct Stream {
    std::vector<uint32_t> tdata;
    std::vector<uint64_t> taken;
    size_t next = 0;
    uint64_t start = 0;
    uint64_t num = 0;  // cycles per beat is num / den, zero sends back to back
    uint64_t den = 1;
    size_t base = 0;  // first beat of the current pacing

    uint64_t due(size_t i) const { return num == 0 ? start : start + (i - base) * num / den; }
    bool pending() const { return next < tdata.size(); }
  };

  AxisDriver(Dut* dut, const Clock* clock, uint64_t seed) : dut_(dut), clock_(clock), rng_(seed) {}

  Stream streams[kCarriers];
  uint64_t beats_taken[kCarriers] = {};
  uint64_t ticks = 0;
  bool garble = true;
  bool hold = false;  // offer no new beat, as a source may

  std::function<void(int carrier, uint32_t tdata, uint64_t cycle)> on_beat;
  std::function<void(uint64_t cycle)> on_tick;

  // Queue beats of one carrier
  void append(int carrier, const std::vector<uint32_t>& beats) {
    Stream& s = streams[carrier];
    s.tdata.insert(s.tdata.end(), beats.begin(), beats.end());
  }

  // Pace a carrier from a start cycle, chip_num / chip_den cycles per chip
  void pace(int carrier, uint64_t start, uint64_t chip_num, uint64_t chip_den) {
    Stream& s = streams[carrier];
    s.start = start;
    s.num = chip_num;
    s.den = 2 * chip_den;
    s.base = s.next;
  }

  // Pace a carrier at its chip rate with a 425 MHz clock
  void pace_real(int carrier, uint64_t start, int rate) {
    pace(carrier, start, kChipNum425, kChipDen425 << rate);
  }

  // Send the queued beats of a carrier back to back from a start cycle
  void burst(int carrier, uint64_t start) { pace(carrier, start, 0, 1); }

  // Drop whatever a carrier still has queued
  void stop(int carrier) {
    Stream& s = streams[carrier];
    s.tdata.resize(s.next + (holding_ && carrier_ == carrier ? 1 : 0));
  }

  uint64_t total_taken() const {
    uint64_t total = 0;
    for (uint64_t n : beats_taken) total += n;
    return total;
  }

  // Pulse the frame tick some cycles after a carrier's beat is taken
  void tick_after(int carrier, size_t beat_index, uint64_t delay) {
    tick_carrier_ = carrier;
    tick_beat_ = beat_index;
    tick_delay_ = delay;
    tick_armed_ = true;
  }

  void tick_at(uint64_t cycle) { tick_cycle_ = cycle; }

  bool idle() const {
    for (const Stream& s : streams)
      if (s.pending()) return false;
    return !holding_;
  }

  // Drive this cycle's beat
  void drive() {
    bool tick = clock_->cycle == tick_cycle_;
    dut_->i_frame_tick = tick;
    if (!holding_ && !tick && !hold) pick();
    if (holding_) {
      uint32_t data = streams[carrier_].tdata[streams[carrier_].next];
      if (garble) data |= noise_bits_;
      dut_->i_s_axis_tvalid = 1;
      dut_->i_s_axis_tdata = data;
      dut_->i_s_axis_tuser = static_cast<uint8_t>(carrier_);
    } else {
      dut_->i_s_axis_tvalid = 0;
      dut_->i_s_axis_tdata = static_cast<uint32_t>(rng_());
      dut_->i_s_axis_tuser = static_cast<uint8_t>(rng_() & 0xf);
    }
  }

  // Record what the coming edge takes
  void sample() {
    if (clock_->in_reset) {
      if (clock_->powered)
        expect(dut_->o_s_axis_tready == 0, "s_axis_tready high at an edge in reset");
      if (dut_->i_frame_tick) tick_cycle_ = ~0ull;
      return;
    }

    // The first cycle after reset is checked by the reset test alone
    if (clock_->since_reset > 0)
      expect(dut_->o_s_axis_tready == 1, "s_axis_tready low outside reset");
    if (dut_->i_frame_tick) {
      ++ticks;
      if (on_tick) on_tick(clock_->cycle);
    }
    if (holding_ && dut_->o_s_axis_tready) {
      Stream& s = streams[carrier_];
      uint32_t data = s.tdata[s.next];
      s.taken.push_back(clock_->cycle);
      ++s.next;
      ++beats_taken[carrier_];
      holding_ = false;
      if (tick_armed_ && carrier_ == tick_carrier_ && s.next == tick_beat_ + 1) {
        tick_cycle_ = clock_->cycle + tick_delay_;
        tick_armed_ = false;
      }
      if (on_beat) on_beat(carrier_, data, clock_->cycle);
    }
  }

 private:
  void pick() {
    uint64_t best_due = ~0ull;
    int best = -1;
    for (int k = 0; k < kCarriers; ++k) {
      int c = (rotate_ + k) % kCarriers;
      const Stream& s = streams[c];
      if (!s.pending()) continue;
      uint64_t due = s.due(s.next);
      if (due <= clock_->cycle && due < best_due) {
        best_due = due;
        best = c;
      }
    }
    if (best < 0) return;
    rotate_ = (best + 1) % kCarriers;
    carrier_ = best;
    holding_ = true;
    noise_bits_ = static_cast<uint32_t>(rng_()) & 0xf000f000u;
  }

  Dut* dut_;
  const Clock* clock_;
  std::mt19937_64 rng_;
  bool holding_ = false;
  int carrier_ = 0;
  int rotate_ = 0;
  uint32_t noise_bits_ = 0;
  bool tick_armed_ = false;
  int tick_carrier_ = 0;
  size_t tick_beat_ = 0;
  uint64_t tick_delay_ = 0;
  uint64_t tick_cycle_ = ~0ull;
};

}  // namespace tb

#endif
