// SIDELOBE written between the word ends of two converging contexts

#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"

using namespace tb;

namespace {

constexpr uint64_t kServeEvery = 3000;

// First model word record of a carrier, signature and word at or after an index, or -1
long find_word(const Env& env, size_t from, int carrier, int sig, int word) {
  for (size_t i = from; i < env.model.words.size(); ++i) {
    const nd::WordRecord& w = env.model.words[i];
    if (w.carrier == carrier && w.word == word && env.model.contexts()[w.ctx].sig == sig)
      return static_cast<long>(i);
  }
  return -1;
}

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
  info("CAPACITY %u, %llu cycles a chip, SIDELOBE 0x%02x until the strong word end, then 0x%02x",
       capacity, static_cast<unsigned long long>(chip_cycles), old_sidelobe, new_sidelobe);
  start_lanes(env, lanes, 7, 61);

  // Run to the model's first word end of the strong context
  uint64_t next = env.bench.now() + kServeEvery;
  while (find_word(env, 0, carrier, strong_sig, 1) < 0) {
    if (env.bench.axis.idle()) fatal("the strong context never ended a word in the model");
    env.bench.step();
    if (env.bench.now() >= next) {
      env.ring.service();
      next = env.bench.now() + kServeEvery;
    }
  }
  const uint64_t strong_end = env.bench.now();
  expect(find_word(env, 0, carrier, weak_sig, 1) < 0,
         "model: weak context's word 1 ended before the strong one's");
  info("model: strong context ended word 1 at cycle %llu",
       static_cast<unsigned long long>(strong_end));

  // Write the new SIDELOBE six tenths of a chip after it, before the weak word end
  env.bench.run(chip_cycles * 6 / 10);
  write_sidelobe(env, new_sidelobe);
  info("SIDELOBE 0x%02x written %llu cycles after the strong word end", new_sidelobe,
       static_cast<unsigned long long>(env.bench.now() - strong_end));
  expect(find_word(env, 0, carrier, weak_sig, 1) < 0,
         "model: weak context's word 1 ended before the SIDELOBE write");

  run_lanes(env, lanes);
  long weak_word = find_word(env, 0, carrier, weak_sig, 1);
  if (expect(weak_word >= 0, "model: weak context never ended word 1"))
    info("model: weak context ended word 1 at chip %llu",
         static_cast<unsigned long long>(env.model.words[static_cast<size_t>(weak_word)].end_chip));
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
  expect_eq(env.read_carrier(carrier, reg::kRejects), 1, "REJECTS: the weak duplicate");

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
    }
  }
  expect(strong_seen, "no report of the strong preamble");
  expect(weak_seen, "no report of the weak preamble");
}
