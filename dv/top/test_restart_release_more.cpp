// Restarts over the release of a search job's candidates

#include <sys/mman.h>

#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

#include "tb_fork.h"
#include "tb_pairs.h"
#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint64_t kReadDelay = 300;  // cycles from the restart to the first REJECTS read
constexpr uint64_t kStopDelay = 100;  // cycles from that read to the CTRL.ENABLE clear
constexpr uint64_t kCoarseStep = 32;
constexpr uint64_t kFineMargin = 8;
constexpr uint64_t kTickDelay = 4;    // cycles from a start to the frame tick it places

// What one restart edge gave
struct Outcome {
  int state = 0;  // 1 finished, 2 ended by a bench failure
  int errors = 0;
  int64_t edge = 0;      // cause's edge, cycles after the CTRL write that started the run
  int64_t restart = 0;   // primary's restart beat in the model, cycles after the same write
  uint32_t before = 0;   // REJECTS of the carrier kReadDelay cycles after the restart
  uint32_t after = 0;    // REJECTS after CTRL.ENABLE is cleared
  uint32_t stopped = 0;  // REJECTS before CTRL.ENABLE is set again, after a long gap
  uint32_t other = 0;    // REJECTS of the secondary, when there is one
  uint32_t detects = 0;  // DETECTS + MDPS after the clear
  uint32_t model_before = 0;
  uint32_t model_after = 0;
  uint32_t model_stopped = 0;
};

// Run a tail once for each start cycle, every tail from the state the bench reaches at that
// cycle. A forked runner walks the starts in order and forks a copy for each tail, so that the
// test process keeps its own state and can sweep again. The results come back through shared
// memory, because the runner returns only its status.
std::vector<Outcome> fork_sweep(Env& env, std::vector<uint64_t> starts,
                                const std::function<Outcome(Env&)>& tail) {
  std::sort(starts.begin(), starts.end());
  const size_t count = starts.size();
  void* shared = mmap(nullptr, sizeof(Outcome) * count, PROT_READ | PROT_WRITE,
                      MAP_SHARED | MAP_ANONYMOUS, -1, 0);
  if (shared == MAP_FAILED) fatal("no shared memory for %zu outcomes", count);
  Outcome* results = static_cast<Outcome*>(shared);
  for (size_t i = 0; i < count; ++i) results[i] = Outcome();

  run_forked<int>(
      [&] {
        env.bench.progress_every = 0;
        for (size_t i = 0; i < count; ++i) {
          while (env.bench.now() < starts[i]) env.bench.step();

          // Leave a start whose copy ends without a result unreported, and go on with the next
          try {
            results[i] = run_forked<Outcome>(
                [&] {
                  Outcome out;
                  const int before = Log::get().errors;
                  try {
                    out = tail(env);
                    out.state = 1;
                  } catch (...) {
                    out.state = 2;
                  }
                  out.errors = Log::get().errors - before;
                  return out;
                },
                "sweep tail");
          } catch (const Fatal&) {
          }
        }
        return 0;
      },
      "sweep runner");

  std::vector<Outcome> list(results, results + count);
  munmap(shared, sizeof(Outcome) * count);
  for (size_t i = 0; i < count; ++i) {
    if (list[i].state != 1)
      error("start %llu: tail %s", static_cast<unsigned long long>(starts[i]),
            list[i].state == 0 ? "never reported" : "ended by a bench failure");
    if (list[i].errors)
      error("start %llu: %d bench errors in the tail", static_cast<unsigned long long>(starts[i]),
            list[i].errors);
  }
  return list;
}

// Restart cause of a sweep
enum class Cause { kCode, kEnable, kCommit };

const char* cause_name(Cause c) {
  switch (c) {
    case Cause::kCode: return "GOLD_CODE write";
    case Cause::kEnable: return "CTRL.ENABLE cleared and set";
    default: return "commit at a slot boundary moved by a frame tick";
  }
}

// Carrier and run under test
struct Setup {
  int carrier = 0;
  bool pair = false;
  nd::CarrierConfig cfg;
  uint64_t run_start = 0;  // edge of the CTRL write that started the run
  double chip_cycles = 0;
  uint64_t enable_gap = 3;  // cycles from the CTRL.ENABLE clear to the edge that sets it again
};

// Cycle at which a chip of the run is due
uint64_t chip_cycle(const Setup& s, uint64_t chips) {
  return s.run_start + static_cast<uint64_t>(static_cast<double>(chips) * s.chip_cycles);
}

// Write a register with the model's action at the edge that completes it; returns that edge
uint64_t write_at_edge(Env& env, uint16_t addr, uint32_t data, std::function<void()> action) {
  env.at_write(addr, std::move(action));
  env.bench.write(addr, data);
  return env.edge_cycle;
}

// The tail of one edge: the cause starts at once, REJECTS is read kReadDelay cycles after the
// restart, CTRL.ENABLE is cleared kStopDelay cycles later and REJECTS is read again kReadDelay
// cycles after that
Outcome restart_tail(Env& env, const Setup& s, Cause cause) {
  Outcome out;
  const int c = s.carrier;
  const size_t restarts = env.model.restarts[c].size();
  uint64_t edge = 0;
  switch (cause) {
    case Cause::kCode: {
      env.glb.gold_code = env.glb.gold_code == kSecondGoldCode ? 1 : kSecondGoldCode;
      edge = write_at_edge(env, reg::kGoldCode, env.glb.gold_code,
                           [&env] { env.model.set_global(env.glb); });
      break;
    }
    case Cause::kEnable: {
      env.glb.enable = false;
      edge = write_at_edge(env, reg::kCtrl, reg::kCtrlDmaEnable,
                           [&env] { env.model.set_global(env.glb); });
      if (s.enable_gap > kReadDelay) {
        env.run(s.enable_gap - kReadDelay / 2, 3000);
        out.stopped = env.read_carrier(c, reg::kRejects);
        out.model_stopped = env.model.counters(c).rejects;
      }
      while (env.bench.now() + 2 < edge + s.enable_gap) env.bench.step();
      env.glb.enable = true;
      write_at_edge(env, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlDmaEnable,
                    [&env] { env.model.set_global(env.glb); });
      break;
    }
    case Cause::kCommit: {
      // The commit was made pending before the sweep, so the tick places its boundary
      edge = env.bench.now() + kTickDelay;
      env.bench.axis.tick_at(edge);
      break;
    }
  }

  // Take the restart into a running carrier from the model, whose restart beats follow the
  // block's. A CTRL.ENABLE clear gives a stop first.
  size_t taken = restarts;
  env.bench.wait_until(
      [&] {
        const auto& list = env.model.restarts[c];
        for (taken = restarts; taken < list.size(); ++taken)
          if (list[taken].running) return true;
        return false;
      },
      4000, "restart in the model");
  const uint64_t beat = env.beat_base[c] + env.model.restarts[c][taken].beat - 1;
  const uint64_t restart = env.beat_cycle(c, beat);
  while (env.bench.now() < std::max(restart, edge) + kReadDelay) env.bench.step();
  out.before = env.read_carrier(c, reg::kRejects);
  out.model_before = env.model.counters(c).rejects;
  env.run(kStopDelay, 3000);
  env.glb.enable = false;
  write_at_edge(env, reg::kCtrl, reg::kCtrlDmaEnable, [&env] { env.model.set_global(env.glb); });
  env.run(kReadDelay, 3000);
  out.after = env.read_carrier(c, reg::kRejects);
  out.model_after = env.model.counters(c).rejects;
  out.detects = env.read_carrier(c, reg::kDetects) + env.read_carrier(c, reg::kMdps);
  if (s.pair) out.other = env.read_carrier(c + 1, reg::kRejects);
  out.edge = static_cast<int64_t>(edge) - static_cast<int64_t>(s.run_start);
  out.restart = static_cast<int64_t>(restart) - static_cast<int64_t>(s.run_start);
  return out;
}

// Six terminals of six signatures in slot 1, the first job with candidates after the restart
std::vector<nd::Terminal> six_terminals(const nd::CarrierConfig& cfg) {
  const double hyps[6] = {8, 37, 66, 95, 124, 153};
  const int sigs[6] = {3, 14, 6, 11, 0, 9};
  std::vector<nd::Terminal> list;
  for (int i = 0; i < 6; ++i)
    list.push_back(terminal_at(cfg, 1, hyps[i], sigs[i], -6.0, 300.0 * (i - 2), 4, true));
  return list;
}

std::vector<Truth> six_truths(int carrier) {
  const double hyps[6] = {8, 37, 66, 95, 124, 153};
  const int sigs[6] = {3, 14, 6, 11, 0, 9};
  std::vector<Truth> list;
  for (int i = 0; i < 6; ++i) list.push_back({carrier, sigs[i], 1, hyps[i], 300.0 * (i - 2), 1});
  return list;
}

// Starts that bracket the release, found by the first sweep of a run
struct Window {
  bool found = false;
  uint64_t low = 0;   // latest coarse start with no context made before the restart
  uint64_t high = 0;  // earliest coarse start with all of them
  uint32_t all = 0;
};

// Bracket the step of the contexts made before the restart with starts kCoarseStep apart
bool find_window(Env& env, const Setup& s, Cause cause, uint64_t lead,
                 const std::function<Outcome(Env&)>& tail, Window& window) {
  const uint64_t nw = static_cast<uint64_t>(s.cfg.nw());

  // The job of slot 1 has its samples at S_2 plus the window and completes within a slot and
  // the window after it. A commit's boundary must come before the carrier's own S_3.
  const uint64_t window_chips = nd::kWindowChips;
  const uint64_t last = cause == Cause::kCommit ? nw - 64 : nw + window_chips + 32;
  const uint64_t low =
      std::max(chip_cycle(s, slot_start(s.cfg, 2) + window_chips) - lead, env.bench.now() + 16);
  const uint64_t high = chip_cycle(s, slot_start(s.cfg, 2) + last) - lead;
  info("%s: coarse sweep of carrier %d, starts %llu to %llu cycles after the run start",
       cause_name(cause), s.carrier, static_cast<unsigned long long>(low - s.run_start),
       static_cast<unsigned long long>(high - s.run_start));
  std::vector<uint64_t> coarse;
  for (uint64_t t = low; t <= high; t += kCoarseStep) coarse.push_back(t);
  std::vector<Outcome> seen = fork_sweep(env, coarse, tail);
  const uint32_t all = seen.back().before;
  size_t last_none = 0, first_all = coarse.size() - 1;
  for (size_t i = 0; i < coarse.size(); ++i)
    if (seen[i].before == 0) last_none = i;
  for (size_t i = coarse.size(); i-- > 0;)
    if (seen[i].before == all) first_all = i;
  info("%s: coarse sweep, %u contexts made before the latest restart, none up to start %llu, "
       "all from %llu",
       cause_name(cause), all, static_cast<unsigned long long>(coarse[last_none] - s.run_start),
       static_cast<unsigned long long>(coarse[first_all] - s.run_start));
  if (!expect(seen.front().before == 0 && all >= 2 && last_none < first_all,
              "%s: coarse sweep does not span the release (%u contexts at the first start, %u at "
              "the last)",
              cause_name(cause), seen.front().before, all))
    return false;
  window.found = true;
  window.low = coarse[last_none];
  window.high = coarse[first_all];
  window.all = all;

  // Move the model's release into the middle of the block's, so that the model's count of the
  // contexts made before the restart steps inside the fine sweep too
  const uint64_t samples_in = chip_cycle(s, slot_start(s.cfg, 2) + window_chips);
  const double middle = static_cast<double>(window.low + window.high) / 2.0 +
                        static_cast<double>(lead) - static_cast<double>(samples_in);
  const uint32_t latency = static_cast<uint32_t>(middle / s.chip_cycles);
  info("model search latency %u chips, was %u", latency, env.model.search_latency(s.carrier));
  env.model.set_search_latency(s.carrier, latency);
  return true;
}

// Sweep a cause over the release of the slot 1 job's candidates, at every cycle of a window that
// a coarse sweep has found to span it. A candidate of the job that the restart discards makes no
// context after the restart, so the clear adds no reject to those the restart ended, and after a
// long CTRL.ENABLE gap the restart adds none to those the clear ended.
int sweep_release(Env& env, const Setup& s, Cause cause, uint64_t lead, Window& window) {
  auto tail = [&](Env& e) { return restart_tail(e, s, cause); };
  if (!window.found && !find_window(env, s, cause, lead, tail, window)) return 1;
  info("%s%s: every start from %llu to %llu cycles after the run start", cause_name(cause),
       cause == Cause::kEnable ? (s.enable_gap > kReadDelay ? ", long gap" : ", short gap") : "",
       static_cast<unsigned long long>(window.low - kFineMargin - s.run_start),
       static_cast<unsigned long long>(window.high + kFineMargin - s.run_start));
  std::vector<uint64_t> fine;
  for (uint64_t t = window.low - kFineMargin; t <= window.high + kFineMargin; ++t)
    fine.push_back(t);
  std::vector<Outcome> seen = fork_sweep(env, fine, tail);

  int bad = 0, model_bad = 0, model_differs = 0;
  const bool long_gap = cause == Cause::kEnable && s.enable_gap > kReadDelay;
  for (size_t i = 0; i < fine.size(); ++i) {
    const Outcome& o = seen[i];
    const bool rule = o.after == o.before && o.other == 0 && o.detects == 0 &&
                      (!long_gap || o.stopped == o.before);
    if (!rule) ++bad;
    if (o.model_after != o.model_before || (long_gap && o.model_stopped != o.model_before))
      ++model_bad;
    if (o.model_before != o.before || o.model_after != o.after) ++model_differs;
    char stopped[48] = "", model_stopped[16] = "";
    if (long_gap) {
      snprintf(stopped, sizeof stopped, "%u while stopped, ", o.stopped);
      snprintf(model_stopped, sizeof model_stopped, "%u, ", o.model_stopped);
    }
    info("edge %lld, restart beat %lld: REJECTS %s%u after the restart, %u after the clear "
         "(model %s%u, %u)%s",
         static_cast<long long>(o.edge), static_cast<long long>(o.restart), stopped, o.before,
         o.after, model_stopped, o.model_before, o.model_after,
         rule       ? ""
         : long_gap ? ", a context made after the stop"
                    : ", a context made after the restart");
    if (!rule)
      error("%s at edge %lld (restart beat %lld): REJECTS %s%u after the restart and %u after "
            "the clear, secondary %u, DETECTS + MDPS %u",
            cause_name(cause), static_cast<long long>(o.edge), static_cast<long long>(o.restart),
            stopped, o.before, o.after, o.other, o.detects);
  }
  expect(seen.front().before == 0 && seen.back().before == window.all,
         "%s: sweep does not span the release (%u and %u contexts at its ends, %u at the coarse "
         "end)",
         cause_name(cause), seen.front().before, seen.back().before, window.all);
  expect(model_bad == 0, "%s: the model made a context after the restart at %d edges",
         cause_name(cause), model_bad);
  info("%s: %zu edges, %d with a context made after the restart; the model makes none after it "
       "at %zu edges, and its counts differ from the block's at %d, because it releases a job's "
       "candidates in one chip",
       cause_name(cause), fine.size(), bad, fine.size() - model_bad, model_differs);
  return bad;
}

// Lane of the carrier under test, streamed from a CTRL write through slot 4
Setup start_release_lane(Env& env, int carrier, bool pair, uint32_t capacity_wanted) {
  Setup s;
  s.carrier = carrier;
  s.pair = pair;
  s.cfg = fast_config(4, 0);
  s.cfg.window_offset = static_cast<uint16_t>(pair ? 17 : 23);
  s.cfg.xi_cpre = 0x70;
  s.cfg.xi_cuw = 0x50;
  s.cfg.xi_ver = 0x28;
  if (pair) s.cfg = paired(s.cfg);

  std::vector<Lane> lanes(1);
  lanes[0].carrier = carrier;
  lanes[0].cfg = s.cfg;
  lanes[0].terminals = six_terminals(s.cfg);
  // Take the secondary's beat two cycles after the primary's, so that the two branches restart
  // at different offsets from a release
  lanes[0].secondary_lag = 2;
  for (size_t i = 0; i < lanes[0].terminals.size(); ++i)
    lanes[0].gains.push_back(split_gains(0.5, 0.4 * static_cast<double>(i), -0.3));
  const uint32_t capacity = admitting_capacity(lanes, {capacity_wanted, 36, 40, 48});
  expect(capacity != 0, "no capacity admits the carrier");
  env.set_capacity(capacity);
  s.chip_cycles = static_cast<double>(capacity) / 4.0;
  info("carrier %d%s: CAPACITY %u, %.2f cycles a chip", carrier, pair ? " and its secondary" : "",
       capacity, s.chip_cycles);
  start_lanes(env, lanes, 7, env.seed * 1000 + 71);
  s.run_start = env.edge_cycle;
  return s;
}

// Stream to the end without a restart and compare with the model and the terminals
void finish_release_lane(Env& env, const Setup& s, bool reported) {
  std::vector<Lane> lanes(1);
  lanes[0].carrier = s.carrier;
  lanes[0].cfg = s.cfg;
  run_lanes(env, lanes);
  finish(env, reported ? six_truths(s.carrier) : std::vector<Truth>());
  if (s.pair) check_pair_flags(env);
}

void prepare(Env& env) {
  setup_block(env, 16, 1);
  env.use_pairs();
  Log::get().error_limit = 400;
}

}  // namespace

// A clear of CTRL.ENABLE over the release, set again three cycles later or after the clear's
// endings have been read
TB_TEST(restart_release_enable, 3000000) {
  prepare(env);
  Setup s = start_release_lane(env, 6, false, 24);
  Window window;
  int bad = 0;
  for (uint64_t gap : {uint64_t{3}, uint64_t{400}}) {
    s.enable_gap = gap;
    bad += sweep_release(env, s, Cause::kEnable, 0, window);
  }
  info("CTRL.ENABLE sweeps: %d edges with a context made after the restart", bad);
  finish_release_lane(env, s, true);
}

// A pair restarted by a GOLD_CODE write and by CTRL.ENABLE, its restart beat and the secondary's
// beat after it over the release of the pair job's candidates
TB_TEST(restart_release_pair, 4000000) {
  prepare(env);
  Setup s = start_release_lane(env, 4, true, 36);
  Window window;
  int bad = sweep_release(env, s, Cause::kCode, 0, window);
  for (uint64_t gap : {uint64_t{3}, uint64_t{400}}) {
    s.enable_gap = gap;
    bad += sweep_release(env, s, Cause::kEnable, 0, window);
  }
  info("pair sweeps: %d edges with a context made after the restart", bad);
  finish_release_lane(env, s, true);
}

// A pending commit whose slot boundary a frame tick moves over the release
TB_TEST(restart_release_commit, 3000000) {
  prepare(env);
  Setup s = start_release_lane(env, 6, false, 26);

  // Commit the same configuration once slot 2 has started, so that it waits for slot 3 unless
  // a tick brings its boundary ahead
  const uint64_t slot2 = chip_cycle(s, slot_start(s.cfg, 2));
  env.bench.wait_until([&] { return env.bench.now() >= slot2 + 100; }, 100000, "slot 2");
  expect_eq(env.commit(s.carrier, s.cfg), 0, "commit of the same configuration");
  expect(env.read_carrier(s.carrier, reg::kCStatus) & reg::kCStatusPending, "commit not pending");
  Window window;
  const uint64_t lead = kTickDelay + static_cast<uint64_t>(s.cfg.window_offset * s.chip_cycles);
  int bad = sweep_release(env, s, Cause::kCommit, lead, window);
  info("commit sweep: %d edges with a context made after the restart", bad);

  // The commit restarts the carrier at slot 3, in the terminals' words
  finish_release_lane(env, s, false);
}
