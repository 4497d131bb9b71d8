// AXI4-Stream sample driver and frame ticks

#ifndef TB_AXIS_H
#define TB_AXIS_H

#include <cstdint>
#include <functional>
#include <random>
#include <set>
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
    std::set<size_t> lose;    // beats the source never sends
    std::set<size_t> repeat;  // beats the source sends twice

    uint64_t due(size_t i) const { return num == 0 ? start : start + (i - base) * num / den; }
    bool pending() const { return next < tdata.size(); }
  };

  AxisDriver(Dut* dut, const Clock* clock, uint64_t seed) : dut_(dut), clock_(clock), rng_(seed) {}

  // Order of a pair's beats. The stream index names the sample instant on both branches, and the
  // secondary's beat of an instant follows the primary's. A swap lets the primary's beat of the
  // next instant go ahead of the secondary's beat of instant swap_at.
  struct PairOrder {
    bool on = false;
    size_t swap_at = ~size_t{0};
  };

  Stream streams[kCarriers];
  PairOrder pairs[kCarriers / 2];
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

  // Keep the beats of carriers 2k and 2k+1 in pair order, or release them
  void order_pair(int pair, bool on) { pairs[pair].on = on; }

  // Break the order once: a lost beat, a repeated beat, or the primary's beat of instant n + 1
  // ahead of the secondary's beat of instant n
  void lose(int carrier, size_t index) { streams[carrier].lose.insert(index); }
  void repeat(int carrier, size_t index) { streams[carrier].repeat.insert(index); }
  void swap_after(int pair, size_t instant) { pairs[pair].swap_at = instant; }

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
      if (s.repeat.erase(s.next) == 0) ++s.next;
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
  // Whether the pair order lets a carrier's next beat go
  bool in_order(int c) const {
    const PairOrder& order = pairs[c / 2];
    if (!order.on) return true;
    const Stream& primary = streams[c & ~1];
    const Stream& secondary = streams[c | 1];
    if (c & 1) {
      if (order.swap_at == secondary.next && primary.next < secondary.next + 2 && primary.pending())
        return false;
      return secondary.next < primary.next || !primary.pending();
    }
    size_t lead = order.swap_at + 1 == primary.next ? 1 : 0;
    return primary.next <= secondary.next + lead || !secondary.pending();
  }

  void pick() {
    uint64_t best_due = ~0ull;
    int best = -1;
    for (int k = 0; k < kCarriers; ++k) {
      int c = (rotate_ + k) % kCarriers;
      Stream& s = streams[c];
      while (s.pending() && !s.lose.empty() && s.lose.erase(s.next)) ++s.next;
      if (!s.pending() || !in_order(c)) continue;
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
