// End-to-end scenario helpers

#include "tb_scenario.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace tb {

uint32_t admitting_capacity(const std::vector<Lane>& lanes, const std::vector<uint32_t>& list) {
  std::vector<nd::CarrierConfig> set(kCarriers);
  for (nd::CarrierConfig& c : set) c.enable = false;
  for (const Lane& lane : lanes) set[lane.carrier] = lane.cfg;
  for (uint32_t capacity : list)
    if (nd::admission_check(set, static_cast<uint16_t>(capacity))) return capacity;
  return 0;
}

uint64_t slot_start(const nd::CarrierConfig& cfg, uint32_t slot) {
  return cfg.window_offset + uint64_t{slot} * static_cast<uint64_t>(cfg.nw());
}

nd::Terminal terminal_at(const nd::CarrierConfig& cfg, uint32_t slot, double h, int sig,
                         double ec_n0_db, double freq_hz, int words, bool cuw) {
  return terminal_at_chip(slot_start(cfg, slot), h, sig, ec_n0_db, freq_hz, words, cuw);
}

nd::Terminal terminal_at_chip(uint64_t slot_chip, double h, int sig, double ec_n0_db,
                              double freq_hz, int words, bool cuw) {
  nd::Terminal t;
  t.sig = sig;
  t.start_half = 2.0 * static_cast<double>(slot_chip) + h;
  t.ec_n0_db = ec_n0_db;
  t.freq_hz = freq_hz;
  t.phase = 0.3 * sig;
  t.words = words;
  t.cuw = cuw;
  return t;
}

void setup_block(Env& env, uint32_t ring_size, uint32_t coal_count) {
  env.power_on();
  env.set_capacity(env.capacity);
  env.ring.setup(0x0000004500001000ull, ring_size);
  env.bench.write(reg::kCoalCount, coal_count);
}

void recommend_nearfar(std::vector<Lane>& lanes) {
  for (Lane& lane : lanes) lane.nearfar = recommended_nearfar(lane.cfg);
}

void start_pair_lane(Env& env, const Lane& lane, const nd::ChannelConfig& ch, uint64_t chips,
                     uint64_t first) {
  const int primary = lane.carrier;
  const int secondary = primary + 1;
  auto& streams = env.bench.axis.streams;
  expect(primary % 2 == 0, "pair lane on odd carrier %d", primary);
  expect_eq(streams[primary].tdata.size(), streams[secondary].tdata.size(),
            "beats queued on the two branches before a pair lane");

  // The pair restarts after the primary's first beat, so lead both branches with one beat and
  // place the terminals from the beat after it
  env.bench.axis.append(primary, {0});
  env.bench.axis.append(secondary, {0});

  // Place each terminal on both branches, on the primary's stream for the checks
  nd::DualChannel channel(ch);
  double offset = static_cast<double>(streams[primary].tdata.size());
  for (size_t n = 0; n < lane.terminals.size(); ++n) {
    const nd::Terminal& t = lane.terminals[n];
    nd::BranchGains g;
    if (n < lane.gains.size()) {
      g = lane.gains[n];
      channel.add(t, g);
    } else {
      g = channel.add(t, lane.split);
    }
    nd::Terminal in_stream = t;
    in_stream.start_half += offset;
    env.placed.push_back({primary, in_stream});
    info("carrier %d pair sig %d: branch levels %.1f dB and %.1f dB", primary, t.sig,
         t.ec_n0_db + 20.0 * std::log10(std::abs(g.gain[0]) + 1e-30),
         t.ec_n0_db + 20.0 * std::log10(std::abs(g.gain[1]) + 1e-30));
  }

  // Queue both branches alike and keep their beats in pair order
  std::vector<nd::Iq> first_branch, second_branch;
  channel.next(2 * chips, first_branch, second_branch);
  env.bench.axis.order_pair(primary / 2, true);
  env.stream(primary, first_branch, first);
  env.stream(secondary, second_branch, first + lane.secondary_lag);
  info("carriers %d and %d paired: %zu terminals, %llu chips", primary, secondary,
       lane.terminals.size(), static_cast<unsigned long long>(chips));
}

void start_lanes(Env& env, std::vector<Lane>& lanes, uint32_t slots, uint64_t seed,
                 uint32_t extra_chips) {
  for (Lane& lane : lanes) {
    expect_eq(env.commit(lane.carrier, lane.cfg, lane.nearfar), 0, "lane commit");
  }
  env.set_ctrl(true, true);
  env.bench.run(16);
  uint64_t start = env.bench.now();
  for (Lane& lane : lanes) {
    const nd::CarrierConfig& cfg = lane.cfg;
    nd::ChannelConfig ch;
    ch.chip_rate = 1.28e6 * (1 << cfg.rate);
    ch.noise_rms = kNoiseRms;
    ch.noise = lane.noise;
    ch.gold_code = env.glb.gold_code;
    ch.nw = cfg.nw();
    ch.seed = seed * 1000 + static_cast<uint64_t>(lane.carrier);
    uint64_t chips = slot_start(cfg, lane.slots ? lane.slots : slots) + extra_chips;
    uint64_t first = start + 3 * static_cast<uint64_t>(lane.carrier) + lane.delay;
    if (cfg.pair) {
      start_pair_lane(env, lane, ch, chips, first);
      continue;
    }
    nd::Channel channel(ch);
    double offset = static_cast<double>(env.bench.axis.streams[lane.carrier].tdata.size());
    for (const nd::Terminal& t : lane.terminals) {
      channel.add(t);
      nd::Terminal in_stream = t;
      in_stream.start_half += offset;
      env.placed.push_back({lane.carrier, in_stream});
    }
    std::vector<nd::Iq> samples = channel.next(2 * chips);
    env.stream(lane.carrier, samples, first);
    info("carrier %d: %zu terminals, %u slots, %llu chips", lane.carrier, lane.terminals.size(),
         lane.slots ? lane.slots : slots, static_cast<unsigned long long>(chips));
  }
}

void extend_stream_end(Env& env, int carrier, bool noise, uint64_t noise_seed) {
  if (env.model.pending(carrier)) return;
  const uint64_t chips = env.model.chips(carrier);
  const uint64_t due = env.model.search_due(carrier);
  if (due <= chips) return;

  // Pace from now a stream that ran out more than a chip ago, so that the chips keep their rate
  auto& stream = env.bench.axis.streams[carrier];
  const uint64_t now = env.bench.now();
  if (stream.num != 0 && stream.due(stream.next) + 2 * stream.num / stream.den < now)
    env.bench.axis.pace(carrier, now, stream.num, stream.den / 2);

  // Queue the noise, on both branches of a pair in pair order
  const nd::CarrierConfig& cfg = env.model.config(carrier);
  nd::ChannelConfig ch;
  ch.chip_rate = 1.28e6 * (1 << cfg.rate);
  ch.noise_rms = kNoiseRms;
  ch.noise = noise;
  ch.gold_code = env.glb.gold_code;
  ch.nw = cfg.nw();
  ch.seed = noise_seed;
  if (cfg.pair && carrier % 2 == 0 && env.bench.axis.pairs[carrier / 2].on) {
    auto& secondary = env.bench.axis.streams[carrier + 1];
    const uint64_t secondary_due = secondary.due(secondary.next);
    if (secondary.num != 0 && secondary_due + 2 * secondary.num / secondary.den < now)
      env.bench.axis.pace(carrier + 1, now, secondary.num, secondary.den / 2);
    nd::DualChannel channel(ch);
    std::vector<nd::Iq> first_branch, second_branch;
    channel.next(2 * (due - chips), first_branch, second_branch);
    env.bench.axis.append(carrier, to_tdata(first_branch));
    env.bench.axis.append(carrier + 1, to_tdata(second_branch));
  } else {
    nd::Channel channel(ch);
    env.bench.axis.append(carrier, to_tdata(channel.next(2 * (due - chips))));
  }
  info("carrier %d: stream extended by %llu chips to chip %llu, where the model completes the "
       "search job whose samples are in",
       carrier, static_cast<unsigned long long>(due - chips),
       static_cast<unsigned long long>(due));

  // A latency of a word or more also brings in the next job's samples
  if (env.model.search_latency(carrier) >= static_cast<uint32_t>(cfg.nw()))
    info("carrier %d: search latency of %u chips, so only the block completes the next job",
         carrier, env.model.search_latency(carrier));
}

void stream_lanes(Env& env, const std::vector<Lane>& lanes, const std::function<void()>& step) {
  std::vector<bool> ended(lanes.size(), false);
  for (;;) {
    for (size_t n = 0; n < lanes.size(); ++n) {
      const int c = lanes[n].carrier;
      if (ended[n] || env.bench.axis.streams[c].pending()) continue;
      ended[n] = true;
      extend_stream_end(env, c, lanes[n].noise, env.seed * 1000 + 900 + static_cast<uint64_t>(c));
    }
    if (env.bench.axis.idle()) return;
    step();
  }
}

void run_lanes(Env& env, const std::vector<Lane>& lanes, const std::function<void()>& before_stop) {
  constexpr uint64_t serve_every = 3000;

  // Stream every lane, serving the ring
  uint64_t next_serve = env.bench.now() + serve_every;
  stream_lanes(env, lanes, [&] {
    env.bench.step();
    if (env.bench.now() >= next_serve) {
      env.ring.service();
      next_serve = env.bench.now() + serve_every;
    }
  });

  // Let the last words and reports finish before the carriers stop
  uint64_t tail = 0;
  for (const Lane& lane : lanes) tail = std::max(tail, word_cycles(env, lane.cfg));
  env.run(tail / 4 + 20000, serve_every);
  if (before_stop) before_stop();
  env.set_ctrl(false, true);
  env.run(8000, serve_every);
  env.ring.service();
  info("traffic done");
}

uint64_t word_cycles(const Env& env, const nd::CarrierConfig& cfg) {
  return static_cast<uint64_t>(cfg.nw()) * env.capacity / (1u << cfg.rate);
}

void check_truth(Env& env, const std::vector<Truth>& truth) {
  for (const Truth& t : truth) {
    const nd::CarrierConfig& cfg = env.cfg[t.carrier];
    int nw = cfg.nw();
    double exact = 2.0 * static_cast<double>(slot_start(cfg, t.slot)) + t.h;
    uint32_t pos = static_cast<uint32_t>(std::llround(exact)) & static_cast<uint32_t>(2 * nw - 1);
    const SeenReport* found = nullptr;
    for (const SeenReport& s : env.ring.seen) {
      Report d = decode(s.words);
      uint32_t dist = (d.pos - pos) & static_cast<uint32_t>(2 * nw - 1);
      dist = std::min<uint32_t>(dist, static_cast<uint32_t>(2 * nw) - dist);
      if (d.carrier == t.carrier && d.sig == t.sig && d.slot == t.slot && dist <= 1) found = &s;
    }
    if (t.ending == 0) {
      expect(found == nullptr, "carrier %d sig %d: report where none is expected", t.carrier,
             t.sig);
      continue;
    }
    if (!expect(found != nullptr, "carrier %d sig %d h %.2f: no report", t.carrier, t.sig, t.h))
      continue;
    Report d = decode(found->words);
    expect_eq(d.ending, t.ending, "report ending against the terminal");
    expect_eq(d.slot, t.slot, "report slot against the terminal");
    expect_eq(d.m_code, cfg.m_code, "report M code");
    // The timing names the leading edge of the first chip
    double timing = 64.0 * t.h;
    expect(std::fabs(d.timing - timing) <= 24.0, "carrier %d: timing %d, terminal at %.1f",
           t.carrier, d.timing, timing);
    double full = 1.28e6 * (1 << cfg.rate) / (2.0 * cfg.m());
    double freq = t.freq_hz / full * 32768.0;
    double err = std::fabs(d.freq - freq);
    err = std::min(err, 65536.0 - err);
    expect(err <= 1600.0, "carrier %d: frequency %d, terminal at %.0f (%.0f Hz)", t.carrier,
           d.freq, freq, t.freq_hz);
  }
}

void finish(Env& env, const std::vector<Truth>& truth) {
  env.compare_reports();
  env.check_counters();
  check_truth(env, truth);
}

Latency measure_latency(Env& env, const std::vector<Lane>& lanes, uint64_t limit) {
  Latency result;
  double sum = 0;
  for (const SeenReport& s : env.ring.seen) {
    Report d = decode(s.words);
    const nd::CarrierConfig& cfg = env.cfg[d.carrier];
    uint64_t nw = static_cast<uint64_t>(cfg.nw());

    // Recover h from the position, then the last late-hypothesis sample of verification word R,
    // counting beats from the carrier's latest running restart
    uint64_t begin = 0;
    for (const Epoch& e : env.epochs(d.carrier))
      if (e.running) begin = e.begin;
    uint64_t start = slot_start(cfg, d.slot);
    uint64_t h = (d.pos - 2 * start) & (2 * nw - 1);
    uint64_t last = begin + 2 * (start + static_cast<uint64_t>(cfg.r + 1) * nw) + h;

    // A PTI ending of a known terminal counts from the end of its own CUW
    for (const Lane& lane : lanes) {
      if (lane.carrier != d.carrier || d.ending != 1) continue;
      for (const nd::Terminal& t : lane.terminals) {
        double end = t.start_half + 2.0 * static_cast<double>((t.words + 1) * nw);
        uint64_t cuw_end = begin + static_cast<uint64_t>(std::ceil(end));
        uint64_t tpos = static_cast<uint64_t>(std::llround(t.start_half)) & (2 * nw - 1);
        uint64_t dist = (d.pos - tpos) & (2 * nw - 1);
        dist = std::min(dist, 2 * nw - dist);
        if (t.sig == d.sig && t.cuw && dist <= 1) last = cuw_end;
      }
    }
    const auto& taken = env.bench.axis.streams[d.carrier].taken;
    if (!expect(last < taken.size(), "report of carrier %d before its last sample", d.carrier))
      continue;
    uint64_t last_cycle = taken[last];

    // A pair's last sample is the secondary's beat of that instant
    if (d.pair) {
      const auto& second = env.bench.axis.streams[d.carrier + 1].taken;
      if (!expect(last < second.size(), "pair report of carrier %d before its secondary's last "
                  "sample", d.carrier))
        continue;
      last_cycle = std::max(last_cycle, second[last]);
    }
    if (!expect(s.bresp_cycle > last_cycle, "report of carrier %d answered before its last sample",
                d.carrier))
      continue;
    uint64_t latency = s.bresp_cycle - last_cycle;
    sum += static_cast<double>(latency);
    ++result.count;
    result.worst = std::max(result.worst, latency);
    info("latency carrier %d%s sig %d %s: %llu cycles (%.2f us)", d.carrier, d.pair ? " pair" : "",
         d.sig, d.ending == 1 ? "PTI" : "MDP", static_cast<unsigned long long>(latency),
         latency / 425.0);
    expect(latency <= limit, "report latency %llu cycles over %llu",
           static_cast<unsigned long long>(latency), static_cast<unsigned long long>(limit));
  }
  if (result.count) result.mean = sum / static_cast<double>(result.count);
  return result;
}

}  // namespace tb
