// Top-level testbench core

#ifndef TB_BENCH_H
#define TB_BENCH_H

#include <cstdint>
#include <functional>
#include <vector>

#include "tb_apb.h"
#include "tb_axi.h"
#include "tb_axis.h"
#include "tb_check.h"
#include "tb_clock.h"

namespace tb {

template <class Dut>
class Bench {
 public:
  Bench(Dut* dut, uint64_t seed)
      : dut(dut), axis(dut, &clock, seed * 3 + 1), apb(dut, &clock, seed * 5 + 2),
        axi(dut, &clock, seed * 7 + 3) {
    Log::get().cycle = &clock.cycle;
    dut->i_clk = 0;
    dut->i_rst_n = 0;
  }

  Dut* dut;
  Clock clock;
  AxisDriver<Dut> axis;
  ApbDriver<Dut> apb;
  AxiSlave<Dut> axi;
  uint64_t budget = 1000000;
  uint64_t progress_every = 0;
  std::vector<std::function<void()>> monitors;  // run before every edge

  // Called for the register transfer that an edge completes, ahead of the beat of that edge
  std::function<void(const ApbRequest&)> on_apb_edge;
  std::function<bool()> finished;
  std::function<void()> resume;
  uint64_t design_stops = 0;  // cycles with a failed assertion

  uint64_t now() const { return clock.cycle; }

  // One clock cycle: drive, settle, sample, edge
  void step() {
    if (clock.cycle >= budget)
      fatal("watchdog: cycle budget of %llu exhausted", static_cast<unsigned long long>(budget));
    clock.in_reset = dut->i_rst_n == 0;
    axis.drive();
    apb.drive();
    axi.drive();
    dut->i_clk = 0;
    dut->eval();
    if (on_apb_edge && apb.completes()) on_apb_edge(apb.current());
    axis.sample();
    apb.sample();
    axi.sample();
    for (auto& monitor : monitors) monitor();
    dut->i_clk = 1;
    dut->eval();
    ++clock.cycle;
    if (clock.in_reset) {
      clock.powered = true;
      clock.since_reset = 0;
    } else {
      ++clock.since_reset;
    }
    if (clock.in_reset) check_reset_outputs();
    if (progress_every && clock.cycle % progress_every == 0)
      info("%llu beats taken, %zu report bursts answered",
           static_cast<unsigned long long>(axis.total_taken()), axi.bursts.size());
    if (finished && finished()) {
      if (!resume) fatal("simulation finished early (assertion or $finish)");

      // Count a failed assertion once and run on, so that the checks at the end still report
      if (design_stops++ == 0) error("assertion failed or $stop in the design");
      resume();
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  template <class Pred>
  void wait_until(Pred pred, uint64_t limit, const char* what) {
    uint64_t end = clock.cycle + limit;
    while (!pred()) {
      if (clock.cycle >= end)
        fatal("%s: not seen within %llu cycles", what, static_cast<unsigned long long>(limit));
      step();
    }
  }

  // Hold reset for a number of edges; drivers keep what they were doing
  void reset(int edges) {
    dut->i_rst_n = 0;
    run(static_cast<uint64_t>(edges));
    dut->i_rst_n = 1;
    apb.abort();
  }

  // Register access through the port
  ApbResponse access(bool write, uint16_t addr, uint32_t data = 0, uint8_t strb = 0xf) {
    apb.start({write, addr, data, strb});
    while (apb.busy()) step();
    return apb.last;
  }

  uint32_t read(uint16_t addr) {
    ApbResponse r = access(false, addr);
    expect(!r.slverr, "read 0x%03x: unexpected PSLVERR", addr);
    return r.rdata;
  }

  void write(uint16_t addr, uint32_t data) {
    ApbResponse r = access(true, addr, data);
    expect(!r.slverr, "write 0x%03x = 0x%08x: unexpected PSLVERR", addr, data);
  }

 private:
  // Outputs that must be low after an edge taken in reset
  void check_reset_outputs() {
    expect(dut->o_irq == 0, "irq high in reset");
    expect(dut->o_m_axi_awvalid == 0, "awvalid high in reset");
    expect(dut->o_m_axi_wvalid == 0, "wvalid high in reset");
  }
};

}  // namespace tb

#endif
