// Noddy-RACH transaction-level model

#include <algorithm>
#include <iterator>

#include "nd_model.h"

namespace nd {

namespace {

int search_passes(int m) { return m == 128 ? 6 : 4; }

// Configuration in force after reset, which a secondary takes when its pair ends
CarrierConfig reset_config() {
  return CarrierConfig::from_regs(0x00001400, 0x00503030, 0x00001000, 0x30);
}

uint32_t cycles_per_chip(uint16_t capacity, int rate) {
  return std::max<uint32_t>(1, uint32_t(capacity) >> rate);
}

int64_t sign_extend12(uint32_t x) {
  int64_t v = x & 0xfff;
  if (v & 0x800) v -= 0x1000;
  return v;
}

}  // namespace

Model::Model() {
  codes_ = make_codes(glb_.gold_code);
  for (int c = 0; c < kNumCarriers; ++c) restart_carrier(c);
}

NoiseParams Model::noise_params(int c) const {
  NoiseParams p;
  p.exclusion = glb_.exclusion;
  p.floor = glb_.noise_floor;
  p.shift = glb_.noise_shift;
  p.xi_cpre = carrier_[c].cfg.xi_cpre;
  p.xi_cuw = carrier_[c].cfg.xi_cuw;
  p.xi_ver = carrier_[c].cfg.xi_ver;
  return p;
}

uint64_t Model::slot_start(const Carrier& k, uint32_t slot) const {
  return k.anchor + k.cfg.window_offset + uint64_t(slot) * uint64_t(k.cfg.nw());
}

uint64_t Model::job_due(int c, const PendingJob& job) const {
  const Carrier& k = carrier_[c];
  return job.start_chip + uint64_t(k.cfg.nw()) + kWindowChips + k.search_latency;
}

uint64_t Model::word_due(const Context& x) const {
  const uint64_t base = x.start_chip + uint64_t(x.words_done + 1) * uint64_t(x.nw);
  return base + uint64_t(x.nw) + uint64_t(x.h / 2) + 1;
}

uint32_t Model::margin_chips(int c) const {
  const uint32_t cpc = cycles_per_chip(glb_.capacity, carrier_[c].cfg.rate);
  return (race_margin_ + cpc - 1) / cpc;
}

bool Model::tomb_live(const Tombstone& t) const {
  return t.live(carrier_[t.carrier].ingress.chips());
}

std::vector<Owner> Model::owners() const {
  std::vector<Owner> list(kNumCtx + kNumTombs);
  for (int i = 0; i < kNumCtx; ++i) {
    list[i].valid = ctx_[i].live;
    list[i].carrier = ctx_[i].carrier;
    list[i].sig = ctx_[i].sig;
    list[i].pos = ctx_[i].pos;
  }
  for (int i = 0; i < kNumTombs; ++i) {
    Owner& o = list[kNumCtx + i];
    o.valid = tomb_live(tomb_[i]);
    o.carrier = tomb_[i].carrier;
    o.sig = tomb_[i].sig;
    o.pos = tomb_[i].pos;
    o.order = tomb_[i].order;
  }
  return list;
}

void Model::set_search_latency(int carrier, uint32_t chips) {
  carrier_[carrier].search_latency = chips;
  carrier_[carrier].latency_set = true;
}

uint64_t Model::search_due(int carrier) const {
  const Carrier& k = carrier_[carrier];
  const uint64_t now = ready_chips(carrier);
  uint64_t due = 0;
  for (const PendingJob& job : k.jobs) {
    if (job.start_chip + uint64_t(k.cfg.nw()) + kWindowChips <= now) due = job_due(carrier, job);
  }
  return due;
}

// Cycles of a job's passes, a pair's passes running in pass pairs
uint64_t Model::search_job_cycles(const CarrierConfig& cfg) const {
  const uint64_t branches = cfg.pair ? 2 : 1;
  return branches * uint64_t(search_passes(cfg.m())) * uint64_t(cfg.nw() + 25);
}

// Configuration

void Model::set_global(const GlobalConfig& g) {
  const bool code_changed = g.gold_code != glb_.gold_code;
  const bool enable_changed = g.enable != glb_.enable;
  glb_ = g;
  if (code_changed) codes_ = make_codes(glb_.gold_code);
  if (!code_changed && !enable_changed) return;

  // Restart every enabled carrier. A running pair restarts at its primary's next beat, and its
  // secondary follows.
  if (glb_.enable) {
    for (int c = 0; c < kNumCarriers; ++c) {
      Carrier& k = carrier_[c];
      if (!(k.running || k.cfg.enable)) continue;
      if (in_pair(c)) {
        if (!(c & 1)) k.restart_waits = true;
        continue;
      }
      restart_carrier(c);
    }
    return;
  }

  // Stop the order checks and let waiting restarts of pairs take effect, then stop every carrier
  for (PairCheck& pc : check_) pc.checking = false;
  for (int c = 0; c < kNumCarriers; c += 2) {
    Carrier& k = carrier_[c];
    if (k.restart_waits && k.commit_waits) restart_primary(c, true);
    k.restart_waits = false;
    if (carrier_[c + 1].restart_waits) restart_secondary(c + 1);
  }
  for (int c = 0; c < kNumCarriers; ++c) {
    if (carrier_[c].running) restart_carrier(c);
  }

  // Apply pending commits of carriers that no longer run
  for (int c = 0; c < kNumCarriers; ++c) {
    Carrier& k = carrier_[c];
    if (!k.pending || k.running) continue;
    if (!(c & 1) && pair_restart(c, true)) {
      restart_primary(c, true);
      continue;
    }
    k.cfg = k.pending_cfg;
    k.pending = false;
    restart_carrier(c);
  }
}

bool Model::commit(int carrier, const CarrierConfig& cfg) {
  Carrier& k = carrier_[carrier];
  if (k.pending) return false;
  if (!config_legal(cfg, carrier)) return false;

  // Refuse a commit of a secondary in or joining a pair, and a pairing commit while the
  // secondary has a commit of its own pending
  if (carrier & 1) {
    const Carrier& primary = carrier_[carrier - 1];
    if (primary.pair_active || k.pair_active || (primary.pending && primary.pending_cfg.pair)) {
      return false;
    }
  } else if (cfg.pair && carrier_[carrier + 1].pending) {
    return false;
  }

  // Check the configuration that would result, pending ones included. A secondary whose pair
  // ends is disabled.
  if (cfg.enable) {
    std::vector<CarrierConfig> next;
    for (int c = 0; c < kNumCarriers; ++c) {
      if (c == carrier) {
        next.push_back(cfg);
      } else {
        next.push_back(carrier_[c].pending ? carrier_[c].pending_cfg : carrier_[c].cfg);
      }
    }
    for (int c = 0; c < kNumCarriers; c += 2) {
      if (!next[size_t(c)].pair && carrier_[c + 1].pair_active) next[size_t(c + 1)].enable = false;
    }
    if (!admission_check(next, glb_.capacity)) return false;
  }

  // A pair that does not run restarts at its primary's next beat, or at once with CTRL.ENABLE
  // clear
  const bool pair = !(carrier & 1) && (k.cfg.pair || cfg.pair);
  if (!k.running && pair) {
    k.pending = true;
    k.pending_cfg = cfg;
    if (glb_.enable) {
      k.restart_waits = true;
      k.commit_waits = true;
    } else {
      restart_primary(carrier, true);
    }
    return true;
  }
  if (!k.running) {
    k.cfg = cfg;
    restart_carrier(carrier);
    return true;
  }
  k.pending = true;
  k.pending_cfg = cfg;
  return true;
}

bool Model::in_pair(int c) const {
  return (c & 1) ? carrier_[c].pair_active : carrier_[c].cfg.pair;
}

bool Model::pair_restart(int c, bool take_commit) const {
  const Carrier& k = carrier_[c];
  return !(c & 1) && (k.cfg.pair || (take_commit && k.pending && k.pending_cfg.pair));
}

void Model::restart_primary(int c, bool take_commit) {
  Carrier& k = carrier_[c];
  const bool pair = pair_restart(c, take_commit);
  k.restart_waits = false;
  k.commit_waits = false;
  if (take_commit && k.pending) {
    k.cfg = k.pending_cfg;
    k.pending = false;
  }
  k.pair_active = k.cfg.pair;
  restart_carrier(c);
  if (!pair) return;

  // Start the order checks from this restart beat; the secondary restarts after its next beat
  PairCheck& pc = check_[c / 2];
  pc.checking = k.cfg.pair && k.cfg.enable && glb_.enable;
  pc.n_primary = 0;
  restart_beat_ = true;
  carrier_[c + 1].restart_waits = true;
  if (!glb_.enable) restart_secondary(c + 1);
}

void Model::restart_secondary(int c) {
  Carrier& k = carrier_[c];
  const Carrier& primary = carrier_[c - 1];
  k.restart_waits = false;
  if (primary.cfg.pair) {
    k.cfg = primary.cfg;
    k.pair_active = true;
  } else {
    k.cfg = reset_config();
    k.pair_active = false;
  }
  k.pending = false;
  restart_carrier(c);
}

void Model::restart_carrier(int c) {
  Carrier& k = carrier_[c];
  const bool run = glb_.enable && k.cfg.enable;
  const Reason reason = run ? Reason::kReconfigured : Reason::kDisabled;

  // End live contexts and forget the carrier's tombstones
  for (int i = 0; i < kNumCtx; ++i) {
    if (ctx_[i].live && ctx_[i].carrier == c) end_context(i, Ending::kReject, reason, 0);
  }
  for (Tombstone& t : tomb_) {
    if (t.carrier == c) t.valid = false;
  }

  dropped_.erase(std::remove_if(dropped_.begin(), dropped_.end(),
                                [c](const Candidate& d) { return d.carrier == c; }),
                 dropped_.end());
  k.running = run;
  restarts[c].push_back(Restart{k.beats, k.cfg, run});
  k.jobs.clear();
  k.v.clear();
  k.anchor = 0;
  k.next_slot = 0;
  k.noise.restart();
  k.prev_noise.restart();
  k.noise_updated = false;
  k.last_noise_chip = 0;
  k.ingress.restart(k.cfg.agc_gain_init, k.cfg.agc_target, k.cfg.agc_freeze, k.cfg.nw());
  k.tprev = 0;
  k.tprev_before = 0;
  k.tprev_chip = 0;
  k.levels.assign(1, {0, 0});
  if (!k.latency_set) {
    const uint64_t cycles = search_job_cycles(k.cfg);
    const uint32_t cpc = cycles_per_chip(glb_.capacity, k.cfg.rate);
    k.search_latency = uint32_t((cycles + cpc - 1) / cpc);
  }
}

// Inputs

void Model::beat_tdata(int carrier, uint32_t tdata) {
  Iq x;
  x.i = int16_t(sign_extend12(tdata));
  x.q = int16_t(sign_extend12(tdata >> 16));
  beat(carrier, x);
}

void Model::beat(int carrier, const Iq& x) {
  ++beat_index_;
  if (carrier & 1) {
    beat_secondary(carrier, x);
  } else {
    beat_primary(carrier, x);
  }
}

void Model::beat_primary(int c, const Iq& x) {
  PairCheck& pc = check_[c / 2];
  const bool fail = pc.checking && pc.last == Branch::kPrimary;
  pc.last = Branch::kPrimary;

  // Take the beat, then a restart that waits for it. A restart other than a commit's keeps a
  // pending commit pending, also at the slot boundary.
  Carrier& k = carrier_[c];
  restart_beat_ = false;
  suppress_commit_ = k.restart_waits && !k.commit_waits;
  take_beat(c, x);
  suppress_commit_ = false;
  if (k.restart_waits) restart_primary(c, k.commit_waits);
  if (!restart_beat_) ++pc.n_primary;
  restart_beat_ = false;

  if (fail) {
    ++pc.order;
    pair_order_error_ = true;
  }
}

void Model::beat_secondary(int c, const Iq& x) {
  PairCheck& pc = check_[c / 2];
  bool fail = pc.checking && pc.last == Branch::kSecondary;
  pc.last = Branch::kSecondary;

  // Take the beat, then the restart that waits for it
  Carrier& k = carrier_[c];
  take_beat(c, x);
  if (k.restart_waits) {
    restart_secondary(c);
    pc.n_secondary = 0;
  } else {
    ++pc.n_secondary;
  }

  fail = fail || (pc.checking && pc.n_secondary != pc.n_primary);
  if (fail) {
    ++pc.order;
    pair_order_error_ = true;
  }
}

void Model::take_beat(int carrier, const Iq& x) {
  Carrier& k = carrier_[carrier];
  ++k.beats;
  if (!k.running) {
    ++k.counters.discards;
    return;
  }
  RingWrite write;
  const bool chip_done = k.ingress.beat(x, write);
  k.v.push_back(Cint{k.ingress.last_v_i, k.ingress.last_v_q});
  if (!chip_done) return;
  if (keep_ring_writes) ring_writes[carrier].push_back(write);
  on_chip(carrier);
}

void Model::frame_tick() {
  for (int c = 0; c < kNumCarriers; ++c) {
    Carrier& k = carrier_[c];
    if (!k.running) continue;

    // A secondary in its pair has the primary's slots
    if ((c & 1) && k.pair_active) continue;
    const uint64_t now = k.ingress.chips();
    const uint64_t next = slot_start(k, k.next_slot);
    if (now + k.cfg.window_offset != next) {
      // Drop the job of the slot in progress. An aligned tick leaves that slot in progress, so
      // the job is found by its chips and not by the slot count, which the tick restarted.
      if (!k.jobs.empty() && k.jobs.back().start_chip < now &&
          k.jobs.back().start_chip + uint64_t(k.cfg.nw()) >= now) {
        k.jobs.pop_back();
        k.counters.dropped_hyps += kNumHyps;
        k.tprev_before = k.tprev;
        k.tprev = 0;
        k.tprev_chip = now;
      }
    }
    k.anchor = now;
    k.next_slot = 0;
  }
}

// Chip events

void Model::on_chip(int c) {
  Carrier& k = carrier_[c];
  const uint64_t now = k.ingress.chips();

  // Complete the pair's due events when a secondary's chip is in
  if ((c & 1) && k.pair_active) {
    const Carrier& primary = carrier_[c - 1];
    if (primary.cfg.pair && primary.running) run_due(c - 1);
    return;
  }

  // Apply a pending commit at the slot boundary
  if (k.pending && !suppress_commit_ && now == slot_start(k, k.next_slot)) {
    if (pair_restart(c, true)) {
      restart_primary(c, true);
      return;
    }
    k.cfg = k.pending_cfg;
    k.pending = false;
    restart_carrier(c);
    return;
  }

  // Start a slot once its first chip is written
  while (now > slot_start(k, k.next_slot)) {
    PendingJob job;
    job.slot = k.next_slot;
    job.start_chip = slot_start(k, k.next_slot);
    k.jobs.push_back(job);
    ++k.next_slot;
  }
  run_due(c);
}

uint64_t Model::ready_chips(int c) const {
  // A pair's samples are in when both rings hold them
  const Carrier& k = carrier_[c];
  if ((c & 1) || !k.cfg.pair) return k.ingress.chips();
  const Carrier& secondary = carrier_[c + 1];
  if (!secondary.pair_active) return 0;
  return std::min(k.ingress.chips(), secondary.ingress.chips());
}

void Model::run_due(int c) {
  Carrier& k = carrier_[c];
  run_due_words(c);
  while (!k.jobs.empty() && ready_chips(c) >= job_due(c, k.jobs.front())) {
    run_job(c);
    run_due_words(c);
  }
  run_timeouts(c);
}

void Model::run_job(int c) {
  Carrier& k = carrier_[c];
  const PendingJob pending = k.jobs.front();
  k.jobs.pop_front();
  const NoiseParams params = noise_params(c);
  const int nw = k.cfg.nw();
  const uint64_t now = k.ingress.chips();
  const uint32_t margin = margin_chips(c);

  JobRecord job;
  job.carrier = c;
  job.slot = pending.slot;
  job.start_chip = pending.start_chip;
  job.ready_chip = now;
  job.beat = beat_index_;
  job.estimate_valid = k.noise.valid();
  job.th_cpre = k.noise.th_cpre(params);
  const size_t first = size_t(2 * pending.start_chip);
  StatGrid t = k.cfg.pair ? search_stats_pair(k.v, first, carrier_[c + 1].v, first, nw,
                                              k.cfg.m(), codes_)
                          : search_stats(k.v, first, nw, k.cfg.m(), codes_);

  // Fix the search reference at the job start
  job.begin_chip = job_begin(c, pending);
  job.tjob = job_max(t);
  job.tprev = k.tprev_chip <= job.begin_chip ? k.tprev : k.tprev_before;
  job.lmax = level_at(c, job.begin_chip);
  job.th_search = search_threshold(job.th_cpre, k.cfg.nearfar, job.tprev, job.lmax);

  // Update the estimate, then release candidates unless the job is quiet
  k.prev_noise = k.noise;
  job.quiet = k.noise.update(t, params);
  k.noise_updated = true;
  k.last_noise_chip = now;
  job.noise_after = k.noise.noise();
  if (!job.quiet) {
    job.peaks = find_peaks(t, job.th_search, job.estimate_valid, glb_.sidelobe, c, job.slot,
                           job.start_chip, nw, owners());
    search_race(c, t, job);
  }
  k.counters.dropped_cands += job.peaks.dropped;
  k.tprev_before = k.tprev;
  k.tprev = job.tjob;
  k.tprev_chip = now;

  // Flag ownership that an ending or an expiry near now could change
  for (int hit : job.peaks.owner_hits) {
    if (hit < kNumCtx) {
      if (word_due(ctx_[hit]) <= now + margin) job.race |= kRaceOwnership;
    } else if (tomb_[hit - kNumCtx].expiry <= now + margin) {
      job.race |= kRaceOwnership;
    }
  }
  for (const Candidate& cand : job.peaks.released) {
    for (const EndingRecord& e : endings) {
      if (e.carrier == c && e.sig == cand.sig && pos_distance(e.pos, cand.pos, nw) <= 2 &&
          e.chip + margin >= now && e.chip <= now) {
        job.race |= kRaceOwnership;
      }
    }
    for (const Tombstone& tb : tomb_) {
      if (tb.valid && tb.carrier == c && tb.sig == cand.sig &&
          pos_distance(tb.pos, cand.pos, nw) <= 2 && tb.expiry + margin >= now) {
        job.race |= kRaceOwnership;
      }
    }
    for (const auto& ev : evicted_) {
      const Tombstone& tb = ev.first;
      if (tb.carrier == c && tb.sig == cand.sig && pos_distance(tb.pos, cand.pos, nw) <= 2 &&
          ev.second + race_margin_ >= beat_index_) {
        job.race |= kRaceOwnership;
      }
    }
  }

  release(c, job);
  if (keep_job_stats) job.t = std::move(t);
  jobs.push_back(std::move(job));
}

uint64_t Model::job_begin(int c, const PendingJob& job) const {
  // The job starts once its samples are in, or its own passes before it completes when the
  // search latency holds other carriers' jobs too
  const Carrier& k = carrier_[c];
  const uint64_t samples_in = job.start_chip + uint64_t(k.cfg.nw()) + kWindowChips;
  const uint64_t cycles = search_job_cycles(k.cfg);
  const uint32_t cpc = cycles_per_chip(glb_.capacity, k.cfg.rate);
  const uint64_t passes = (cycles + cpc - 1) / cpc;
  const uint64_t due = job_due(c, job);
  return std::max(samples_in, due > passes ? due - passes : 0);
}

uint32_t Model::live_max(int carrier) const {
  uint32_t most = 0;
  for (const Context& x : ctx_) {
    if (x.live && x.carrier == carrier) most = std::max(most, x.live_cpre);
  }
  return most;
}

void Model::note_level(int c) {
  Carrier& k = carrier_[c];
  const uint32_t most = live_max(c);
  const uint64_t now = k.ingress.chips();
  if (!k.levels.empty() && k.levels.back().second == most) return;
  if (!k.levels.empty() && k.levels.back().first == now) {
    k.levels.back().second = most;
  } else {
    k.levels.push_back({now, most});
  }

  // Keep what the oldest pending job and the race margin can still read
  const uint64_t keep = uint64_t(4) * uint64_t(k.cfg.nw()) + k.search_latency + margin_chips(c);
  while (k.levels.size() > 2 && k.levels[1].first + keep < now) k.levels.erase(k.levels.begin());
}

uint32_t Model::level_at(int c, uint64_t chip) const {
  uint32_t level = 0;
  for (const auto& e : carrier_[c].levels) {
    if (e.first > chip) break;
    level = e.second;
  }
  return level;
}

void Model::search_race(int c, const StatGrid& t, JobRecord& job) {
  const Carrier& k = carrier_[c];
  if (k.cfg.nearfar == 0 || !job.estimate_valid) return;
  const uint64_t margin = margin_chips(c);
  const uint64_t lo = job.begin_chip > margin ? job.begin_chip - margin : 0;

  // The reference is read at the job's first statistic, a pass and the pipeline after the start
  const uint32_t cpc = cycles_per_chip(glb_.capacity, k.cfg.rate);
  const uint64_t pass_chips = (uint64_t(k.cfg.nw()) + kFirstStatCycles + cpc - 1) / cpc;
  const uint64_t hi = job.begin_chip + pass_chips + margin;

  // Values Tprev and Lmax can take when the job starts anywhere within the margin
  std::vector<uint32_t> tprevs = {job.tprev};
  if (k.tprev_chip >= lo && k.tprev_chip <= hi) tprevs = {k.tprev, k.tprev_before};
  std::vector<uint32_t> lmaxes = {level_at(c, lo)};
  for (const auto& e : k.levels) {
    if (e.first > lo && e.first <= hi) lmaxes.push_back(e.second);
  }

  // Flag the job when another threshold changes its candidates or owned cells
  std::vector<Owner> own = owners();
  for (uint32_t tp : tprevs) {
    for (uint32_t lm : lmaxes) {
      const uint32_t th = search_threshold(job.th_cpre, k.cfg.nearfar, tp, lm);
      if (th == job.th_search) continue;
      const PeakResult other = find_peaks(t, th, true, glb_.sidelobe, c, job.slot,
                                          job.start_chip, k.cfg.nw(), own);
      std::vector<std::pair<int, int>> mine;
      std::vector<std::pair<int, int>> theirs;
      for (const Candidate& x : job.peaks.released) mine.push_back({x.h, x.sig});
      for (const Candidate& x : other.released) theirs.push_back({x.h, x.sig});
      const size_t hits = std::max(job.peaks.owner_hits.size(), other.owner_hits.size()) -
                          std::min(job.peaks.owner_hits.size(), other.owner_hits.size());
      if (mine == theirs && other.dropped == job.peaks.dropped && hits == 0) continue;
      std::sort(mine.begin(), mine.end());
      std::sort(theirs.begin(), theirs.end());
      std::vector<std::pair<int, int>> changed;
      std::set_symmetric_difference(mine.begin(), mine.end(), theirs.begin(), theirs.end(),
                                    std::back_inserter(changed));
      job.race |= kRaceSearch;
      job.search_moves = std::max(job.search_moves, uint32_t(changed.size() + hits));
    }
  }
}

void Model::release(int c, JobRecord& job) {
  if (job.quiet) return;

  // Renew each owning tombstone once, with the chip count at the release
  std::vector<int> entries;
  std::vector<uint64_t> orders;
  for (size_t i = 0; i < job.peaks.owner_hits.size(); ++i) {
    const int hit = job.peaks.owner_hits[i];
    if (hit < kNumCtx) continue;
    entries.push_back(hit - kNumCtx);
    orders.push_back(i < job.peaks.owner_orders.size() ? job.peaks.owner_orders[i]
                                                       : tomb_[hit - kNumCtx].order);
  }
  renew_tombs(tomb_, entries, orders, carrier_[c].ingress.chips());

  for (const Candidate& cand : job.peaks.released) allocate(c, cand, job);
  if (job.race & kRaceContext) flag_job_contexts(job);
}

void Model::flag_job_contexts(const JobRecord& job) {
  for (Context& x : ctx_) {
    if (x.live && x.carrier == job.carrier && x.slot == job.slot &&
        x.start_chip == job.start_chip) {
      x.race |= kRaceContext;
    }
  }
}

uint32_t Model::displace_race(int chosen) const {
  // A word end near now at or below the chosen number can change which context is displaceable
  for (int j = 0; j <= chosen; ++j) {
    const Context& x = ctx_[j];
    if (!x.live) continue;
    const uint64_t now = carrier_[x.carrier].ingress.chips();
    const uint64_t margin = margin_chips(x.carrier);
    const uint64_t next = word_due(x);
    if (next <= now + margin) return kRaceContext;
    if (x.words_done >= 1 && next - uint64_t(x.nw) + margin >= now) return kRaceContext;
  }
  return kRaceNone;
}

void Model::flag_recent_releases() {
  // Releases of other carriers within the margin can take the last contexts in either order
  for (auto j = jobs.rbegin(); j != jobs.rend() && j->beat + race_margin_ >= beat_index_; ++j) {
    if (j->peaks.released.empty()) continue;
    j->race |= kRaceContext;
    flag_job_contexts(*j);
  }
}

void Model::allocate(int c, const Candidate& cand, JobRecord& job) {
  Carrier& k = carrier_[c];

  const bool paired = k.cfg.pair;
  const int need = paired ? 2 : 1;

  // A context that ended within the margin may still be busy in the block
  if (any_end_ && beat_index_ <= last_end_beat_ + race_margin_) {
    int free = kMaxWeight - live_weight(ctx_);
    for (auto e = endings.rbegin(); e != endings.rend() && e->beat + race_margin_ >= beat_index_;
         ++e)
      free -= context_weight(e->context);
    if (free < need) job.race |= kRaceContext;
  }

  // Take a free context within the live weight, displacing contexts until the candidate fits
  const Allocation a = choose_by_weight(ctx_, paired);
  const int i = a.ctx;
  if (i < 0) {
    ++k.counters.dropped_cands;
    dropped_.push_back(cand);
    job.race |= kRaceContext;
    flag_recent_releases();
    return;
  }
  if (!a.displaced.empty()) {
    flag_recent_releases();
    const uint32_t race = displace_race(*std::max_element(a.displaced.begin(), a.displaced.end()));
    job.race |= race;
    for (int d : a.displaced) end_context(d, Ending::kReject, Reason::kDisplaced, race);
  }

  Context x;
  x.live = true;
  x.carrier = c;
  x.sig = cand.sig;
  x.h = cand.h;
  x.slot = cand.slot;
  x.start_chip = cand.start_chip;
  x.created_chip = k.ingress.chips();
  x.pos = cand.pos;
  x.nw = k.cfg.nw();
  x.m = k.cfg.m();
  x.r = k.cfg.r;
  x.nmd = k.cfg.nmd;
  x.paired = paired;
  x.race = job.race & kRaceSearch;
  set_cpre_level(x, cand.t, k.cfg.nearfar);
  ctx_[i] = x;
  note_level(c);
}

void Model::run_due_words(int c) {
  const uint64_t now = ready_chips(c);
  for (;;) {
    // Take the earliest word end that is due, lower context first
    int best = -1;
    uint64_t best_due = 0;
    for (int i = 0; i < kNumCtx; ++i) {
      const Context& x = ctx_[i];
      if (!x.live || x.carrier != c || x.words_done >= x.r) continue;
      const uint64_t due = word_due(x);
      if (due > now) continue;
      if (best < 0 || due < best_due) {
        best = i;
        best_due = due;
      }
    }
    if (best < 0) return;
    run_word(best);
  }
}

void Model::run_word(int i) {
  Context& x = ctx_[i];
  const int c = x.carrier;
  Carrier& k = carrier_[c];
  const NoiseParams params = noise_params(c);
  const uint64_t now = k.ingress.chips();
  const uint32_t margin = margin_chips(c);
  const int w = x.words_done + 1;
  const uint64_t base = x.start_chip + uint64_t(w) * uint64_t(x.nw);

  WordRecord rec;
  rec.ctx = i;
  rec.carrier = c;
  rec.word = w;
  rec.end_chip = now;
  const size_t first = size_t(2 * base);
  rec.stats = x.paired ? word_stats_pair(k.v, first, carrier_[c + 1].v, first, x.h, x.sig, x.nw,
                                         x.m, codes_)
                       : word_stats(k.v, first, x.h, x.sig, x.nw, x.m, codes_);
  rec.th_cpre = k.noise.th_cpre(params);
  rec.th_cuw = k.noise.th_cuw(params);
  rec.th_ver = k.noise.th_ver(params);

  // Decide with the thresholds before the latest update too when it is close. Those rules run
  // on a copy, because only the decision under the thresholds in force updates the context.
  const bool update_close = k.noise_updated && now <= k.last_noise_chip + margin;
  WordDecision other;
  if (update_close) {
    Context alt = x;
    other = apply_word_rules(alt, w, rec.stats, k.prev_noise.th_ver(params),
                             k.prev_noise.th_cuw(params), k.prev_noise.th_cpre(params),
                             glb_.sidelobe, k.cfg.nearfar);
  }

  // Apply the word rules
  const uint32_t old_level = x.live_cpre;
  rec.decision = apply_word_rules(x, w, rec.stats, rec.th_ver, rec.th_cuw, rec.th_cpre,
                                  glb_.sidelobe, k.cfg.nearfar);
  const WordDecision& mine = rec.decision;
  const bool ending = mine.ended && mine.ending != Ending::kReject;
  if (update_close && (mine.ended != other.ended || mine.ending != other.ending ||
                       mine.passed != other.passed)) {
    rec.race |= kRaceThreshold;
  }
  if (!k.jobs.empty() && job_due(c, k.jobs.front()) <= now + margin) rec.race |= kRaceThreshold;
  if (uint64_t(x.created_chip) + uint64_t(x.r + 1) * uint64_t(x.nw) <= now + margin) {
    rec.race |= kRaceTimeout;
  }

  // A weaker or stronger neighbour of another signature whose word end is near can meet the
  // convergence check in either order
  const uint64_t cpre = rec.stats.cpre();
  for (int j = 0; j < kNumCtx; ++j) {
    const Context& y = ctx_[j];
    if (j == i || !y.live || y.carrier != c || y.sig == x.sig) continue;
    if (pos_distance(y.pos, x.pos, x.nw) > 2) continue;
    const uint64_t next = word_due(y);
    const uint64_t last = next - uint64_t(y.nw);
    if (next > now + margin && (y.words_done == 0 || last + margin < now)) continue;
    const uint64_t theirs = y.last_cpre;
    const bool apart = y.words_done == 0 ? cpre <= rec.th_ver
                                         : 2 * std::min(cpre, theirs) < std::max(cpre, theirs);
    if (!apart) continue;

    // Either context may survive or end by the order, so both reports inherit the flag
    rec.race |= kRaceConverge;
    x.race |= kRaceConverge;
    ctx_[j].race |= kRaceConverge;
  }

  // Check the neighbours with the levels before and after the word
  rec.race |= nearfar_race(i, old_level, ending);

  // Turn a PTI or MDP ending below a neighbour's near-far value into a near-far reject
  if (ending && k.cfg.nearfar != 0 && nearfar_turned(i)) {
    rec.decision.ending = Ending::kReject;
    rec.decision.reason = Reason::kNearFar;
  }
  words.push_back(rec);
  if (rec.decision.ended) {
    end_context(i, rec.decision.ending, rec.decision.reason, rec.race);
    return;
  }
  note_level(c);

  // Resolve convergence with the other live contexts of the carrier
  for (int j = 0; j < kNumCtx; ++j) {
    if (j == i || !ctx_[j].live || ctx_[j].carrier != c) continue;
    const int weaker = converge(ctx_[i], i, ctx_[j], j);
    if (weaker < 0) continue;
    end_context(weaker, Ending::kReject, Reason::kDuplicate, rec.race);
    if (weaker == i) return;
  }
  run_nearfar(i, rec.race);
}

void Model::run_nearfar(int i, uint32_t race) {
  // Compare the context with every live one of its carrier, then end all that fall below
  std::vector<int> below;
  bool self = false;
  for (int j = 0; j < kNumCtx; ++j) {
    if (j == i) continue;
    const int ends = nearfar_check(ctx_[i], ctx_[j]);
    self = self || (ends & 1);
    if (ends & 2) below.push_back(j);
  }
  if (self) below.push_back(i);
  std::sort(below.begin(), below.end());
  for (int j : below) end_context(j, Ending::kReject, Reason::kNearFar, race);
}

bool Model::nearfar_turned(int i) const {
  for (int j = 0; j < kNumCtx; ++j) {
    if (j != i && nearfar_turns_ending(ctx_[i], ctx_[j])) return true;
  }
  return false;
}

uint32_t Model::nearfar_race(int i, uint32_t old_level, bool ending) {
  Context& x = ctx_[i];
  const int c = x.carrier;
  const uint16_t nearfar = carrier_[c].cfg.nearfar;
  if (nearfar == 0) return kRaceNone;
  const uint64_t now = carrier_[c].ingress.chips();
  const uint64_t margin = margin_chips(c);

  // The word rules have run, so the context holds the level after the word. An ending word
  // leaves it unchanged.
  const uint32_t new_level = x.live_cpre;

  // A check between two levels that a change by half either way could turn
  auto rejects = [&](uint64_t a, uint64_t b) {
    return a < nearfar_scale(uint32_t(b), nearfar) || b < nearfar_scale(uint32_t(a), nearfar);
  };
  auto close = [&](uint64_t a, uint64_t b) {
    const uint64_t lo = std::min(a, b);
    const uint64_t scaled = nearfar_scale(uint32_t(std::max(a, b)), nearfar);
    return 2 * lo < 3 * scaled && 3 * lo >= 2 * scaled;
  };

  uint32_t race = kRaceNone;
  for (int j = 0; j < kNumCtx; ++j) {
    Context& y = ctx_[j];
    if (j == i || !y.live || y.carrier != c) continue;
    if (pos_distance(x.pos, y.pos, x.nw) > kNearFarSpan) continue;
    const uint64_t next = word_due(y);
    const bool pending = y.words_done < y.r && next <= now + margin;
    const uint64_t last = next - uint64_t(y.nw);
    const bool recent = y.words_done >= 1 && last <= now && last + margin >= now;
    const bool created = y.words_done == 0 && y.created_chip + margin >= now;
    bool flag = false;
    if (created) {
      flag = ending ? new_level < nearfar_scale(y.live_cpre, nearfar)
                    : rejects(new_level, y.live_cpre);
    }
    if (pending || recent) {
      flag = flag || close(old_level, y.live_cpre) || close(new_level, y.live_cpre);
    }
    if (pending && y.words_done + 1 >= y.r) flag = flag || rejects(new_level, y.live_cpre);
    if (!flag) continue;
    race |= kRaceConverge;
    x.race |= kRaceConverge;
    y.race |= kRaceConverge;
  }

  // A context that ended near now could still have been live for this check
  for (auto e = endings.rbegin(); e != endings.rend() && e->beat + race_margin_ >= beat_index_;
       ++e) {
    if (e->carrier != c || e->ctx == i || e->context.words_done < 1) continue;
    if (pos_distance(x.pos, e->pos, x.nw) > kNearFarSpan) continue;
    const uint32_t level = e->context.live_cpre;
    const bool reported = e->ending != Ending::kReject;
    if (new_level < nearfar_scale(level, nearfar) ||
        (!ending && reported && rejects(new_level, level))) {
      race |= kRaceConverge;
      x.race |= kRaceConverge;
    }
  }
  return race;
}

void Model::run_timeouts(int c) {
  const uint64_t now = carrier_[c].ingress.chips();
  for (int i = 0; i < kNumCtx; ++i) {
    const Context& x = ctx_[i];
    if (!x.live || x.carrier != c) continue;
    if (now >= x.created_chip + uint64_t(x.r + 1) * uint64_t(x.nw)) {
      end_context(i, Ending::kReject, Reason::kTimeout, kRaceTimeout);
    }
  }
}

void Model::end_context(int i, Ending e, Reason reason, uint32_t race) {
  Context& x = ctx_[i];
  const int c = x.carrier;
  Carrier& k = carrier_[c];
  const uint64_t now = k.ingress.chips();
  const uint32_t margin = margin_chips(c);
  x.live = false;
  note_level(c);

  EndingRecord rec;
  rec.ctx = i;
  rec.beat = beat_index_;
  rec.carrier = c;
  rec.sig = x.sig;
  rec.pos = x.pos;
  rec.chip = now;
  rec.ending = e;
  rec.reason = reason;
  rec.context = x;
  rec.race = race;
  endings.push_back(rec);
  any_end_ = true;
  last_end_beat_ = beat_index_;

  if (e == Ending::kReject) {
    ++k.counters.rejects;
    return;
  }
  if (e == Ending::kPti) {
    ++k.counters.detects;
  } else {
    ++k.counters.mdps;
  }

  // Leave a tombstone in a free entry, or in the earliest placed when none is free
  uint64_t chips[kNumCarriers];
  for (int n = 0; n < kNumCarriers; ++n) chips[n] = carrier_[n].ingress.chips();
  const int entry = tomb_entry(tomb_, chips);
  Tombstone& tb = tomb_[entry];

  // A replaced tombstone may be hit or missed by a search job of its carrier near now
  if (tb.live(chips[tb.carrier])) {
    evicted_.erase(std::remove_if(evicted_.begin(), evicted_.end(),
                                  [&](const std::pair<Tombstone, uint64_t>& ev) {
                                    return ev.second + race_margin_ < beat_index_;
                                  }),
                   evicted_.end());
    evicted_.push_back({tb, beat_index_});
    for (auto j = jobs.rbegin(); j != jobs.rend() && j->beat + race_margin_ >= beat_index_; ++j) {
      if (j->carrier != tb.carrier) continue;
      for (int hit : j->peaks.owner_hits)
        if (hit == kNumCtx + entry) j->race |= kRaceOwnership;
    }
  }
  tb.valid = true;
  tb.carrier = c;
  tb.sig = x.sig;
  tb.pos = x.pos;
  tb.expiry = now + 2 * uint64_t(x.nw);
  tb.created = x.created_chip;
  tb.order = tomb_order_++;
  tb.nw = x.nw;
  tb.r = x.r;

  // Assemble the report
  ReportRecord rep;
  rep.fields = ending_report(x, e, k.noise.noise(), seq_++);
  rep.words = pack_report(rep.fields);
  rep.ctx = i;
  rep.chip = now;
  rep.beat = beat_index_;
  rep.race = race & (kRaceThreshold | kRaceTimeout | kRaceConverge);
  rep.race |= x.race & (kRaceContext | kRaceConverge | kRaceSearch);

  // A preamble found again after its candidate was dropped could have had a context earlier
  for (const Candidate& d : dropped_) {
    if (d.carrier == c && d.sig == x.sig && pos_distance(d.pos, x.pos, x.nw) <= 2) {
      rep.race |= kRaceContext;
    }
  }
  if (k.noise_updated && now <= k.last_noise_chip + margin) rep.race |= kRaceNoise;
  if (!k.jobs.empty() && job_due(c, k.jobs.front()) <= now + margin) rep.race |= kRaceNoise;
  if (!reports.empty() && reports.back().beat + race_margin_ >= beat_index_) {
    rep.race |= kRaceOrder;
    reports.back().race |= kRaceOrder;
  }
  reports.push_back(rep);
}

}  // namespace nd
