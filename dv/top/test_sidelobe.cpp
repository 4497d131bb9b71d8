// SIDELOBE written between the word ends of two converging contexts

#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint64_t kServeEvery = 3000;

// Word records of the two contexts, looked up as they are made, before a context number is reused
struct WordWatch {
  int carrier = 0;
  int sig[2] = {0, 0};
  int h[2] = {0, 0};
  size_t next = 0;
  long first[2] = {-1, -1};  // record of each context's word 1

  void poll(const Env& env) {
    for (; next < env.model.words.size(); ++next) {
      const nd::WordRecord& w = env.model.words[next];
      const nd::Context& x = env.model.contexts()[w.ctx];
      for (int k = 0; k < 2; ++k)
        if (w.carrier == carrier && w.word == 1 && x.sig == sig[k] && x.h == h[k] &&
            first[k] < 0)
          first[k] = static_cast<long>(next);
    }
  }
};

// Write SEARCH_CFG with a new SIDELOBE and give the model the value at the same point
void write_sidelobe(Env& env, uint8_t sidelobe) {
  env.bench.write(reg::kSearchCfg, env.glb.exclusion | (uint32_t{sidelobe} << 8) |
                                       (static_cast<uint32_t>(env.glb.noise_shift) << 16));
  env.glb.sidelobe = sidelobe;
  env.model.set_global(env.glb);
}

}  // namespace

TB_TEST(sidelobe_write, 6000000) {
  setup_block(env, 16, 1);

  // Stretch the chip so that the two word ends, one chip apart, leave room for the write
  const uint32_t capacity = 2656;
  env.set_capacity(capacity);
  const uint8_t old_sidelobe = 0x80;
  const uint8_t new_sidelobe = 0x18;
  env.set_search(0x30, old_sidelobe, 4, 1);

  // The word ends are one chip apart by design, so the model must not call them a race
  env.model.set_race_margin(0);

  // A strong context at h 61 and one 6.6 dB weaker at h 63, whose Cpre ratio of about 0.22 lies
  // between the two SIDELOBE values
  const int carrier = 3;
  const int strong_sig = 2;
  const int weak_sig = 9;
  std::vector<Lane> lanes(1);
  lanes[0].carrier = carrier;
  lanes[0].cfg = fast_config(4, 1);
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 61, strong_sig, 1.6, 300.0, 4, true));
  lanes[0].terminals.push_back(terminal_at(lanes[0].cfg, 1, 63, weak_sig, -5.0, -200.0, 4, true));
  const uint64_t chip_cycles = capacity >> lanes[0].cfg.rate;
  WordWatch watch;
  watch.carrier = carrier;
  watch.sig[0] = strong_sig;
  watch.sig[1] = weak_sig;
  watch.h[0] = 61;
  watch.h[1] = 63;
  info("CAPACITY %u, %llu cycles a chip, SIDELOBE 0x%02x until the strong word end, then 0x%02x",
       capacity, static_cast<unsigned long long>(chip_cycles), old_sidelobe, new_sidelobe);
  start_lanes(env, lanes, 7, 61);

  // Run to the model's first word end of the strong context
  uint64_t next = env.bench.now() + kServeEvery;
  for (watch.poll(env); watch.first[0] < 0; watch.poll(env)) {
    if (env.bench.axis.idle()) fatal("the strong context never ended a word in the model");
    env.bench.step();
    if (env.bench.now() >= next) {
      env.ring.service();
      next = env.bench.now() + kServeEvery;
    }
  }
  const uint64_t strong_end = env.bench.now();
  expect(watch.first[1] < 0, "model: weak context's word 1 ended before the strong one's");
  info("model: strong context ended word 1 at cycle %llu",
       static_cast<unsigned long long>(strong_end));

  // Write the new SIDELOBE six tenths of a chip after it, before the weak word end
  for (uint64_t i = 0; i < chip_cycles * 6 / 10; ++i) {
    env.bench.step();
    watch.poll(env);
  }
  write_sidelobe(env, new_sidelobe);
  watch.poll(env);
  info("SIDELOBE 0x%02x written %llu cycles after the strong word end", new_sidelobe,
       static_cast<unsigned long long>(env.bench.now() - strong_end));
  expect(watch.first[1] < 0, "model: weak context's word 1 ended before the SIDELOBE write");
  while (watch.first[1] < 0 && !env.bench.axis.idle()) {
    env.bench.step();
    watch.poll(env);
  }
  if (expect(watch.first[1] >= 0, "model: weak context never ended word 1"))
    info("model: word 1 ended at chip %llu (strong) and %llu (weak)",
         static_cast<unsigned long long>(env.model.words[watch.first[0]].end_chip),
         static_cast<unsigned long long>(env.model.words[watch.first[1]].end_chip));
  run_lanes(env, lanes);
  env.compare_reports();
  env.check_counters();

  // Per the specification the strong side keeps its old scale, so the weak context is a duplicate
  int duplicates = 0;
  for (const nd::EndingRecord& e : env.model.endings)
    if (e.carrier == carrier && e.reason == nd::Reason::kDuplicate) {
      ++duplicates;
      expect_eq(e.sig, weak_sig, "model: signature of the duplicate");
      expect_eq(e.context.words_done, 1, "model: words of the duplicate");
    }
  expect_eq(duplicates, 1, "model: duplicates on the carrier");
  int missed = 0, other = 0;
  for (const nd::EndingRecord& e : env.model.endings) {
    if (e.carrier != carrier || e.ending != nd::Ending::kReject) continue;
    if (e.reason == nd::Reason::kMissed) ++missed;
    else if (e.reason != nd::Reason::kDuplicate) ++other;
  }
  info("model rejects: 1 duplicate, %d missed (contexts of noise and of the strong preamble's "
       "sidelobes), %d of other reasons", missed, other);
  expect_eq(env.read_carrier(carrier, reg::kRejects), env.model.counters(carrier).rejects,
            "REJECTS against the model");

  // The strong preamble is reported from slot 1, the weak one found again by the slot 2 search
  bool strong_seen = false, weak_seen = false;
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    info("report %s", describe(s.words).c_str());
    if (d.carrier != carrier) continue;
    if (d.sig == strong_sig) {
      strong_seen = true;
      expect_eq(d.slot, 1, "slot of the strong report");
      expect_eq(d.ending, 1, "ending of the strong report");
    }
    if (d.sig == weak_sig) {
      weak_seen = true;
      expect_eq(d.slot, 2, "slot of the weak report, after the duplicate");
      expect_eq(d.ending, 1, "ending of the weak report");
      expect_eq(d.pw, 3, "PW of the weak report, found again in slot 2");
    }
  }
  expect(strong_seen, "no report of the strong preamble");
  expect(weak_seen, "no report of the weak preamble");
}
