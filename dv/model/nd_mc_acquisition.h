// Controller of the Monte Carlo studies

#ifndef ND_MC_ACQUISITION_H
#define ND_MC_ACQUISITION_H

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "nd_model.h"

namespace nd {

// Word length, segment and preamble of the carrier a study follows
struct StudyCarrier {
  int nw = 4096;
  int m = 256;
  int r = 8;
  uint64_t base_chip = 8;
  uint8_t sidelobe = 0x40;
  double chip_rate = 5.12e6;

  uint64_t slot_chip(int slot) const { return base_chip + uint64_t(slot) * uint64_t(nw); }

  uint32_t position(int slot, int h) const {
    return uint32_t((2 * slot_chip(slot) + uint64_t(h)) % uint64_t(2 * nw));
  }

  // Search latency of the block model, passes at one carrier's share of the clock
  uint64_t search_latency() const {
    const uint64_t cycles = uint64_t(std::lround(83.0 * 5.12e6 / chip_rate));
    return (4 * (uint64_t(nw) + 25) + cycles - 1) / cycles;
  }
};

// Ending guard, a study option that the specification does not have. A PTI or MDP ending is
// turned into a reject when the context's level is below ratio/256 of the level of another
// live context of the carrier, or of a PTI or MDP ending of the carrier within the last R+1
// word periods, whose position lies within the window (0 for the whole carrier). The level of
// an ending is the largest of its latest Cpre statistic, its Cpre level and its CUW level, and
// that of a live context is its latest Cpre statistic, or its search statistic until its first
// word has ended.
struct EndingGuard {
  bool enabled = false;
  uint8_t ratio = 0x40;
  int window = 0;
  bool at_pti = true;
  bool at_mdp = true;

  bool applies(Ending e) const {
    return enabled && ((e == Ending::kPti && at_pti) || (e == Ending::kMdp && at_mdp));
  }

  bool same(const EndingGuard& o) const {
    if (!enabled || !o.enabled) return enabled == o.enabled;
    return ratio == o.ratio && window == o.window && at_pti == o.at_pti && at_mdp == o.at_mdp;
  }

  std::string name() const {
    if (!enabled) return "none";
    char buf[64];
    std::snprintf(buf, sizeof(buf), "0x%02x/%s/%s", ratio,
                  window ? std::to_string(window).c_str() : "all",
                  at_pti && at_mdp ? "both" : (at_mdp ? "mdp" : "pti"));
    return buf;
  }
};

// Parse RATIO/WINDOW/ENDINGS, for example 0x40/all/mdp or 0x10/192/both
inline bool parse_guard(const std::string& text, EndingGuard& g) {
  const size_t a = text.find('/');
  const size_t b = a == std::string::npos ? a : text.find('/', a + 1);
  if (b == std::string::npos) return false;
  const std::string ratio = text.substr(0, a);
  const std::string window = text.substr(a + 1, b - a - 1);
  const std::string endings = text.substr(b + 1);
  const long r = std::strtol(ratio.c_str(), nullptr, 0);
  if (r < 1 || r > 255) return false;
  g.enabled = true;
  g.ratio = uint8_t(r);
  g.window = window == "all" ? 0 : std::atoi(window.c_str());
  if (g.window < 0) return false;
  g.at_pti = endings == "both" || endings == "pti";
  g.at_mdp = endings == "both" || endings == "mdp";
  return g.at_pti || g.at_mdp;
}

// Thresholds and miss tolerance of one operating setting
struct Setting {
  uint8_t xi_cpre = 0x48;
  uint8_t xi_ver = 0x28;
  uint8_t xi_cuw = 0x60;
  int nmd = 2;
  EndingGuard guard;
  uint16_t nearfar = 0;
};

inline bool same_setting(const Setting& a, const Setting& b) {
  return a.xi_cpre == b.xi_cpre && a.xi_ver == b.xi_ver && a.xi_cuw == b.xi_cuw &&
         a.nmd == b.nmd && a.guard.same(b.guard) && a.nearfar == b.nearfar;
}

// NEARFAR is a 12-bit field in units of 2^-12
constexpr int kNearfarShift = 12;
constexpr uint16_t kNearfarMax = 4095;

// Carrier and noise settings shared by the studies
constexpr double kChipRate = 5.12e6;
constexpr double kNoiseRms = 64.0;
constexpr uint8_t kAgcTarget = 0x50;
constexpr uint8_t kExclusion = 0x30;
constexpr uint8_t kSidelobe = 0x40;
constexpr int kNoiseShift = 4;
constexpr uint64_t kBaseChip = 8;
constexpr double kPi = 3.14159265358979323846;

// Operating point recorded in the algorithm specification
inline const Setting kOperating = {0x50, 0x28, 0x50, 3, EndingGuard(), 0};

inline NoiseParams noise_params() {
  NoiseParams p;
  p.exclusion = kExclusion;
  p.floor = 1;
  p.shift = kNoiseShift;
  return p;
}

inline double seconds_since(const std::chrono::steady_clock::time_point& t0) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
}

// Seed of one trial from the study seed and two indices
inline uint64_t mix(uint64_t a, uint64_t b, uint64_t c) {
  uint64_t x = a * 0x9e3779b97f4a7c15ull ^ (b + 0x632be59bd9b4e019ull) * 0xbf58476d1ce4e5b9ull;
  x ^= (c + 0x94d049bb133111ebull) * 0xd6e8feb86659fd93ull;
  x ^= x >> 31;
  return x * 0x9e3779b97f4a7c15ull;
}

// Candidate of peak rules 2 to 4, before the threshold and ownership
struct Peak {
  uint32_t t = 0;
  int h = 0;
  int sig = 0;
};

// Peak rules 2 to 4 at hypotheses lo to hi, in release order
inline std::vector<Peak> peak_list(const StatGrid& t, int lo, int hi, uint8_t sidelobe) {
  auto local_max = [&](int h, int s) {
    const uint32_t v = t[h][s];
    if (h > 0 && !(v > t[h - 1][s])) return false;
    if (h < kNumHyps - 1 && !(v >= t[h + 1][s])) return false;
    return true;
  };
  std::vector<Peak> out;
  for (int h = lo; h <= hi; ++h) {
    uint32_t tmax = 0;
    for (int hh = std::max(0, h - 1); hh <= std::min(kNumHyps - 1, h + 1); ++hh) {
      for (int s = 0; s < kNumSigs; ++s) tmax = std::max(tmax, t[hh][s]);
    }
    const uint64_t side = (uint64_t(sidelobe) * tmax) >> 8;
    for (int s = 0; s < kNumSigs; ++s) {
      const uint32_t v = t[h][s];
      if (v == 0 || !local_max(h, s)) continue;
      if (uint64_t(v) < side) continue;
      if (h >= 2 && local_max(h - 2, s) && t[h - 2][s] >= v) continue;
      if (h + 2 < kNumHyps && local_max(h + 2, s) && t[h + 2][s] > v) continue;
      out.push_back(Peak{v, h, s});
    }
  }
  std::stable_sort(out.begin(), out.end(), [](const Peak& a, const Peak& b) {
    if (a.t != b.t) return a.t > b.t;
    if (a.h != b.h) return a.h < b.h;
    return a.sig < b.sig;
  });
  return out;
}

// A PTI or MDP ending
struct Ended {
  int sig = 0;
  int h = 0;
  int slot = 0;
  int end_slot = 0;
  Ending ending = Ending::kPti;
  int pw = 0;
  int md = 0;
  uint32_t level = 0;
  int word_ends = 0;      // word ends taken, the ending one included
  int alone = 0;          // of them, with no other live context within 192 half-chips
  double margin = 0;      // smallest level over the largest near-far value in reach
};

// Statistics of one word end, for the study of rule 1
struct WordEnd {
  int slot = 0;
  int sig = 0;
  int h = 0;
  uint32_t cpre = 0;
  uint32_t cuw = 0;
  uint32_t th_cuw = 0;
};

// Level of a context for the ending guard
inline uint32_t guard_level(const Context& c) {
  return std::max(std::max(c.last_cpre, c.cpre_level), c.cuw_level);
}

// Controller rules, ownership and tombstones of one carrier under one setting
class Acquisition {
 public:
  Acquisition(const StudyCarrier& carrier, const Setting& s, uint32_t noise)
      : carrier_(carrier), setting_(s) {
    set_noise(noise);
  }

  void set_noise(uint32_t noise) {
    th_cpre_ = scale_4p4(noise, setting_.xi_cpre);
    th_ver_ = scale_4p4(noise, setting_.xi_ver);
    th_cuw_ = scale_4p4(noise, setting_.xi_cuw);
  }

  // Word ends of the contexts whose current word is data slot j
  template <class Stats>
  void words(int slot, Stats&& stats) {
    std::vector<size_t> order(live_.size());
    for (size_t i = 0; i < order.size(); ++i) order[i] = i;
    std::stable_sort(order.begin(), order.end(),
                     [&](size_t a, size_t b) { return live_[a].ctx.h < live_[b].ctx.h; });
    for (size_t i : order) {
      Entry& e = live_[i];
      if (!e.ctx.live) continue;
      const int w = slot - e.first_slot;
      const WordStats& ws = stats(e.ctx.h, e.ctx.sig);
      if (word_log) word_log->push_back({slot, e.ctx.sig, e.ctx.h, ws.cpre(), ws.cuw(), th_cuw_});

      const WordDecision d =
          apply_word_rules(e.ctx, w, ws, th_ver_, th_cuw_, th_cpre_, carrier_.sidelobe,
                           setting_.nearfar);
      ++context_words;
      note_reach(i);
      if (d.ended) {
        const bool turned =
            d.ending != Ending::kReject && setting_.nearfar != 0 && turned_by_other(i);
        e.ctx.live = false;
        if (d.ending == Ending::kReject) continue;
        if (turned) {
          ++nearfar_rejects;
          ++turned_endings;
          continue;
        }
        const uint64_t end =
            carrier_.slot_chip(slot) + uint64_t(carrier_.nw) + uint64_t(e.ctx.h + 2) / 2;
        const uint32_t level = guard_level(e.ctx);
        if (setting_.guard.applies(d.ending) && guarded_by_other(i, level, end)) {
          ++guarded;
          continue;
        }
        ends.push_back(Ended{e.ctx.sig, e.ctx.h, e.first_slot, slot, d.ending, e.ctx.pw,
                             e.ctx.md, level, e.word_ends, e.alone, e.margin});
        Tomb tb;
        tb.sig = e.ctx.sig;
        tb.pos = e.ctx.pos;
        tb.expiry = end + 2 * uint64_t(carrier_.nw);
        tb.created = e.created;
        tombs_.push_back(tb);
        if (setting_.guard.enabled) {
          recent_.push_back(
              Recent{e.ctx.pos, level, end + uint64_t(carrier_.r + 1) * uint64_t(carrier_.nw)});
        }
        continue;
      }

      // Resolve convergence with the other live contexts
      for (size_t j = 0; j < live_.size(); ++j) {
        if (j == i || !live_[j].ctx.live) continue;
        const int weaker = converge(e.ctx, 0, live_[j].ctx, 1);
        if (weaker == 1) live_[j].ctx.live = false;
        if (weaker == 0) {
          e.ctx.live = false;
          break;
        }
      }
      if (e.ctx.live && setting_.nearfar != 0) near_far(i);
    }
    live_.erase(std::remove_if(live_.begin(), live_.end(),
                               [](const Entry& e) { return !e.ctx.live; }),
                live_.end());
  }

  // Threshold, ownership and the eight best of one search job, then allocation. tjob is the
  // job's largest statistic, and a quiet job (noise update case 1 or 2) releases nothing.
  void search(int slot, const std::vector<Peak>& peaks, uint32_t tjob, bool release = true) {
    const uint64_t now =
        carrier_.slot_chip(slot) + uint64_t(carrier_.nw) + 96 + carrier_.search_latency();
    tombs_.erase(std::remove_if(tombs_.begin(), tombs_.end(),
                                [&](const Tomb& t) { return t.expiry <= now; }),
                 tombs_.end());

    // Form the search threshold from the reference at the job start
    uint32_t reference = tprev_;
    for (const Entry& e : live_) reference = std::max(reference, e.ctx.live_cpre);
    const uint32_t th_search = search_threshold(th_cpre_, setting_.nearfar, reference, 0);
    if (th_search > th_cpre_) ++raised_jobs;
    tprev_ = tjob;
    if (!release) return;

    int released = 0;
    std::vector<Entry> fresh;
    for (const Peak& p : peaks) {
      if (!(p.t > th_search)) break;
      const uint32_t pos = carrier_.position(slot, p.h);

      // Suppress an owned candidate, live contexts first
      bool owned = false;
      for (const Entry& e : live_) {
        if (e.ctx.sig == p.sig && pos_distance(pos, e.ctx.pos, carrier_.nw) <= 2) {
          owned = true;
          break;
        }
      }
      for (size_t k = 0; !owned && k < tombs_.size(); ++k) {
        Tomb& tb = tombs_[k];
        if (tb.sig != p.sig || pos_distance(pos, tb.pos, carrier_.nw) > 2) continue;
        owned = true;
        const uint64_t renewed = std::min(
            now + 2 * uint64_t(carrier_.nw), tb.created + uint64_t(carrier_.r + 1) * carrier_.nw);
        tb.expiry = std::max(tb.expiry, renewed);
      }
      if (owned) continue;

      if (released == kMaxCand) {
        ++dropped;
        continue;
      }
      ++released;
      Entry e;
      e.ctx.live = true;
      e.ctx.sig = p.sig;
      e.ctx.h = p.h;
      e.ctx.slot = uint32_t(slot);
      e.ctx.start_chip = carrier_.slot_chip(slot);
      e.ctx.pos = pos;
      e.ctx.nw = carrier_.nw;
      e.ctx.m = carrier_.m;
      e.ctx.r = carrier_.r;
      e.ctx.nmd = setting_.nmd;
      e.first_slot = slot;
      e.created = now;
      e.search_t = p.t;
      set_cpre_level(e.ctx, p.t, setting_.nearfar);
      fresh.push_back(e);
      candidates.push_back(p);
    }
    for (const Entry& e : fresh) live_.push_back(e);
  }

  // A dropped or discarded job leaves no Tprev
  void drop_job() { tprev_ = 0; }

  int live() const { return int(live_.size()); }

  // Live contexts for which keep returns false
  template <class Keep>
  int live_except(Keep&& keep) const {
    int n = 0;
    for (const Entry& e : live_) n += keep(e.ctx) ? 0 : 1;
    return n;
  }

  std::vector<Ended> ends;
  std::vector<Peak> candidates;
  uint64_t dropped = 0;
  uint64_t context_words = 0;
  uint64_t guarded = 0;
  uint64_t nearfar_rejects = 0;
  uint64_t turned_endings = 0;
  uint64_t raised_jobs = 0;
  std::vector<WordEnd>* word_log = nullptr;

 private:
  struct Entry {
    Context ctx;
    int first_slot = 0;
    uint64_t created = 0;
    uint32_t search_t = 0;
    int word_ends = 0;
    int alone = 0;
    double margin = HUGE_VAL;
  };
  struct Tomb {
    int sig = 0;
    uint32_t pos = 0;
    uint64_t expiry = 0;
    uint64_t created = 0;
  };
  struct Recent {
    uint32_t pos = 0;
    uint32_t level = 0;
    uint64_t expiry = 0;
  };

  // Record how close a word end came to a near-far ending, for the false-report listings
  void note_reach(size_t self) {
    Entry& x = live_[self];
    uint32_t strongest = 0;
    bool any = false;
    for (size_t j = 0; j < live_.size(); ++j) {
      const Context& y = live_[j].ctx;
      if (j == self || !y.live || pos_distance(x.ctx.pos, y.pos, carrier_.nw) > kNearFarSpan) {
        continue;
      }
      any = true;
      strongest = std::max(strongest, y.near_cpre);
    }
    ++x.word_ends;
    if (!any) {
      ++x.alone;
    } else if (strongest > 0) {
      x.margin = std::min(x.margin, double(x.ctx.live_cpre) / double(strongest));
    }
  }

  // Near-far check of a live context against every live context within 192 half-chips
  void near_far(size_t self) {
    Entry& x = live_[self];
    bool end_self = false;
    for (size_t j = 0; j < live_.size(); ++j) {
      Entry& y = live_[j];
      if (j == self) continue;
      const int ends = nearfar_check(x.ctx, y.ctx);
      if (ends & 1) end_self = true;
      if (ends & 2) {
        y.ctx.live = false;
        ++nearfar_rejects;
      }
    }
    if (end_self) {
      x.ctx.live = false;
      ++nearfar_rejects;
    }
  }

  // PTI or MDP ending of a context below the near-far value of a live one within 192 half-chips
  bool turned_by_other(size_t self) const {
    const Entry& x = live_[self];
    for (size_t j = 0; j < live_.size(); ++j) {
      if (j != self && nearfar_turns_ending(x.ctx, live_[j].ctx)) return true;
    }
    return false;
  }

  bool near(uint32_t a, uint32_t b) const {
    return setting_.guard.window == 0 ||
           pos_distance(a, b, carrier_.nw) <= uint32_t(setting_.guard.window);
  }

  // Ending guard against the other live contexts and the recent endings of the carrier
  bool guarded_by_other(size_t self, uint32_t level, uint64_t now) {
    const uint32_t pos = live_[self].ctx.pos;
    auto weaker = [&](uint32_t other) {
      return uint64_t(level) < ((uint64_t(setting_.guard.ratio) * other) >> 8);
    };
    for (size_t j = 0; j < live_.size(); ++j) {
      const Context& c = live_[j].ctx;
      if (j == self || !c.live || !near(pos, c.pos)) continue;
      if (weaker(c.words_done >= 1 ? c.last_cpre : live_[j].search_t)) return true;
    }
    recent_.erase(std::remove_if(recent_.begin(), recent_.end(),
                                 [&](const Recent& r) { return r.expiry <= now; }),
                  recent_.end());
    for (const Recent& r : recent_) {
      if (near(pos, r.pos) && weaker(r.level)) return true;
    }
    return false;
  }

  StudyCarrier carrier_;
  Setting setting_;
  uint32_t th_cpre_ = 0;
  uint32_t th_cuw_ = 0;
  uint32_t th_ver_ = 0;
  uint32_t tprev_ = 0;
  std::vector<Entry> live_;
  std::vector<Tomb> tombs_;
  std::vector<Recent> recent_;
};

}  // namespace nd

#endif
