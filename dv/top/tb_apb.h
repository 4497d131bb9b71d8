// APB4 register driver

#ifndef TB_APB_H
#define TB_APB_H

#include <cstdint>
#include <deque>
#include <random>

#include "tb_check.h"
#include "tb_clock.h"

namespace tb {

struct ApbRequest {
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xf;
};

struct ApbResponse {
  uint32_t rdata = 0;
  bool slverr = false;
  uint32_t waits = 0;  // access cycles with PREADY low
  uint64_t setup_cycle = 0;
  uint64_t done_cycle = 0;
  bool aborted = false;
};

template <class Dut>
class ApbDriver {
 public:
  ApbDriver(Dut* dut, const Clock* clock, uint64_t seed) : dut_(dut), clock_(clock), rng_(seed) {}

  uint32_t wait_limit = 200;
  uint64_t transfers = 0;
  uint64_t errors = 0;
  ApbResponse last;

  void start(const ApbRequest& request) { queue_.push_back(request); }
  bool busy() const { return phase_ != kIdle || !queue_.empty(); }

  // The transfer that the coming edge completes, valid once the inputs have settled
  bool completes() const {
    return !clock_->in_reset && phase_ == kAccess && dut_->o_apb_pready;
  }
  const ApbRequest& current() const { return current_; }

  // Drop a transfer cut by reset, as the bus does
  void abort() {
    if (phase_ != kIdle) {
      last = ApbResponse();
      last.aborted = true;
      phase_ = kIdle;
    }
  }

  void drive() {
    if (phase_ == kIdle && !queue_.empty()) {
      current_ = queue_.front();
      queue_.pop_front();
      phase_ = kSetup;
      response_ = ApbResponse();
      response_.setup_cycle = clock_->cycle;
      prot_ = static_cast<uint8_t>(rng_() & 7);
      if (!current_.write) current_.wdata = static_cast<uint32_t>(rng_());
    }
    switch (phase_) {
      case kIdle:
        dut_->i_apb_psel = 0;
        dut_->i_apb_penable = 0;
        dut_->i_apb_pwrite = rng_() & 1;
        dut_->i_apb_paddr = static_cast<uint16_t>(rng_() & 0xfff);
        dut_->i_apb_pwdata = static_cast<uint32_t>(rng_());
        dut_->i_apb_pstrb = static_cast<uint8_t>(rng_() & 0xf);
        dut_->i_apb_pprot = static_cast<uint8_t>(rng_() & 7);
        break;
      case kSetup:
      case kAccess:
        dut_->i_apb_psel = 1;
        dut_->i_apb_penable = phase_ == kAccess;
        dut_->i_apb_pwrite = current_.write;
        dut_->i_apb_paddr = current_.addr;
        dut_->i_apb_pwdata = current_.wdata;
        dut_->i_apb_pstrb = current_.write ? current_.strb : 0;
        dut_->i_apb_pprot = prot_;
        break;
    }
  }

  void sample() {
    if (clock_->in_reset) {
      if (clock_->powered) expect(dut_->o_apb_pready == 0, "apb pready high at an edge in reset");
      return;
    }
    if (phase_ == kSetup) {
      phase_ = kAccess;
      return;
    }
    if (phase_ != kAccess) return;
    if (!dut_->o_apb_pready) {
      if (++response_.waits > wait_limit)
        fatal("apb %s 0x%03x: no PREADY after %u wait states", current_.write ? "write" : "read",
              current_.addr, wait_limit);
      return;
    }
    response_.rdata = dut_->o_apb_prdata;
    response_.slverr = dut_->o_apb_pslverr;
    response_.done_cycle = clock_->cycle;
    ++transfers;
    if (response_.slverr) ++errors;
    last = response_;
    phase_ = kIdle;
  }

 private:
  enum Phase { kIdle, kSetup, kAccess };

  Dut* dut_;
  const Clock* clock_;
  std::mt19937_64 rng_;
  std::deque<ApbRequest> queue_;
  Phase phase_ = kIdle;
  ApbRequest current_;
  ApbResponse response_;
  uint8_t prot_ = 0;
};

}  // namespace tb

#endif
