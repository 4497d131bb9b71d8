// Testbench self-test against a behavioural port model

#include <cstdio>
#include <deque>
#include <functional>
#include <string>

#include "tb_bench.h"

using namespace tb;

namespace {

// Port-compatible stand-in for nd_rach_top
struct FakeDut {
  uint8_t i_clk = 0, i_rst_n = 0;
  uint8_t i_s_axis_tvalid = 0, o_s_axis_tready = 0, i_s_axis_tuser = 0, i_frame_tick = 0;
  uint32_t i_s_axis_tdata = 0;
  uint8_t o_m_axi_awvalid = 0, i_m_axi_awready = 0, o_m_axi_awid = 0, o_m_axi_awlen = 1;
  uint8_t o_m_axi_awsize = 4, o_m_axi_awburst = 1, o_m_axi_awcache = 2, o_m_axi_awprot = 0;
  uint8_t o_m_axi_awlock = 0;
  uint64_t o_m_axi_awaddr = 0;
  uint8_t o_m_axi_wvalid = 0, i_m_axi_wready = 0, o_m_axi_wlast = 0;
  uint32_t o_m_axi_wdata[4] = {};
  uint16_t o_m_axi_wstrb = 0xffff;
  uint8_t i_m_axi_bvalid = 0, o_m_axi_bready = 0, i_m_axi_bid = 0, i_m_axi_bresp = 0;
  uint8_t i_apb_psel = 0, i_apb_penable = 0, i_apb_pwrite = 0, i_apb_pstrb = 0, i_apb_pprot = 0;
  uint16_t i_apb_paddr = 0;
  uint32_t i_apb_pwdata = 0;
  uint8_t o_apb_pready = 0, o_apb_pslverr = 0;
  uint32_t o_apb_prdata = 0;
  uint8_t o_irq = 0;

  // Faults the checkers must catch
  bool drop_awvalid = false;
  bool change_awaddr = false;
  bool bad_wlast = false;
  bool unlimited = false;

  std::deque<uint64_t> to_send;
  uint32_t scratch = 0;
  uint64_t beats = 0, responses = 0;
  int outstanding = 0;
  int w_beat = 0;
  bool aw_busy = false, w_busy = false;
  uint8_t prev_clk = 0;

  void eval() {
    o_s_axis_tready = i_rst_n;
    o_m_axi_bready = i_rst_n;
    if (i_clk && !prev_clk) edge();
    prev_clk = i_clk;
  }

  void edge() {
    if (!i_rst_n) {
      o_apb_pready = 0;
      o_m_axi_awvalid = 0;
      o_m_axi_wvalid = 0;
      aw_busy = w_busy = false;
      outstanding = 0;
      w_beat = 0;
      return;
    }
    if (i_s_axis_tvalid) ++beats;

    // Register port, one wait state
    if (o_apb_pready) {
      o_apb_pready = 0;
    } else if (i_apb_psel && i_apb_penable) {
      o_apb_pready = 1;
      o_apb_pslverr = 0;
      o_apb_prdata = 0;
      uint16_t a = i_apb_paddr & 0xffc;
      if (a == 0x000 && !i_apb_pwrite) {
        o_apb_prdata = 0x4e445241;
      } else if (a == 0x010) {
        if (i_apb_pwrite) scratch = i_apb_pwdata;
        o_apb_prdata = scratch;
      } else {
        o_apb_pslverr = 1;
      }
    }

    // Write responses
    if (i_m_axi_bvalid) {
      --outstanding;
      ++responses;
    }

    // Address channel
    if (aw_busy && i_m_axi_awready) {
      aw_busy = false;
      o_m_axi_awvalid = 0;
    } else if (aw_busy && drop_awvalid) {
      aw_busy = false;
      o_m_axi_awvalid = 0;
      to_send.pop_front();
    } else if (aw_busy && change_awaddr) {
      o_m_axi_awaddr += 32;
    }
    if (!aw_busy && !w_busy && !to_send.empty() && (unlimited || outstanding < 16)) {
      uint64_t addr = to_send.front();
      to_send.pop_front();
      o_m_axi_awaddr = addr;
      o_m_axi_awvalid = 1;
      aw_busy = true;
      w_busy = true;
      w_beat = 0;
      ++outstanding;
      set_w(addr);
      o_m_axi_wvalid = 1;
      return;
    }

    // Data channel
    if (w_busy && o_m_axi_wvalid && i_m_axi_wready) {
      if (++w_beat == 2) {
        w_busy = false;
        o_m_axi_wvalid = 0;
      } else {
        set_w(o_m_axi_awaddr);
      }
    }
  }

  void set_w(uint64_t addr) {
    for (int i = 0; i < 4; ++i)
      o_m_axi_wdata[i] = static_cast<uint32_t>(addr) + 4 * i + 16 * w_beat;
    o_m_axi_wlast = bad_wlast ? 1 : w_beat == 1;
  }

  void final() {}
};

int failures = 0;

void outcome(const char* name, bool ok) {
  printf("selftest %-40s %s\n", name, ok ? "ok" : "FAILED");
  if (!ok) ++failures;
}

// Run a case and report whether the checkers raised errors
int errors_of(const std::function<void()>& body) {
  Log::get().errors = 0;
  Log::get().error_limit = 1000000;
  try {
    body();
  } catch (const Fatal& e) {
    info("fatal: %s", e.what());
    return Log::get().errors + 1;
  }
  return Log::get().errors;
}

struct Setup {
  FakeDut dut;
  Bench<FakeDut> bench{&dut, 1};
  Setup() {
    bench.reset(4);
    bench.axi.set_ring(0x1000, 64);
  }
};

void send(Setup& s, int count) {
  for (int i = 0; i < count; ++i) s.dut.to_send.push_back(0x1000 + 32 * (i % 64));
}

}  // namespace

int main() {
  Log::get().test = "top_harness";

  outcome("apb timing and data", errors_of([] {
            Setup s;
            ApbResponse r = s.bench.access(false, 0x000);
            expect_eq(r.rdata, 0x4e445241, "ID");
            expect_eq(r.waits, 1, "wait states");
            expect_eq(r.done_cycle, r.setup_cycle + 2, "completion cycle");
            s.bench.write(0x010, 0x1234);
            expect_eq(s.bench.read(0x010), 0x1234, "scratch");
            expect(s.bench.access(true, 0x044, 1).slverr, "no PSLVERR on unmapped");
          }) == 0);

  outcome("axis pacing at 5.12 Mcps", errors_of([] {
            Setup s;
            s.bench.axis.append(4, std::vector<uint32_t>(200, 0x00010001));
            s.bench.axis.pace_real(4, s.bench.now(), 2);
            s.bench.wait_until([&] { return s.bench.axis.idle(); }, 20000, "beats");
            const auto& t = s.bench.axis.streams[4].taken;
            for (size_t i = 1; i < t.size(); ++i) {
              uint64_t gap = t[i] - t[i - 1];
              expect(gap == 41 || gap == 42, "beat gap %llu", static_cast<unsigned long long>(gap));
            }
            expect_eq(s.dut.beats, 200, "beats seen by the port");
          }) == 0);

  outcome("axis back to back and frame tick", errors_of([] {
            Setup s;
            s.bench.axis.append(1, std::vector<uint32_t>(50, 0));
            s.bench.axis.burst(1, s.bench.now());
            s.bench.axis.tick_after(1, 10, 1);
            s.bench.wait_until([&] { return s.bench.axis.idle(); }, 200, "beats");
            const auto& t = s.bench.axis.streams[1].taken;
            expect_eq(t.back() - t.front(), 50, "burst with one cycle held for the tick");
            expect_eq(s.bench.axis.ticks, 1, "ticks");
          }) == 0);

  outcome("axis pair order, swap, lost and repeated beats", errors_of([] {
            Setup s;
            std::vector<std::pair<int, uint32_t>> seen;
            s.bench.axis.on_beat = [&](int c, uint32_t tdata, uint64_t) {
              seen.push_back({c, tdata});
            };
            std::vector<uint32_t> index(12);
            for (uint32_t i = 0; i < 12; ++i) index[i] = i;
            s.bench.axis.append(2, index);
            s.bench.axis.append(3, index);
            s.bench.axis.order_pair(1, true);
            s.bench.axis.pace(3, s.bench.now(), 16, 1);
            s.bench.axis.pace(2, s.bench.now(), 16, 1);
            s.bench.axis.swap_after(1, 3);
            s.bench.axis.lose(3, 6);
            s.bench.axis.repeat(2, 9);
            s.bench.wait_until([&] { return s.bench.axis.idle(); }, 400, "beats");
            const std::vector<std::pair<int, uint32_t>> expected = {
                {2, 0}, {3, 0}, {2, 1}, {3, 1}, {2, 2}, {3, 2}, {2, 3},  {2, 4},
                {3, 3}, {3, 4}, {2, 5}, {3, 5}, {2, 6}, {2, 7}, {3, 7},  {2, 8},
                {3, 8}, {2, 9}, {2, 9}, {3, 9}, {2, 10}, {3, 10}, {2, 11}, {3, 11}};
            expect_eq(seen.size(), expected.size(), "beats of the pair");
            for (size_t i = 0; i < std::min(seen.size(), expected.size()); ++i)
              expect(seen[i] == expected[i], "beat %zu: carrier %d index %u, expected %d %u", i,
                     seen[i].first, seen[i].second, expected[i].first, expected[i].second);
          }) == 0);

  outcome("axi slave latency, order and errors", errors_of([] {
            Setup s;
            s.bench.axi.cfg.aw_ready_pct = 50;
            s.bench.axi.cfg.w_ready_pct = 50;
            s.bench.axi.error_ordinals.insert(3);
            send(s, 40);
            s.bench.wait_until([&] { return s.dut.responses == 40; }, 40000, "responses");
            const auto& b = s.bench.axi.bursts;
            for (size_t i = 0; i < b.size(); ++i) {
              expect_eq(b[i].ordinal, i, "response order");
              expect(b[i].b_cycle >= std::max(b[i].aw_cycle, b[i].w_cycle) + 425, "latency");
              expect_eq(b[i].resp, i == 3 ? 2 : 0, "response code");
            }
            Slot slot = s.bench.axi.read_slot(0x1000 + 32 * 5);
            expect_eq(slot[16], 0x10 + 5 * 32 + 0x00, "memory beat 1");
            expect_eq(s.bench.axi.read_slot(0x1000 + 32 * 3)[0], kPoison, "failed write kept out");
            expect_eq(s.bench.axi.max_outstanding_seen, 16, "outstanding bursts");
          }) == 0);

  outcome("catches awvalid dropped", errors_of([] {
            Setup s;
            s.dut.drop_awvalid = true;
            s.bench.axi.cfg.aw_ready_pct = 0;
            send(s, 1);
            s.bench.run(20);
          }) > 0);

  outcome("catches awaddr changed while waiting", errors_of([] {
            Setup s;
            s.dut.change_awaddr = true;
            s.bench.axi.cfg.aw_ready_pct = 30;
            send(s, 4);
            s.bench.run(200);
          }) > 0);

  outcome("catches a wrong wlast", errors_of([] {
            Setup s;
            s.dut.bad_wlast = true;
            send(s, 2);
            s.bench.run(50);
          }) > 0);

  outcome("catches more than 16 outstanding", errors_of([] {
            Setup s;
            s.dut.unlimited = true;
            send(s, 20);
            s.bench.run(200);
          }) > 0);

  outcome("catches a write outside the ring", errors_of([] {
            Setup s;
            s.dut.to_send.push_back(0x8000);
            s.bench.run(50);
          }) > 0);

  outcome("watchdog ends a stuck wait", errors_of([] {
            Setup s;
            s.bench.budget = 100;
            s.bench.run(200);
          }) > 0);

  printf("top_harness: %s (%d cases failed)\n", failures ? "FAILED" : "PASSED", failures);
  return failures ? 1 : 0;
}
