// Ending counters against the model's flagged alternatives

#ifndef TB_COUNTS_H
#define TB_COUNTS_H

#include <cstdint>
#include <cstdlib>

#include "tb_env.h"

namespace tb {

// How far the flagged events of a carrier can move each counter from the model's value.
// A flagged word or ending can change the ending of one context, a convergence flag that of
// two. A flagged job can give or take a context from each candidate it released or had owned.
struct CounterSlack {
  uint32_t words = 0;        // threshold or timeout flags on words
  uint32_t converge = 0;     // convergence flags on words
  uint32_t endings = 0;      // timeout or context flags on endings
  uint32_t ownership = 0;    // candidates of ownership-flagged jobs
  uint32_t contexts = 0;     // candidates of context-flagged jobs

  uint32_t endings_slack() const { return words + 2 * converge + endings + ownership + contexts; }
  uint32_t drops_slack() const { return ownership + contexts; }
};

inline CounterSlack counter_slack(const nd::Model& model, int carrier) {
  CounterSlack s;
  for (const nd::WordRecord& w : model.words) {
    if (w.carrier != carrier) continue;
    if (w.race & (nd::kRaceThreshold | nd::kRaceTimeout)) ++s.words;
    if (w.race & nd::kRaceConverge) ++s.converge;
  }
  for (const nd::EndingRecord& e : model.endings)
    if (e.carrier == carrier && (e.race & (nd::kRaceTimeout | nd::kRaceContext))) ++s.endings;
  for (const nd::JobRecord& j : model.jobs) {
    if (j.carrier != carrier) continue;
    uint32_t candidates = static_cast<uint32_t>(j.peaks.released.size() + j.peaks.owner_hits.size());
    if (j.race & nd::kRaceOwnership) s.ownership += candidates;
    if (j.race & nd::kRaceContext) s.contexts += candidates;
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
    info("carrier %d slack: %u words, %u convergences, %u endings, %u ownership and %u context "
         "candidates",
         c, s.words, s.converge, s.endings, s.ownership, s.contexts);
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
