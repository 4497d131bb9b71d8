// Carrier restart against a candidate release

#include <array>
#include <chrono>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_fork.h"
#include "tb_pairs.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint32_t kCapacity = 24;
constexpr double kNoise = 8.0;
constexpr double kLevelDb = -6.0;

// Cycles from the restart edge E to the reads of REJECTS and the stop
constexpr uint64_t kReadA = 300;
constexpr uint64_t kStop = 400;
constexpr uint64_t kReadB = 700;
constexpr uint64_t kReadStopped = 80;
constexpr uint64_t kEnableAgain = 100;

// Edges swept in every setup, from its first edge after E0. The job of slot 1, the first with a
// valid estimate, releases its candidates one every four cycles, from about
// E0 + 17,450 + 5 * WINDOW_OFFSET on a single carrier and E0 + 30,290 on the pair.
constexpr uint64_t kEdges = 161;

enum class Cause { kCode, kEnable };

struct Setup {
  int carrier;
  uint16_t window_offset;
  std::array<int, 6> sigs;
  std::array<double, 6> hyps;
  uint16_t code;
  uint64_t first_edge;
  bool pair = false;
  uint32_t capacity = kCapacity;
};

const Setup kSetups[] = {
    {3, 1, {0, 5, 9, 12, 14, 3}, {8, 37, 66, 95, 124, 153}, 0x0b5d, 17385},
    {6, 14, {1, 4, 7, 10, 13, 15}, {8.5, 37.5, 66, 95.5, 124, 153.5}, 0x1234, 17450},
    {11, 27, {2, 6, 8, 11, 0, 13}, {9, 36, 67, 94, 125, 152}, 0x0777, 17515},
    {15, 40, {3, 5, 7, 9, 11, 1}, {7.5, 38, 65.5, 96, 123.5, 154}, 0x1e01, 17580},
    {4, 9, {4, 6, 8, 10, 12, 14}, {8, 37.5, 66, 95, 124.5, 153}, 0x0a0a, 30230, true, 40},
};

const double kFreqs[6] = {300.0, -500.0, 800.0, -200.0, 0.0, 600.0};

// What one edge gave, sent back from its child
struct Outcome {
  uint32_t stopped = 0;
  uint32_t a = 0;
  uint32_t b = 0;
  uint32_t model_a = 0;
  uint32_t model_b = 0;
  uint64_t edge = 0;
  uint32_t race = 0;
  int errors = 0;
  uint64_t design_stops = 0;
};

nd::CarrierConfig release_config(uint16_t window_offset) {
  nd::CarrierConfig c;
  c.enable = true;
  c.rate = 2;
  c.nw_code = 0;
  c.m_code = 1;
  c.r = 4;
  c.nmd = 0;
  c.xi_cpre = 0x50;
  c.xi_cuw = 0x50;
  c.xi_ver = 0x28;
  c.agc_target = 0x50;
  c.agc_freeze = true;
  c.agc_gain_init = 0x0c00;
  c.window_offset = window_offset;
  return c;
}

nd::ChannelConfig noise_channel(uint64_t seed) {
  nd::ChannelConfig ch;
  ch.chip_rate = 5.12e6;
  ch.noise_rms = kNoise;
  ch.gold_code = 1;
  ch.nw = 1024;
  ch.seed = seed;
  return ch;
}

// NOISE_FLOOR at 1.4 times the model's estimate after a first job on noise alone
uint32_t calibrated_floor(int carrier, const nd::CarrierConfig& cfg, uint32_t capacity,
                          uint64_t seed) {
  nd::Model model;
  nd::GlobalConfig glb;
  glb.capacity = static_cast<uint16_t>(capacity);
  model.set_global(glb);
  model.commit(carrier, cfg);
  glb.enable = true;
  model.set_global(glb);
  nd::Channel channel(noise_channel(seed));
  nd::DualChannel both(noise_channel(seed));
  std::vector<nd::Iq> first, second;
  while (!model.noise_valid(carrier)) {
    if (!cfg.pair) {
      for (const nd::Iq& x : channel.next(256)) model.beat(carrier, x);
      continue;
    }
    both.next(256, first, second);
    for (size_t n = 0; n < first.size(); ++n) {
      model.beat(carrier, first[n]);
      model.beat(carrier + 1, second[n]);
    }
  }
  const uint32_t mean = model.noise(carrier);
  const uint32_t floor = static_cast<uint32_t>((uint64_t{mean} * 14 + 5) / 10);
  info("model: first job on noise gives %u, NOISE_FLOOR %u", mean, floor);
  return floor;
}

// Step until the cycle count reaches a value
void step_to(Env& env, uint64_t cycle) {
  if (env.bench.now() > cycle)
    fatal("cycle %llu already passed", static_cast<unsigned long long>(cycle));
  while (env.bench.now() < cycle) env.bench.step();
}

// Register access whose PREADY edge is a given cycle; an access completes two edges after it
// starts
ApbResponse access_at(Env& env, uint64_t edge, bool write, uint16_t addr, uint32_t data) {
  step_to(env, edge - 2);
  ApbResponse r = env.bench.access(write, addr, data);
  expect(r.done_cycle == edge, "access 0x%03x done at %llu, planned %llu", addr,
         static_cast<unsigned long long>(r.done_cycle), static_cast<unsigned long long>(edge));
  expect(!r.slverr, "access 0x%03x: PSLVERR", addr);
  return r;
}

// The restart at edge E, the reads and the stop, in a child that owns the block from E - 2
Outcome run_edge(Env& env, int carrier, Cause cause, uint64_t edge, uint16_t code) {
  Outcome out;
  const int errors = Log::get().errors;

  // Give the model each CTRL and GOLD_CODE write at its edge, ahead of a beat at that edge
  env.bench.on_apb_edge = [&env](const ApbRequest& request) {
    if (!request.write) return;
    if (request.addr == reg::kGoldCode) env.glb.gold_code = static_cast<uint16_t>(request.wdata);
    else if (request.addr == reg::kCtrl) env.glb.enable = (request.wdata & reg::kCtrlEnable) != 0;
    else return;
    env.model.set_global(env.glb);
  };

  // Restart at E
  const uint32_t enabled = reg::kCtrlEnable | reg::kCtrlDmaEnable;
  if (cause == Cause::kCode) {
    out.edge = access_at(env, edge, true, reg::kGoldCode, code).done_cycle;
  } else {
    out.edge = access_at(env, edge, true, reg::kCtrl, reg::kCtrlDmaEnable).done_cycle;
    out.stopped =
        access_at(env, edge + kReadStopped, false, reg::carrier(carrier, reg::kRejects), 0).rdata;
    access_at(env, edge + kEnableAgain, true, reg::kCtrl, enabled);
  }

  // Read REJECTS, stop, read it again
  out.a = access_at(env, edge + kReadA, false, reg::carrier(carrier, reg::kRejects), 0).rdata;
  out.model_a = env.model.counters(carrier).rejects;
  access_at(env, edge + kStop, true, reg::kCtrl, reg::kCtrlDmaEnable);
  out.b = access_at(env, edge + kReadB, false, reg::carrier(carrier, reg::kRejects), 0).rdata;
  out.model_b = env.model.counters(carrier).rejects;
  out.race = env.carrier_race(carrier);
  out.errors = Log::get().errors - errors;
  out.design_stops = env.bench.design_stops;
  return out;
}

// Run one edge in a forked copy of the simulation
Outcome fork_edge(Env& env, int carrier, Cause cause, uint64_t edge, uint16_t code) {
  char what[64];
  snprintf(what, sizeof what, "edge %llu", static_cast<unsigned long long>(edge));
  return run_forked<Outcome>(
      [&] {
        Outcome out;
        try {
          out = run_edge(env, carrier, cause, edge, code);
        } catch (const Fatal& e) {
          printf("[%10llu] %s: FATAL %s\n", static_cast<unsigned long long>(env.bench.now()),
                 Log::get().test, e.what());
          out.errors = 1000;
        }
        return out;
      },
      what);
}

void sweep(Env& env, const Setup& setup, Cause cause) {
  const auto started = std::chrono::steady_clock::now();
  const int c = setup.carrier;
  const nd::CarrierConfig single = release_config(setup.window_offset);
  const nd::CarrierConfig cfg = setup.pair ? paired(single) : single;
  const char* cause_name = cause == Cause::kCode ? "GOLD_CODE write" : "CTRL.ENABLE cleared";
  info("carrier %d, WINDOW_OFFSET %u, restart by %s", c, setup.window_offset, cause_name);

  // Configure, commit and enable
  const uint64_t seed = env.seed * 1000 + 70 + static_cast<uint64_t>(c);
  const uint32_t floor = calibrated_floor(c, cfg, setup.capacity, seed + 500);
  setup_block(env, 16, 1);
  if (setup.pair) env.use_pairs();
  env.set_capacity(setup.capacity);
  env.set_search(0x30, 0x40, 4, floor);
  expect_eq(env.commit(c, cfg, 0), 0, "commit");
  env.set_ctrl(true, true);
  const uint64_t e0 = env.bench.apb.last.done_cycle;

  // Six terminals in slot 0, samples from E0 + 4
  std::vector<nd::Terminal> terminals;
  for (int n = 0; n < 6; ++n) {
    terminals.push_back(terminal_at(cfg, 0, setup.hyps[n], setup.sigs[n], kLevelDb, kFreqs[n],
                                    cfg.r, true));
    info("terminal sig %d at hypothesis %.1f of slot 0", setup.sigs[n], setup.hyps[n]);
  }
  const uint64_t chips = slot_start(cfg, 4) + 40;
  if (!setup.pair) {
    nd::Channel channel(noise_channel(seed));
    for (const nd::Terminal& t : terminals) channel.add(t);
    env.stream(c, channel.next(2 * chips), e0 + 4);
  } else {
    // The pair's restart takes the primary's first beat, so both branches lead with one beat,
    // and the secondary's beat of an instant follows the primary's by 2 cycles
    nd::DualChannel channel(noise_channel(seed));
    for (size_t n = 0; n < terminals.size(); ++n)
      channel.add(terminals[n], split_gains(0.5, 0.4 * n, 1.0 - 0.3 * n));
    std::vector<nd::Iq> first, second;
    channel.next(2 * chips, first, second);
    env.bench.axis.append(c, {0});
    env.bench.axis.append(c + 1, {0});
    env.bench.axis.order_pair(c / 2, true);
    env.stream(c, first, e0 + 4);
    env.stream(c + 1, second, e0 + 6);
  }

  // Sweep E, each edge from the state two cycles before it
  const uint64_t first = e0 + setup.first_edge;
  const uint64_t last = first + kEdges - 1;
  info("E0 at cycle %llu, sweep of E from E0 + %llu to E0 + %llu",
       static_cast<unsigned long long>(e0), static_cast<unsigned long long>(first - e0),
       static_cast<unsigned long long>(last - e0));
  std::vector<Outcome> outcomes;
  for (uint64_t edge = first; edge <= last; ++edge) {
    step_to(env, edge - 2);
    Outcome out = fork_edge(env, c, cause, edge, setup.code);
    expect(out.edge == edge, "restart at %llu, planned %llu",
           static_cast<unsigned long long>(out.edge), static_cast<unsigned long long>(edge));
    expect(out.errors == 0, "E0 + %llu: %d errors in the run of the edge",
           static_cast<unsigned long long>(edge - e0), out.errors);
    expect(out.design_stops == env.bench.design_stops, "E0 + %llu: assertion failed",
           static_cast<unsigned long long>(edge - e0));
    if (cause == Cause::kCode)
      info("E0 + %llu: A %u B %u, model A %u B %u%s",
           static_cast<unsigned long long>(edge - e0), out.a, out.b, out.model_a, out.model_b,
           out.b != out.a ? ", B differs from A" : "");
    else
      info("E0 + %llu: stopped %u A %u B %u, model A %u B %u%s",
           static_cast<unsigned long long>(edge - e0), out.stopped, out.a, out.b, out.model_a,
           out.model_b, out.b != out.a || out.a != out.stopped ? ", REJECTS moved" : "");
    outcomes.push_back(out);
  }

  // Run on without a restart, then stop, so that REJECTS counts every context of the job
  step_to(env, last + kReadB);
  env.bench.axis.stop(c);
  if (setup.pair) env.bench.axis.stop(c + 1);
  env.set_ctrl(false, true);
  env.run(400, 3000);
  const uint32_t made = env.read_carrier(c, reg::kRejects);
  uint32_t released = 0;
  uint32_t slot = 0;
  for (const nd::JobRecord& j : env.model.jobs) {
    if (j.carrier != c || j.peaks.released.empty()) continue;
    released += static_cast<uint32_t>(j.peaks.released.size());
    slot = j.slot;
  }
  info("without a restart: %u contexts ended by the stop, model %u, model released %u "
       "candidates in the job of slot %u",
       made, env.model.counters(c).rejects, released, slot);
  expect(made >= 6, "only %u contexts made by the job", made);
  env.check_counters();

  // The sweep spans the release: A is 0 at its first edge and counts every context at its last
  expect_eq(outcomes.front().a, 0, "A at the first edge of the sweep");
  expect_eq(outcomes.back().a, made, "A at the last edge of the sweep");

  // B equals A at every edge, in the block and in the model, and after a stop at E REJECTS
  // holds its count from the stop. The harness would compare A with the model's count at an
  // edge whose carrier has no race flag.
  int failing = 0;
  int model_failing = 0;
  int model_differs = 0;
  uint64_t differ_first = 0;
  uint64_t differ_last = 0;
  for (const Outcome& out : outcomes) {
    const uint64_t at = out.edge - e0;
    if (out.b != out.a) {
      ++failing;
      error("E0 + %llu: REJECTS A %u, B %u after the stop, so a candidate of the discarded job "
            "made a context after the restart",
            static_cast<unsigned long long>(at), out.a, out.b);
    } else if (cause == Cause::kEnable && out.a != out.stopped) {
      ++failing;
      error("E0 + %llu: REJECTS %u after the stop at E and %u after enabling again, so a "
            "candidate of the discarded job made a context on the stopped carrier",
            static_cast<unsigned long long>(at), out.stopped, out.a);
    }
    if (out.model_b != out.model_a) {
      ++model_failing;
      error("E0 + %llu: model REJECTS A %u, B %u", static_cast<unsigned long long>(at),
            out.model_a, out.model_b);
    }
    if (out.model_a != out.a && out.race == 0) {
      if (model_differs++ == 0) differ_first = at;
      differ_last = at;
    }
  }
  info("%d of %zu edges with REJECTS moved after the restart, %d in the model", failing,
       outcomes.size(), model_failing);
  if (model_differs)
    info("model A differs from the block's, with no race flag, at %d edges from E0 + %llu to "
         "E0 + %llu, because the model completes the job earlier",
         model_differs, static_cast<unsigned long long>(differ_first),
         static_cast<unsigned long long>(differ_last));
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  info("carrier %d, %s: %zu edges in %.1f s", c, cause_name, outcomes.size(), seconds);
}

// Both restart causes that can fall on any edge, each from reset
void run_setup(Env& env, const Setup& setup) {
  Log::get().error_limit = 200;
  sweep(env, setup, Cause::kCode);
  sweep(env, setup, Cause::kEnable);
}

}  // namespace

TB_TEST(restart_release_1, 200000) { run_setup(env, kSetups[0]); }
TB_TEST(restart_release_2, 200000) { run_setup(env, kSetups[1]); }
TB_TEST(restart_release_3, 200000) { run_setup(env, kSetups[2]); }
TB_TEST(restart_release_4, 200000) { run_setup(env, kSetups[3]); }
TB_TEST(restart_release_5, 300000) { run_setup(env, kSetups[4]); }
