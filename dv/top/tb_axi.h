// AXI4 slave memory for the report ring

#ifndef TB_AXI_H
#define TB_AXI_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <vector>

#include "tb_check.h"
#include "tb_clock.h"

namespace tb {

constexpr int kReportBytes = 32;
constexpr uint8_t kPoison = 0xa5;
constexpr int kMaxOutstanding = 16;

using Slot = std::array<uint8_t, kReportBytes>;

struct AxiBurst {
  uint64_t ordinal = 0;  // order of AW acceptance
  uint64_t addr = 0;
  Slot data{};
  uint64_t aw_cycle = 0;
  uint64_t w_cycle = 0;
  uint64_t b_cycle = 0;
  uint8_t resp = 0;
};

struct AxiConfig {
  uint32_t latency = 425;    // last of AW and W to BVALID, in cycles
  uint32_t latency_max = 0;  // above latency, each burst draws its latency up to this
  uint32_t aw_ready_pct = 100;
  uint32_t w_ready_pct = 100;
  uint32_t b_gap_pct = 0;    // chance of a cycle without BVALID when one is due
  uint8_t error_resp = 2;    // SLVERR
};

template <class Dut>
class AxiSlave {
 public:
  AxiSlave(Dut* dut, const Clock* clock, uint64_t seed) : dut_(dut), clock_(clock), rng_(seed) {}

  AxiConfig cfg;
  std::set<uint64_t> error_ordinals;  // bursts answered with cfg.error_resp
  std::map<uint64_t, uint32_t> extra_latency;  // cycles added to the latency of chosen bursts
  std::vector<AxiBurst> bursts;       // every burst that got its response
  std::function<void(const AxiBurst&)> on_response;
  uint64_t max_outstanding_seen = 0;

  // Ring window that every write must hit
  void set_ring(uint64_t base, uint32_t size) {
    ring_base_ = base;
    ring_size_ = size;
  }

  // Fill a slot with the poison pattern, as software does after reading it
  void poison(uint64_t addr) { memory_[addr].fill(kPoison); }

  Slot read_slot(uint64_t addr) const {
    auto it = memory_.find(addr);
    if (it != memory_.end()) return it->second;
    Slot slot;
    slot.fill(kPoison);
    return slot;
  }

  // Cycle of the last OKAY response for a slot
  uint64_t okay_cycle(uint64_t addr) const {
    auto it = okay_cycle_.find(addr);
    return it == okay_cycle_.end() ? 0 : it->second;
  }

  uint64_t outstanding() const { return aw_accepted_ - b_done_; }

  // Bursts started on AW or W (first AWVALID or first WVALID of the burst) and not yet answered
  uint64_t in_flight() const { return std::max(aw_presented_, w_presented_) - b_done_; }

  // Addresses of the bursts whose AW was taken and whose response has not been given, in order
  std::vector<uint64_t> unanswered() const {
    std::vector<uint64_t> list;
    for (const Pending& p : responses_) list.push_back(p.burst.addr);
    for (const AddrEntry& a : aw_queue_) list.push_back(a.addr);
    return list;
  }

  void drive() {
    if (clock_->in_reset) {
      dut_->i_m_axi_awready = 0;
      dut_->i_m_axi_wready = 0;
      dut_->i_m_axi_bvalid = 0;
      dut_->i_m_axi_bid = 0;
      dut_->i_m_axi_bresp = 0;
      return;
    }
    dut_->i_m_axi_awready = (rng_() % 100) < cfg.aw_ready_pct;
    dut_->i_m_axi_wready = (rng_() % 100) < cfg.w_ready_pct;
    if (!b_holding_ && !responses_.empty() && responses_.front().due <= clock_->cycle &&
        (rng_() % 100) >= cfg.b_gap_pct)
      b_holding_ = true;
    dut_->i_m_axi_bvalid = b_holding_;
    dut_->i_m_axi_bid = b_holding_ ? 0 : static_cast<uint8_t>(rng_() & 0xf);
    dut_->i_m_axi_bresp =
        b_holding_ ? responses_.front().burst.resp : static_cast<uint8_t>(rng_() & 3);
  }

  void sample() {
    if (clock_->in_reset) {
      if (clock_->powered) {
        expect(dut_->o_m_axi_awvalid == 0, "awvalid high at an edge in reset");
        expect(dut_->o_m_axi_wvalid == 0, "wvalid high at an edge in reset");
        expect(dut_->o_m_axi_bready == 0, "bready high at an edge in reset");
      }
      clear();
      return;
    }
    if (clock_->since_reset > 0) expect(dut_->o_m_axi_bready == 1, "bready low outside reset");
    sample_aw();
    sample_w();
    pair();
    sample_b();
  }

 private:
  struct AwBeat {
    uint64_t addr;
    uint8_t id, len, size, burst, cache, prot, lock;
    bool operator!=(const AwBeat& o) const {
      return addr != o.addr || id != o.id || len != o.len || size != o.size || burst != o.burst ||
             cache != o.cache || prot != o.prot || lock != o.lock;
    }
  };

  struct WBeat {
    std::array<uint32_t, 4> data;
    uint32_t strb;
    uint8_t last;
    bool operator!=(const WBeat& o) const {
      return data != o.data || strb != o.strb || last != o.last;
    }
  };

  struct Pending {
    AxiBurst burst;
    uint64_t due;
  };

  void clear() {
    aw_queue_.clear();
    w_queue_.clear();
    responses_.clear();
    w_beats_ = 0;
    b_holding_ = false;
    aw_wait_ = false;
    w_wait_ = false;
    aw_accepted_ = 0;
    aw_presented_ = 0;
    w_presented_ = 0;
    b_done_ = 0;
  }

  void sample_aw() {
    bool valid = dut_->o_m_axi_awvalid;
    AwBeat beat{dut_->o_m_axi_awaddr,  dut_->o_m_axi_awid,    dut_->o_m_axi_awlen,
                dut_->o_m_axi_awsize,  dut_->o_m_axi_awburst, dut_->o_m_axi_awcache,
                dut_->o_m_axi_awprot,  dut_->o_m_axi_awlock};
    if (aw_wait_) {
      expect(valid, "awvalid dropped before awready");
      if (valid && beat != aw_held_) error("aw payload changed while awvalid waited for awready");
    }
    if (!valid) {
      aw_wait_ = false;
      return;
    }
    if (!aw_wait_) {
      check_aw(beat);
      ++aw_presented_;
    }
    if (dut_->i_m_axi_awready) {
      aw_queue_.push_back({beat.addr, clock_->cycle});
      ++aw_accepted_;
      max_outstanding_seen = std::max<uint64_t>(max_outstanding_seen, outstanding());
      expect(outstanding() <= kMaxOutstanding, "more than %d bursts outstanding", kMaxOutstanding);
      aw_wait_ = false;
    } else {
      aw_wait_ = true;
      aw_held_ = beat;
    }
  }

  void check_aw(const AwBeat& beat) {
    expect_eq(beat.id, 0, "awid");
    expect_eq(beat.len, 1, "awlen");
    expect_eq(beat.size, 4, "awsize");
    expect_eq(beat.burst, 1, "awburst");
    expect_eq(beat.cache, 2, "awcache");
    expect_eq(beat.prot, 0, "awprot");
    expect_eq(beat.lock, 0, "awlock");
    expect(beat.addr % kReportBytes == 0, "awaddr 0x%llx not 32-byte aligned",
           static_cast<unsigned long long>(beat.addr));
    if (ring_size_ != 0)
      expect(beat.addr >= ring_base_ &&
                 beat.addr < ring_base_ + uint64_t{kReportBytes} * ring_size_,
             "awaddr 0x%llx outside the ring", static_cast<unsigned long long>(beat.addr));
  }

  void sample_w() {
    bool valid = dut_->o_m_axi_wvalid;
    WBeat beat;
    for (int i = 0; i < 4; ++i) beat.data[i] = dut_->o_m_axi_wdata[i];
    beat.strb = dut_->o_m_axi_wstrb;
    beat.last = dut_->o_m_axi_wlast;
    if (w_wait_) {
      expect(valid, "wvalid dropped before wready");
      if (valid && beat != w_held_) error("w payload changed while wvalid waited for wready");
    }
    if (!valid) {
      w_wait_ = false;
      return;
    }
    if (!w_wait_ && w_beats_ == 0) ++w_presented_;
    if (!dut_->i_m_axi_wready) {
      w_wait_ = true;
      w_held_ = beat;
      return;
    }
    w_wait_ = false;
    expect_eq(beat.strb, 0xffff, "wstrb");
    expect_eq(beat.last, w_beats_ == 1, "wlast");
    std::memcpy(w_data_.data() + 16 * w_beats_, beat.data.data(), 16);
    if (++w_beats_ == 2) {
      w_queue_.push_back({w_data_, clock_->cycle});
      w_beats_ = 0;
    }
  }

  // Join each AW with its W burst in order
  void pair() {
    while (!aw_queue_.empty() && !w_queue_.empty()) {
      Pending p;
      p.burst.ordinal = ordinal_++;
      p.burst.addr = aw_queue_.front().addr;
      p.burst.aw_cycle = aw_queue_.front().cycle;
      p.burst.data = w_queue_.front().data;
      p.burst.w_cycle = w_queue_.front().cycle;
      p.burst.resp = error_ordinals.count(p.burst.ordinal) ? cfg.error_resp : 0;
      uint64_t done = std::max(p.burst.aw_cycle, p.burst.w_cycle);
      uint64_t latency = cfg.latency;
      if (cfg.latency_max > cfg.latency) latency += rng_() % (cfg.latency_max - cfg.latency + 1);
      auto extra = extra_latency.find(p.burst.ordinal);
      if (extra != extra_latency.end()) latency += extra->second;
      p.due = std::max(done + latency, last_due_);
      last_due_ = p.due;
      responses_.push_back(p);
      aw_queue_.pop_front();
      w_queue_.pop_front();
    }
    expect(w_queue_.size() <= kMaxOutstanding, "more than %d W bursts ahead of their AW",
           kMaxOutstanding);
  }

  void sample_b() {
    if (!b_holding_ || !dut_->o_m_axi_bready) return;
    Pending p = responses_.front();
    responses_.pop_front();
    b_holding_ = false;
    ++b_done_;
    p.burst.b_cycle = clock_->cycle;
    if (p.burst.resp == 0) {
      memory_[p.burst.addr] = p.burst.data;
      okay_cycle_[p.burst.addr] = clock_->cycle;
    }
    bursts.push_back(p.burst);
    if (on_response) on_response(p.burst);
  }

  struct AddrEntry {
    uint64_t addr;
    uint64_t cycle;
  };
  struct DataEntry {
    Slot data;
    uint64_t cycle;
  };

  Dut* dut_;
  const Clock* clock_;
  std::mt19937_64 rng_;
  uint64_t ring_base_ = 0;
  uint32_t ring_size_ = 0;
  std::map<uint64_t, Slot> memory_;
  std::map<uint64_t, uint64_t> okay_cycle_;
  std::deque<AddrEntry> aw_queue_;
  std::deque<DataEntry> w_queue_;
  std::deque<Pending> responses_;
  Slot w_data_{};
  int w_beats_ = 0;
  bool b_holding_ = false;
  bool aw_wait_ = false;
  bool w_wait_ = false;
  AwBeat aw_held_{};
  WBeat w_held_{};
  uint64_t aw_accepted_ = 0;
  uint64_t aw_presented_ = 0;
  uint64_t w_presented_ = 0;
  uint64_t b_done_ = 0;
  uint64_t ordinal_ = 0;
  uint64_t last_due_ = 0;
};

}  // namespace tb

#endif
