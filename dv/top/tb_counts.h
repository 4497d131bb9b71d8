// Ending counters against the model's flagged alternatives

#ifndef TB_COUNTS_H
#define TB_COUNTS_H

#include <algorithm>
#include <cstdint>
#include <cstdlib>

#include "tb_env.h"

namespace tb {

// Model's race margin in input beats across carriers
constexpr uint64_t kRaceMarginBeats = 4000;

// How far the flagged events of a carrier can move each counter from the model's value.
// A flagged word or ending can change the ending of one context between PTI, MDP and reject,
// and a convergence flag that of the context that survives. A context-flagged job can swap a
// context for a drop once for each context that ended within the margin before its release,
// at most once per candidate. An ownership-flagged job can add or remove a context for each
// candidate it released or had owned, and a job whose search reference is flagged one for each
// candidate or owned cell that the other reference changes. A context that ends early by a
// flagged threshold or timeout can let the search find its preamble once more.
struct CounterSlack {
  uint32_t moves = 0;   // endings that can change category
  uint32_t flips = 0;   // candidates that can swap a context for a drop
  uint32_t owned = 0;   // candidates whose ownership or search threshold can change
  uint32_t refinds = 0; // contexts that can end early and be found again

  uint32_t endings_slack() const { return moves + flips + owned + refinds; }
  uint32_t drops_slack() const { return flips + owned; }
};

inline CounterSlack counter_slack(const nd::Model& model, int carrier) {
  CounterSlack s;
  for (const nd::WordRecord& w : model.words) {
    if (w.carrier != carrier) continue;
    if (w.race & (nd::kRaceThreshold | nd::kRaceTimeout)) {
      ++s.moves;
      ++s.refinds;
    } else if (w.race & nd::kRaceConverge) {
      ++s.moves;
    }
  }
  for (const nd::EndingRecord& e : model.endings)
    if (e.carrier == carrier && (e.race & (nd::kRaceTimeout | nd::kRaceContext))) ++s.moves;
  for (const nd::JobRecord& j : model.jobs) {
    if (j.carrier != carrier) continue;
    uint32_t released = static_cast<uint32_t>(j.peaks.released.size());
    if (j.race & nd::kRaceOwnership)
      s.owned += released + static_cast<uint32_t>(j.peaks.owner_hits.size());
    if (j.race & nd::kRaceSearch) s.owned += j.search_moves;
    if (j.race & nd::kRaceContext) {
      uint32_t ended = 1;
      for (const nd::EndingRecord& e : model.endings)
        if (e.beat <= j.beat && e.beat + kRaceMarginBeats >= j.beat) ++ended;
      s.flips += std::min(released, ended);
    }
  }
  return s;
}

// Compare DETECTS, MDPS, REJECTS and DROPPED_CANDS of every flagged carrier within its slack
inline void check_counter_ranges(Env& env) {
  int before = Log::get().errors;
  int compared = 0;
  for (int c = 0; c < kCarriers; ++c) {
    if (!env.carrier_race(c)) continue;
    ++compared;
    const nd::CarrierCounters& m = env.model.counters(c);
    CounterSlack s = counter_slack(env.model, c);
    struct Row {
      const char* name;
      uint16_t offset;
      uint32_t model;
      uint32_t slack;
    } rows[] = {{"DETECTS", reg::kDetects, m.detects, s.endings_slack()},
                {"MDPS", reg::kMdps, m.mdps, s.endings_slack()},
                {"REJECTS", reg::kRejects, m.rejects, s.endings_slack()},
                {"DROPPED_CANDS", reg::kDroppedCands, m.dropped_cands, s.drops_slack()}};
    info("carrier %d slack: %u endings that can change, %u context or drop, %u ownership, %u "
         "found again",
         c, s.moves, s.flips, s.owned, s.refinds);
    for (const Row& r : rows) {
      uint32_t seen = env.read_carrier(c, r.offset);
      int64_t diff = static_cast<int64_t>(seen) - static_cast<int64_t>(r.model);
      info("carrier %d %s %u, model %u within %u", c, r.name, seen, r.model, r.slack);
      expect(std::llabs(diff) <= r.slack, "carrier %d %s %u outside the model's %u +- %u", c,
             r.name, seen, r.model, r.slack);
    }
  }
  info("counter ranges: %d flagged carriers compared%s", compared,
       Log::get().errors == before ? "" : ", mismatch");
}

}  // namespace tb

#endif
