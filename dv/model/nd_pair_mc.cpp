// Same-signature pair study

#include <algorithm>
#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "nd_channel.h"
#include "nd_mc.h"
#include "nd_mc_acquisition.h"
#include "nd_model.h"
#include "tb_draw.h"
#include "tb_levels.h"
#include "tb_nearfar.h"

namespace {

using nd::CarrierConfig;
using nd::Terminal;
using tb::carrier_config;
using tb::kNoiseRms;
using tb::kSecondGoldCode;
using tb::Scenario;
using tb::ScenarioCarrier;

constexpr uint16_t kFirstGoldCode = 1;
constexpr uint32_t kCapacityReal = 332;
constexpr double kTargetRate = 1e-3;

// Scenario of top_random_N, drawn as the testbench draws it
Scenario draw_scenario(uint64_t seed) {
  tb::Random rnd = tb::scenario_random(seed);
  tb::draw_block(rnd);
  return tb::draw_scenario(rnd, seed, tb::scenario_capacity(seed, kCapacityReal), nullptr);
}

// Planned commits of a carrier after its first, in their order
std::vector<tb::Action> commits_of(const Scenario& sc, int carrier) {
  std::vector<tb::Action> commits;
  for (const tb::Action& a : sc.actions)
    if (a.carrier == carrier && a.kind != tb::Action::kGoldCode) commits.push_back(a);
  return commits;
}

// Runs of one carrier through the block model

struct Variant {
  std::string name;
  bool noise = true;
  bool zero_freq = false;
  std::vector<int> drop;  // terminal indices left out
  std::vector<int> keep;  // when not empty, the only terminals kept
};

CarrierConfig held_config(CarrierConfig cfg, uint16_t nearfar) {
  cfg.nearfar = nearfar;
  return CarrierConfig::from_regs(cfg.cfg0(), cfg.cfg1(), cfg.cfg2(), cfg.cfg3());
}

bool kept(const Variant& v, int index) {
  if (std::find(v.drop.begin(), v.drop.end(), index) != v.drop.end()) return false;
  return v.keep.empty() || std::find(v.keep.begin(), v.keep.end(), index) != v.keep.end();
}

// Block model of one carrier, with the beat at which each word record appeared
struct Run {
  nd::Model model;
  std::vector<uint64_t> word_beat;
};

// Drive one carrier of a scenario alone, as the testbench streams it
void run_carrier(const Scenario& sc, const ScenarioCarrier& k, const Variant& v, Run& run) {
  nd::Model& model = run.model;
  nd::GlobalConfig glb;
  glb.capacity = static_cast<uint16_t>(sc.capacity);
  glb.gold_code = kFirstGoldCode;
  model.set_global(glb);
  model.commit(k.number, held_config(k.cfg, tb::recommended_nearfar(k.cfg)));
  glb.enable = true;
  model.set_global(glb);

  const uint64_t split = sc.code_change ? k.code_beat : k.beats;
  const std::vector<tb::Action> commits = commits_of(sc, k.number);
  uint64_t beat = 0;
  size_t next_commit = 0;
  for (int part = 0; part < (sc.code_change ? 2 : 1); ++part) {
    const uint64_t begin = part ? split : 0;
    const uint64_t end = part ? k.beats : split;
    nd::ChannelConfig ch;
    ch.chip_rate = 1.28e6 * (1 << k.cfg.rate);
    ch.noise_rms = kNoiseRms;
    ch.noise = v.noise;
    ch.gold_code = part ? kSecondGoldCode : kFirstGoldCode;
    ch.nw = k.cfg.nw();
    ch.seed = sc.seed * 1000 + static_cast<uint64_t>(k.number) * 10 + part;
    nd::Channel channel(ch);
    for (size_t i = 0; i < k.terminals.size(); ++i) {
      Terminal t = k.terminals[i];
      if (t.start_half < begin || t.start_half >= end || !kept(v, int(i))) continue;
      t.start_half -= static_cast<double>(begin);
      if (v.zero_freq) t.freq_hz = 0.0;
      channel.add(t);
    }
    const std::vector<nd::Iq> samples = channel.next(end - begin);

    // Apply the code change and the planned commits at their beats
    for (const nd::Iq& x : samples) {
      if (part == 1 && beat == split) {
        glb.gold_code = kSecondGoldCode;
        model.set_global(glb);
      }
      while (next_commit < commits.size() && commits[next_commit].beat <= beat) {
        const CarrierConfig& c = commits[next_commit].cfg;
        model.commit(k.number, held_config(c, tb::recommended_nearfar(c)));
        ++next_commit;
      }
      model.beat(k.number, x);
      ++beat;
      run.word_beat.resize(model.words.size(), beat);
    }
  }
}

// Restart of the carrier in force at a beat
const nd::Model::Restart* restart_at(const nd::Model& model, int carrier, uint64_t beat) {
  const nd::Model::Restart* at = nullptr;
  for (const nd::Model::Restart& r : model.restarts[carrier]) {
    if (r.running && r.beat <= beat) at = &r;
  }
  return at;
}

uint64_t restart_beat(const nd::Model& model, int carrier, uint64_t beat) {
  const nd::Model::Restart* r = restart_at(model, carrier, beat);
  return r ? r->beat : 0;
}

// Report of a terminal by the rule of Pmd: its signature, a position within two half-chips of
// its first chip and a search slot inside its preamble. base is the beat of the carrier's restart.
bool owns_report(const Terminal& t, const nd::ReportFields& f, const CarrierConfig& cfg,
                 uint64_t base) {
  const int nw = cfg.nw();
  const double local = t.start_half - double(base);
  if (f.sig != t.sig || local < 0) return false;
  const uint32_t pos = uint32_t(std::llround(std::floor(local))) % uint32_t(2 * nw);
  if (nd::pos_distance(pos, f.pos, nw) > 2) return false;
  const double slot_half = 2.0 * (double(cfg.window_offset) + double(f.slot) * nw);
  return slot_half >= local - 2.0 * nd::kWindowChips && slot_half < local + 2.0 * nw * t.words;
}

// Signed circular distance b - a of two positions modulo 2 N_W
double pos_offset(double a, double b, int nw) {
  const double span = 2.0 * nw;
  double d = std::fmod(b - a, span);
  if (d < -span / 2) d += span;
  if (d >= span / 2) d -= span;
  return d;
}

const char* ending_name(nd::Ending e) {
  return e == nd::Ending::kPti ? "PTI" : (e == nd::Ending::kMdp ? "MDP" : "reject");
}

const char* reason_name(nd::Reason r) {
  static const char* names[] = {"none",         "missed",    "timeout",   "reconfigured",
                                "disabled",     "duplicate", "displaced", "near-far",
                                "running"};
  return names[static_cast<int>(r)];
}

// Job that created a context, in the frame of its ending
const nd::JobRecord* creating_job(const Run& run, const nd::EndingRecord& e, uint32_t& level) {
  const nd::Model& model = run.model;
  const uint64_t frame = restart_beat(model, e.carrier, e.beat);
  for (const nd::JobRecord& j : model.jobs) {
    if (j.carrier != e.carrier || j.slot != e.context.slot || j.beat > e.beat) continue;
    if (restart_beat(model, e.carrier, j.beat) != frame) continue;
    for (const nd::Candidate& c : j.peaks.released) {
      if (c.sig == e.sig && c.pos == e.pos) {
        level = c.t;
        return &j;
      }
    }
  }
  level = 0;
  return nullptr;
}

// Word records of an ended context, in order
std::vector<size_t> words_of(const Run& run, const nd::EndingRecord& e) {
  const nd::Model& model = run.model;
  uint64_t after = 0;
  for (const nd::EndingRecord& y : model.endings) {
    if (&y == &e) break;
    if (y.ctx == e.ctx) after = y.beat;
  }
  std::vector<size_t> out;
  for (size_t i = 0; i < model.words.size(); ++i) {
    const nd::WordRecord& w = model.words[i];
    if (w.ctx == e.ctx && w.carrier == e.carrier && run.word_beat[i] > after &&
        run.word_beat[i] <= e.beat)
      out.push_back(i);
  }
  return out;
}

// Cpre level of a context once the word ends up to a beat have been taken
uint32_t level_at(const Run& run, const nd::EndingRecord& e, uint64_t beat) {
  uint32_t level = 0;
  creating_job(run, e, level);
  for (size_t i : words_of(run, e)) {
    const nd::WordRecord& w = run.model.words[i];
    if (run.word_beat[i] <= beat && w.decision.passed) level = w.stats.cpre();
  }
  return level;
}

// Terminal, in the carrier's restart frame, whose cell a context holds
int terminal_near(const ScenarioCarrier& k, const Variant& v, const nd::EndingRecord& y,
                  uint64_t base) {
  for (size_t i = 0; i < k.terminals.size(); ++i) {
    const Terminal& t = k.terminals[i];
    if (!kept(v, int(i))) continue;
    nd::ReportFields f;
    f.sig = y.sig;
    f.pos = y.pos;
    f.slot = uint16_t(y.context.slot);
    if (owns_report(t, f, k.cfg, base)) return int(i);
  }
  return -1;
}

std::string terminal_text(const Terminal& t) {
  char buf[200];
  std::snprintf(buf, sizeof(buf), "sig %2d at beat %.1f, %.2f dB, %.0f Hz, phase %.3f, %s", t.sig,
                t.start_half, t.ec_n0_db, t.freq_hz, t.phase, t.cuw ? "CUW" : "no CUW");
  return buf;
}

// Cell of a false report
struct FalseCell {
  bool found = false;
  int sig = 0;
  uint32_t pos = 0;
  uint32_t slot = 0;
  int h = 0;
  uint64_t base = 0;
};

void explain_context(const Run& run, const ScenarioCarrier& k, const Variant& v,
                     const nd::EndingRecord& e, uint64_t base) {
  const nd::Model& model = run.model;
  const int nw = k.cfg.nw();
  const uint16_t nearfar = tb::recommended_nearfar(k.cfg);
  const nd::Context& x = e.context;
  std::printf("  context %d: sig %d, h %d of slot %u, pos %u, ended %s (%s) at chip %llu, PW %d "
              "MD %d\n",
              e.ctx, e.sig, x.h, x.slot, x.pos, ending_name(e.ending), reason_name(e.reason),
              (unsigned long long)e.chip, x.pw, x.md);
  uint32_t created_level = 0;
  const nd::JobRecord* j = creating_job(run, e, created_level);
  if (j && j->t.size() == size_t(nd::kNumHyps)) {
    std::printf("    created by the job of slot %u: T %u (%.2f %% of Tjob), Th_Cpre %u, Tprev %u, "
                "Lmax %u, Th_search %u (NEARFAR value of the reference %u), Tjob %u\n",
                j->slot, j->t[x.h][x.sig], 100.0 * j->t[x.h][x.sig] / std::max(1u, j->tjob),
                j->th_cpre, j->tprev, j->lmax, j->th_search,
                nd::nearfar_scale(std::max(j->tprev, j->lmax), nearfar), j->tjob);
  }
  for (size_t i : words_of(run, e)) {
    const nd::WordRecord& w = model.words[i];
    const uint64_t at = run.word_beat[i];
    const uint32_t level = level_at(run, e, at - 1);
    std::printf("    word %d at chip %llu: Cpre %u (E %u, O %u, L %u), CUW %u, level before %u, "
                "Th_Cpre %u, Th_ver %u, Th_CUW %u, %s\n",
                w.word, (unsigned long long)w.end_chip, w.stats.cpre(), w.stats.t_early,
                w.stats.t_ontime, w.stats.t_late, w.stats.cuw(), level, w.th_cpre, w.th_ver,
                w.th_cuw, w.decision.passed ? "passed" : "missed");

    // List the live neighbours
    for (const nd::EndingRecord& y : model.endings) {
      if (&y == &e || y.carrier != e.carrier || y.beat < at) continue;
      uint32_t ignored = 0;
      const nd::JobRecord* yj = creating_job(run, y, ignored);
      if (!yj || yj->beat > at) continue;
      if (nd::pos_distance(y.pos, x.pos, nw) > nd::kNearFarSpan) continue;
      const uint32_t ylevel = level_at(run, y, at);
      const uint32_t yvalue = nd::nearfar_scale(ylevel, nearfar);
      const int owner = terminal_near(k, v, y, base);
      std::printf("      beside: context %d sig %d pos %u (%+.0f half-chips), level %u, near-far "
                  "value %u, this Cpre %.2f %% of its level, %s%s, ended %s (%s) at chip %llu\n",
                  y.ctx, y.sig, y.pos, pos_offset(x.pos, y.pos, nw), ylevel, yvalue,
                  ylevel ? 100.0 * w.stats.cpre() / ylevel : 0.0,
                  owner >= 0 ? "terminal " : "no terminal",
                  owner >= 0 ? std::to_string(owner).c_str() : "", ending_name(y.ending),
                  reason_name(y.reason), (unsigned long long)y.chip);
    }
  }
}

// Reports of one run of a carrier, and the false ones explained
std::vector<FalseCell> list_reports(const Run& run, const ScenarioCarrier& k, const Variant& v,
                                    bool explain) {
  const nd::Model& model = run.model;
  std::vector<FalseCell> falses;
  for (const nd::ReportRecord& r : model.reports) {
    const nd::ReportFields& f = r.fields;
    if (f.carrier != k.number) continue;
    const nd::Model::Restart* restart = restart_at(model, k.number, r.beat);
    const uint64_t base = restart ? restart->beat : 0;
    const CarrierConfig& cfg = restart ? restart->cfg : k.cfg;
    int owner = -1;
    for (size_t i = 0; i < k.terminals.size() && owner < 0; ++i) {
      if (kept(v, int(i)) && owns_report(k.terminals[i], f, cfg, base)) owner = int(i);
    }
    std::printf("  report: sig %d slot %u pos %u %s PW %d MD %d, Cpre level %u, CUW level %u, "
                "noise %u, frame from beat %llu: %s%s\n",
                f.sig, f.slot, f.pos, ending_name(f.ending), f.pw, f.md, f.cpre, f.cuw, f.noise,
                (unsigned long long)base, owner >= 0 ? "terminal " : "FALSE",
                owner >= 0 ? std::to_string(owner).c_str() : "");
    if (owner >= 0) continue;
    FalseCell cell;
    cell.found = true;
    cell.sig = f.sig;
    cell.pos = f.pos;
    cell.slot = f.slot;
    cell.base = base;
    for (const nd::EndingRecord& e : model.endings) {
      if (e.ctx != r.ctx || e.chip != r.chip || e.carrier != k.number || e.beat != r.beat)
        continue;
      cell.h = e.context.h;
      if (explain) explain_context(run, k, v, e, base);
    }
    falses.push_back(cell);
  }
  return falses;
}

// What a variant does at the cell of the first run's false report
void follow_cell(const Run& run, const ScenarioCarrier& k, const Variant& v,
                 const FalseCell& cell) {
  const nd::Model& model = run.model;
  const uint16_t nearfar = tb::recommended_nearfar(k.cfg);
  for (const nd::JobRecord& j : model.jobs) {
    if (j.carrier != k.number || j.slot + 2 < cell.slot || j.slot > cell.slot + 1 ||
        j.t.size() != size_t(nd::kNumHyps) ||
        restart_beat(model, k.number, j.beat) != cell.base)
      continue;
    bool released = false;
    for (const nd::Candidate& c : j.peaks.released) released |= c.sig == cell.sig && c.h == cell.h;
    const uint32_t t = j.t[cell.h][cell.sig];
    std::printf("  cell sig %d h %d in the job of slot %u: T %u (%.2f %% of Tjob %u), Th_Cpre %u, "
                "NEARFAR value of the reference %u, Th_search %u, %s\n",
                cell.sig, cell.h, j.slot, t, 100.0 * t / std::max(1u, j.tjob), j.tjob, j.th_cpre,
                nd::nearfar_scale(std::max(j.tprev, j.lmax), nearfar), j.th_search,
                released ? "released" : "not released");
  }
  for (const nd::EndingRecord& e : model.endings) {
    if (e.carrier != k.number || e.sig != cell.sig || e.context.slot != cell.slot ||
        nd::pos_distance(e.pos, cell.pos, k.cfg.nw()) > 2 ||
        restart_beat(model, k.number, e.beat) != cell.base)
      continue;
    explain_context(run, k, v, e, cell.base);
  }
}

// Noise-free floating-point samples of some terminals of a carrier, from its restart at base
std::vector<nd::Cdouble> quiet_samples(const ScenarioCarrier& k, const std::vector<int>& set,
                                       bool zero_freq, uint64_t base, size_t count) {
  const CarrierConfig& c = k.cfg;
  nd::ChannelConfig ch;
  ch.chip_rate = 1.28e6 * (1 << c.rate);
  ch.noise_rms = kNoiseRms;
  ch.noise = false;
  ch.gold_code = kFirstGoldCode;
  ch.nw = c.nw();
  nd::Channel channel(ch);
  for (int i : set) {
    Terminal t = k.terminals[size_t(i)];
    t.start_half -= double(base);
    if (zero_freq) t.freq_hz = 0.0;
    channel.add(t);
  }
  return channel.next_float(count);
}

// Largest of the early, on-time and late statistics
double cpre_float(const nd::WordStatsFloat& w) {
  return std::max(w.t_early, std::max(w.t_ontime, w.t_late));
}

// Noise-free floating-point Cpre statistic of the false cell in each data slot, against the
// largest own statistic of the terminals near it, each alone at its own offset
void float_profile(const ScenarioCarrier& k, const std::vector<int>& set, bool zero_freq,
                   const FalseCell& cell, const std::vector<int>& references, const char* name) {
  const CarrierConfig& c = k.cfg;
  const int nw = c.nw();
  const nd::Codes codes = nd::make_codes(kFirstGoldCode);
  const int last = int(cell.slot) + c.r;
  const size_t count = size_t(2 * (uint64_t(c.window_offset) + uint64_t(last + 2) * nw));
  const std::vector<nd::Cdouble> r = quiet_samples(k, set, zero_freq, cell.base, count);
  std::vector<std::vector<nd::Cdouble>> alone;
  for (int i : references) alone.push_back(quiet_samples(k, {i}, false, cell.base, count));
  std::printf("  %-44s", name);
  for (int slot = int(cell.slot) - 2; slot <= last; ++slot) {
    const size_t first = size_t(2 * (uint64_t(c.window_offset) + uint64_t(slot) * nw));
    const double x =
        cpre_float(nd::word_stats_float(r, first, cell.h, cell.sig, nw, c.m(), codes));
    double peak = 0;
    for (size_t n = 0; n < references.size(); ++n) {
      const Terminal& t = k.terminals[size_t(references[n])];
      const double local = t.start_half - double(cell.base);
      const int own_slot = int(std::floor((local / 2.0 - c.window_offset) / nw));
      const double h = local - 2.0 * (c.window_offset + double(own_slot) * nw);
      if (slot < own_slot || slot >= own_slot + t.words || h < 1) continue;
      const int hi = int(std::lround(h));
      for (int d = -1; d <= 1; ++d) {
        peak = std::max(peak, cpre_float(nd::word_stats_float(alone[n], first, hi + d, t.sig, nw,
                                                              c.m(), codes)));
      }
    }
    if (peak > 0) std::printf(" %d:%.2f", slot, 100.0 * x / peak);
  }
  std::printf("\n");
}

int run_scenario(int test, int top_seed, int carrier) {
  const uint64_t seed = uint64_t(test) + 4 * (uint64_t(top_seed) - 1);
  std::printf("scenario of top_random_%d TOP_SEED=%d (seed %llu), carrier %d\n", test, top_seed,
              (unsigned long long)seed, carrier);
  const Scenario sc = draw_scenario(seed);
  const ScenarioCarrier* found = nullptr;
  for (const ScenarioCarrier& k : sc.carriers) {
    if (k.number == carrier) found = &k;
  }
  if (!found) {
    std::printf("FAIL: carrier %d is not in the scenario\n", carrier);
    return 1;
  }
  const ScenarioCarrier& k = *found;
  const CarrierConfig& c = k.cfg;
  std::printf("carrier %d: %.2f Mcps, N_W %d, M %d, R %d, N_MD %d, offset %d, xi 0x%02x 0x%02x "
              "0x%02x, NEARFAR %u, capacity %u, %llu beats%s\n",
              k.number, 1.28 * (1 << c.rate), c.nw(), c.m(), c.r, c.nmd, c.window_offset,
              c.xi_cpre, c.xi_ver, c.xi_cuw, tb::recommended_nearfar(c), sc.capacity,
              (unsigned long long)k.beats, k.noise_only ? ", noise only" : "");
  if (sc.code_change)
    std::printf("gateway code 0x%x from beat %llu\n", kSecondGoldCode,
                (unsigned long long)k.code_beat);
  for (const tb::Action& a : commits_of(sc, k.number))
    std::printf("commit at beat %llu: enable %d, R %d, N_MD %d, offset %d\n",
                (unsigned long long)a.beat, a.cfg.enable, a.cfg.r, a.cfg.nmd, a.cfg.window_offset);
  for (size_t i = 0; i < k.terminals.size(); ++i)
    std::printf("terminal %zu: %s\n", i, terminal_text(k.terminals[i]).c_str());

  // Reproduce the run and explain its false reports
  Variant drawn;
  drawn.name = "as drawn";
  std::printf("\nrun: %s\n", drawn.name.c_str());
  Run first;
  run_carrier(sc, k, drawn, first);
  const std::vector<FalseCell> falses = list_reports(first, k, drawn, true);
  if (falses.empty()) {
    std::printf("FAIL: no false report on carrier %d, the scenario is not reproduced\n", carrier);
    return 1;
  }

  // Find the terminals near the false cell
  const FalseCell& cell = falses.front();
  std::vector<int> related;
  for (size_t i = 0; i < k.terminals.size(); ++i) {
    const Terminal& t = k.terminals[i];
    const double local = t.start_half - double(cell.base);
    if (local < 0) continue;
    const double d = pos_offset(std::fmod(local, 2.0 * c.nw()), cell.pos, c.nw());
    if (std::fabs(d) > nd::kNearFarSpan) continue;
    related.push_back(int(i));
    std::printf("terminal %zu lies %+.1f half-chips from the false cell\n", i, -d);
  }
  std::vector<int> pair;
  for (int i : related) {
    for (int j : related) {
      if (i != j && k.terminals[size_t(i)].sig == k.terminals[size_t(j)].sig) {
        pair.push_back(i);
        break;
      }
    }
  }

  // Rerun without noise, terminals or offsets
  std::vector<Variant> variants;
  Variant quiet;
  quiet.name = "noise off";
  quiet.noise = false;
  variants.push_back(quiet);
  for (int i : related) {
    Variant without;
    without.name = "without terminal " + std::to_string(i);
    without.drop.push_back(i);
    variants.push_back(without);
  }
  Variant still;
  still.name = "every offset at 0 Hz";
  still.zero_freq = true;
  variants.push_back(still);
  if (!pair.empty()) {
    Variant only;
    only.name = "only the terminals of one signature near the cell";
    only.keep = pair;
    variants.push_back(only);
    Variant only_still = only;
    only_still.name = only.name + ", at 0 Hz";
    only_still.zero_freq = true;
    variants.push_back(only_still);
    for (int i : pair) {
      Variant single;
      single.name = "terminal " + std::to_string(i) + " alone";
      single.keep.push_back(i);
      variants.push_back(single);
    }
  }

  for (const Variant& v : variants) {
    std::printf("\nrun: %s\n", v.name.c_str());
    Run run;
    run_carrier(sc, k, v, run);
    const std::vector<FalseCell> f = list_reports(run, k, v, false);
    bool same = false;
    for (const FalseCell& x : f) {
      same |= x.sig == cell.sig && x.slot == cell.slot && x.base == cell.base &&
              nd::pos_distance(x.pos, cell.pos, c.nw()) <= 2;
    }
    std::printf("  %zu false reports, the one of the first run %s\n", f.size(),
                same ? "remains" : "is gone");
    follow_cell(run, k, v, cell);
  }

  // Compare the noise-free cell with the terminals
  std::printf("\nnoise-free floating point, cell sig %d h %d from slot %u, %% of the largest own "
              "Cpre of the terminals near it, each alone, by data slot\n",
              cell.sig, cell.h, cell.slot);
  float_profile(k, related, false, cell, related, "every terminal near the cell");
  float_profile(k, related, true, cell, related, "every terminal near the cell, at 0 Hz");
  if (!pair.empty()) {
    float_profile(k, pair, false, cell, related, "terminals of one signature");
    float_profile(k, pair, true, cell, related, "terminals of one signature, at 0 Hz");
  }
  for (int i : related) {
    const std::string name = "terminal " + std::to_string(i) + " alone";
    float_profile(k, {i}, false, cell, related, name.c_str());
  }
  for (int i : related) {
    std::vector<int> rest;
    for (int j : related) {
      if (j != i) rest.push_back(j);
    }
    const std::string name = "without terminal " + std::to_string(i);
    float_profile(k, rest, false, cell, related, name.c_str());
  }
  return 0;
}

// Monte Carlo of two terminals of one signature

struct PairOptions {
  int trials = 3000;
  unsigned threads = 2;
  uint64_t seed = 2027;
  double max_offset_hz = 3000.0;
  double min_chips = 10.0;
  double max_chips = 60.0;
  double low_db = -3.0;
  double high_db = 0.0;
  int examples = 8;
  bool third = false;   // a third terminal of another signature in the window
  bool single = false;  // the earlier terminal alone
  bool none = false;    // noise alone
  int nmd = 3;
};

constexpr int kPairSlot = 3;
constexpr int kSeparationBins = 5;

CarrierConfig pair_config(int nmd) {
  CarrierConfig c = carrier_config(2, 1, 0, 5, nmd);
  const CarrierConfig op = tb::operating_point();
  c.xi_cpre = op.xi_cpre;
  c.xi_ver = op.xi_ver;
  c.xi_cuw = op.xi_cuw;
  return c;
}

struct PairFalse {
  nd::ReportFields f;
  double from_first = 0;   // half-chips from the earlier terminal
  double from_second = 0;
  uint32_t own_level = 0;  // largest Cpre level of the terminals' own reports
};

struct PairTrial {
  Terminal a;
  Terminal b;
  Terminal c;
  double chips = 0;
  int own_a = 0;
  int own_b = 0;
  int own_c = 0;
  int lost[2] = {};  // terminals left without a report under each MDP rule
  std::vector<PairFalse> falses;
};

// MDP ending that a rule would reject: fewer passed words than missed ones (rule 0), or not
// more (rule 1)
bool weak_mdp(const nd::ReportFields& f, int rule) {
  if (f.ending != nd::Ending::kMdp) return false;
  return rule == 0 ? f.pw - 1 < f.md : f.pw - 1 <= f.md;
}

// Terminals of one trial, and the block model run on them
PairTrial draw_pair(const PairOptions& opt, int index, Run& run) {
  std::mt19937_64 rng(nd::mix(opt.seed, uint64_t(index), 0));
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const CarrierConfig cfg = pair_config(opt.nmd);
  const int nw = cfg.nw();
  PairTrial out;

  // Place the pair inside one window, the second one the drawn distance later
  out.chips = opt.min_chips + (opt.max_chips - opt.min_chips) * unit(rng);
  const double room = double(nd::kNumHyps - 1) - 2.0 * out.chips;
  const double h = room * unit(rng);
  out.a.sig = int(rng() % nd::kNumSigs);
  out.a.start_half = 2.0 * double(cfg.window_offset + kPairSlot * nw) + h;
  out.b = out.a;
  out.b.start_half += 2.0 * out.chips;
  out.c = out.a;
  out.c.sig = (out.a.sig + 1 + int(rng() % (nd::kNumSigs - 1))) % nd::kNumSigs;
  out.c.start_half = 2.0 * double(cfg.window_offset + kPairSlot * nw) +
                     double(nd::kNumHyps - 1) * unit(rng);
  for (Terminal* t : {&out.a, &out.b, &out.c}) {
    t->ec_n0_db = opt.low_db + (opt.high_db - opt.low_db) * unit(rng);
    t->freq_hz = opt.max_offset_hz * (2.0 * unit(rng) - 1.0);
    t->phase = 2.0 * nd::kPi * unit(rng);
    t->words = cfg.r;
    t->cuw = true;
  }

  nd::Model& model = run.model;
  nd::GlobalConfig glb;
  glb.capacity = kCapacityReal;
  model.set_global(glb);
  const uint16_t nearfar = tb::recommended_nearfar(cfg);
  model.commit(0, held_config(cfg, nearfar));
  glb.enable = true;
  model.set_global(glb);

  nd::ChannelConfig ch;
  ch.chip_rate = 1.28e6 * (1 << cfg.rate);
  ch.noise_rms = kNoiseRms;
  ch.nw = nw;
  ch.seed = nd::mix(opt.seed, uint64_t(index), 1);
  nd::Channel channel(ch);
  if (!opt.none) channel.add(out.a);
  if (!opt.none && !opt.single) channel.add(out.b);
  if (!opt.none && opt.third) channel.add(out.c);
  const size_t beats = size_t(2 * ((kPairSlot + cfg.r + 5) * nw + 400));
  uint64_t beat = 0;
  for (const nd::Iq& x : channel.next(beats)) {
    model.beat(0, x);
    ++beat;
    if (run.word_beat.size() != model.words.size()) run.word_beat.resize(model.words.size(), beat);
  }
  return out;
}

// Words and neighbours of each false report of one trial
int explain_trial(const PairOptions& opt, int index) {
  Run run;
  const PairTrial t = draw_pair(opt, index, run);
  ScenarioCarrier k;
  k.number = 0;
  k.cfg = pair_config(opt.nmd);
  k.terminals.push_back(t.a);
  if (!opt.single) k.terminals.push_back(t.b);
  if (opt.third) k.terminals.push_back(t.c);
  std::printf("trial %d\n", index);
  for (size_t i = 0; i < k.terminals.size(); ++i)
    std::printf("terminal %zu: %s\n", i, terminal_text(k.terminals[i]).c_str());
  list_reports(run, k, Variant(), true);
  return 0;
}

PairTrial pair_trial(const PairOptions& opt, int index) {
  Run run;
  run.model.keep_job_stats = false;
  PairTrial out = draw_pair(opt, index, run);
  const nd::Model& model = run.model;
  const CarrierConfig cfg = pair_config(opt.nmd);
  const int nw = cfg.nw();

  // Sort the reports into the terminals' own and false ones
  uint32_t own_level = 0;
  int kept[2][3] = {};
  std::vector<const nd::ReportFields*> others;
  for (const nd::ReportRecord& r : model.reports) {
    const bool is_a = !opt.none && owns_report(out.a, r.fields, cfg, 0);
    const bool is_b = !opt.none && !opt.single && owns_report(out.b, r.fields, cfg, 0);
    const bool is_c = !opt.none && opt.third && owns_report(out.c, r.fields, cfg, 0);
    out.own_a += is_a ? 1 : 0;
    out.own_b += is_b ? 1 : 0;
    out.own_c += is_c ? 1 : 0;
    for (int rule = 0; rule < 2; ++rule) {
      const int keep = weak_mdp(r.fields, rule) ? 0 : 1;
      kept[rule][0] += is_a ? keep : 0;
      kept[rule][1] += is_b ? keep : 0;
      kept[rule][2] += is_c ? keep : 0;
    }
    if (is_a || is_b || is_c) {
      own_level = std::max(own_level, r.fields.cpre);
    } else {
      others.push_back(&r.fields);
    }
  }
  for (int rule = 0; rule < 2; ++rule) {
    out.lost[rule] = (out.own_a && !kept[rule][0] ? 1 : 0) +
                     (out.own_b && !kept[rule][1] ? 1 : 0) + (out.own_c && !kept[rule][2] ? 1 : 0);
  }
  for (const nd::ReportFields* r : others) {
    PairFalse f;
    f.f = *r;
    f.from_first = pos_offset(std::fmod(out.a.start_half, 2.0 * nw), r->pos, nw);
    f.from_second = pos_offset(std::fmod(out.b.start_half, 2.0 * nw), r->pos, nw);
    f.own_level = own_level;
    out.falses.push_back(f);
  }
  return out;
}

bool arg_value(int& i, int argc, char** argv, const char* name, std::string& value) {
  if (std::strcmp(argv[i], name) != 0) return false;
  if (i + 1 >= argc) {
    std::printf("FAIL: %s needs a value\n", name);
    std::exit(2);
  }
  value = argv[++i];
  return true;
}

int run_pairs(const PairOptions& opt) {
  const CarrierConfig cfg = pair_config(opt.nmd);
  std::printf("pairs: %d trials, %s%s, %.1f to %.1f dB, offsets within +-%.0f Hz, N_W %d, M %d, "
              "R %d, N_MD %d, 5.12 Mcps, NEARFAR %u, %u threads\n",
              opt.trials,
              opt.none     ? "noise alone"
              : opt.single ? "one terminal"
                         : ("two terminals of one signature " + std::to_string(int(opt.min_chips)) +
                            " to " + std::to_string(int(opt.max_chips)) + " chips apart")
                               .c_str(),
              opt.third ? " and a third of another signature in the window" : "", opt.low_db,
              opt.high_db, opt.max_offset_hz, cfg.nw(), cfg.m(), cfg.r, cfg.nmd,
              tb::recommended_nearfar(cfg), opt.threads);
  std::fflush(stdout);
  std::vector<PairTrial> results(size_t(opt.trials));
  std::atomic<int> next{0};
  std::atomic<int> done{0};
  const auto t0 = std::chrono::steady_clock::now();
  std::vector<std::thread> pool;
  for (unsigned w = 0; w < opt.threads; ++w) {
    pool.emplace_back([&]() {
      for (int i = next++; i < opt.trials; i = next++) {
        results[size_t(i)] = pair_trial(opt, i);
        const int d = ++done;
        if (d % std::max(1, opt.trials / 10) == 0) {
          std::printf("pairs: %d of %d trials, %.0f s\n", d, opt.trials, nd::seconds_since(t0));
          std::fflush(stdout);
        }
      }
    });
  }
  for (std::thread& t : pool) t.join();

  // Sum the trials
  const int slots = kPairSlot + 4;
  uint64_t falses = 0;
  uint64_t during = 0;
  uint64_t false_trials = 0;
  uint64_t missed[3] = {};
  uint64_t twice = 0;
  uint64_t removed[2] = {};
  uint64_t lost[2] = {};
  uint64_t bin_trials[kSeparationBins] = {};
  uint64_t bin_falses[kSeparationBins] = {};
  std::vector<uint64_t> by_slot(size_t(slots + 2), 0);
  std::vector<std::string> shapes;
  std::vector<double> ratios;
  int shown = 0;
  for (int i = 0; i < opt.trials; ++i) {
    const PairTrial& t = results[size_t(i)];
    const int bin = std::min(kSeparationBins - 1,
                             int((t.chips - opt.min_chips) * kSeparationBins /
                                 (opt.max_chips - opt.min_chips)));
    ++bin_trials[bin];
    bin_falses[bin] += t.falses.size();
    falses += t.falses.size();
    false_trials += t.falses.empty() ? 0 : 1;
    missed[0] += !opt.none && t.own_a == 0 ? 1 : 0;
    missed[1] += !opt.none && !opt.single && t.own_b == 0 ? 1 : 0;
    missed[2] += !opt.none && opt.third && t.own_c == 0 ? 1 : 0;
    twice += (t.own_a > 1 || t.own_b > 1 || t.own_c > 1) ? 1 : 0;
    for (int rule = 0; rule < 2; ++rule) lost[rule] += uint64_t(t.lost[rule]);
    for (const PairFalse& f : t.falses) {
      for (int rule = 0; rule < 2; ++rule) removed[rule] += weak_mdp(f.f, rule) ? 1 : 0;
      ++by_slot[std::min(size_t(f.f.slot), by_slot.size() - 1)];
      during += int(f.f.slot) >= kPairSlot ? 1 : 0;
      char shape[64];
      std::snprintf(shape, sizeof(shape), "%s PW %d MD %d", ending_name(f.f.ending), f.f.pw,
                    f.f.md);
      shapes.push_back(shape);
      if (f.own_level) ratios.push_back(double(f.f.cpre) / double(f.own_level));
      if (shown < opt.examples) {
        ++shown;
        std::printf("  trial %d: terminals sig %d at %.2f and %.2f dB, %.0f and %.0f Hz, %.1f "
                    "chips apart; false %s sig %d slot %u, %+.1f half-chips from the first and "
                    "%+.1f from the second, PW %d MD %d, Cpre level %u (%.2f %% of the "
                    "terminals' own), CUW level %u\n",
                    i, t.a.sig, t.a.ec_n0_db, t.b.ec_n0_db, t.a.freq_hz, t.b.freq_hz, t.chips,
                    ending_name(f.f.ending), f.f.sig, f.f.slot, f.from_first, f.from_second,
                    f.f.pw, f.f.md, f.f.cpre,
                    f.own_level ? 100.0 * f.f.cpre / f.own_level : 0.0, f.f.cuw);
      }
    }
  }

  // Count slots 1 to kPairSlot + 4, whose contexts end in the trial
  auto rate_text = [&](uint64_t count, uint64_t periods) {
    double low = 0;
    double high = 0;
    nd::clopper_pearson(count, periods, 0.99, low, high);
    char buf[160];
    std::snprintf(buf, sizeof(buf), "%llu in %llu word periods, %.2e a word period, 99 %% upper "
                  "limit %.2e, %s the limit of %.0e",
                  (unsigned long long)count, (unsigned long long)periods,
                  double(count) / double(periods), high, high <= kTargetRate ? "within" : "above",
                  kTargetRate);
    return std::string(buf);
  };
  const uint64_t trials = uint64_t(opt.trials);
  std::printf("pairs: %llu trials with a false report, %llu with a terminal reported twice, "
              "terminals missed: earlier %llu, later %llu, third %llu\n",
              (unsigned long long)false_trials, (unsigned long long)twice,
              (unsigned long long)missed[0], (unsigned long long)missed[1],
              (unsigned long long)missed[2]);
  std::sort(shapes.begin(), shapes.end());
  for (size_t i = 0; i < shapes.size();) {
    size_t j = i;
    while (j < shapes.size() && shapes[j] == shapes[i]) ++j;
    std::printf("pairs: %zu false reports of %s\n", j - i, shapes[i].c_str());
    i = j;
  }
  for (size_t k = 1; k < by_slot.size(); ++k) {
    std::printf("pairs: %llu false reports created in slot %zu%s\n",
                (unsigned long long)by_slot[k], k,
                k + 1 == by_slot.size() ? " or later" : (int(k) >= kPairSlot ? ", in the preamble"
                                                                            : ""));
  }
  for (int b = 0; b < kSeparationBins; ++b) {
    const double lo = opt.min_chips + (opt.max_chips - opt.min_chips) * b / kSeparationBins;
    const double hi = opt.min_chips + (opt.max_chips - opt.min_chips) * (b + 1) / kSeparationBins;
    std::printf("pairs: %.0f to %.0f chips apart: %llu false reports in %llu trials\n", lo, hi,
                (unsigned long long)bin_falses[b], (unsigned long long)bin_trials[b]);
  }
  if (!ratios.empty()) {
    std::sort(ratios.begin(), ratios.end());
    std::printf("pairs: false Cpre level against the terminals' own, median %.2f %%, largest "
                "%.2f %%\n",
                100.0 * ratios[ratios.size() / 2], 100.0 * ratios.back());
  }
  std::printf("pairs: false reports, slots 1 to %d: %s\n", slots,
              rate_text(falses, trials * uint64_t(slots)).c_str());
  std::printf("pairs: false reports created in slots %d to %d: %s\n", kPairSlot, slots,
              rate_text(during, trials * uint64_t(slots - kPairSlot + 1)).c_str());
  static const char* rules[2] = {"PW - 1 >= MD", "PW - 1 > MD"};
  for (int rule = 0; rule < 2; ++rule) {
    std::printf("pairs: an MDP ending that needs %s, applied to the reports (tombstones not "
                "modelled): %llu terminals without a report, false reports %s\n",
                rules[rule], (unsigned long long)lost[rule],
                rate_text(falses - removed[rule], trials * uint64_t(slots)).c_str());
  }
  std::printf("pairs: done in %.0f s\n", nd::seconds_since(t0));
  return 0;
}

// Running pair: terminal A from slot 1 and terminal B of the same signature at the same cell,
// stronger and a few words later, at the operating point
constexpr int kRunningFirstSlot = 1;
constexpr double kRunningFirstDb = -6.0;
constexpr double kRunningSecondDb = -3.0;

struct RunningCase {
  int lag = 0;
  double h = 0;
  int sig = 0;
  double first_hz = 0;
  double second_hz = 0;
};

// Cases of top_running_pair
const RunningCase kRunningCases[] = {
    {2, 40, 4, 500.0, -750.0},
    {3, 97, 9, -1500.0, -250.0},
    {4, 150, 13, 1000.0, -250.0},
};

struct RunningTrial {
  bool both = false;     // two reports, one owned by A and the other by B
  bool first = false;    // a report owned by A alone, from before B started
  int at_cell = 0;       // reports at the pair's cell
  int others = 0;        // reports elsewhere
  double cuw_ratio = 0;  // CUW over Cpre statistic of A's word R
  std::string text;
};

RunningTrial running_trial(const RunningCase& c, uint64_t seed, double first_db, double second_db,
                           bool show) {
  const CarrierConfig cfg = tb::operating_point();
  const int nw = cfg.nw();
  Terminal a;
  a.sig = c.sig;
  a.start_half = 2.0 * double(cfg.window_offset + kRunningFirstSlot * nw) + c.h;
  a.ec_n0_db = first_db;
  a.freq_hz = c.first_hz;
  a.phase = 0.3 * c.sig;
  a.words = cfg.r;
  a.cuw = true;
  Terminal b = a;
  b.start_half += 2.0 * double(c.lag) * nw;
  b.ec_n0_db = second_db;
  b.freq_hz = c.second_hz;
  b.phase = 0.7 * c.sig + 1.0;

  Run run;
  run.model.keep_job_stats = false;
  nd::Model& model = run.model;
  nd::GlobalConfig glb;
  glb.capacity = kCapacityReal;
  model.set_global(glb);
  model.commit(0, held_config(cfg, tb::recommended_nearfar(cfg)));
  glb.enable = true;
  model.set_global(glb);
  nd::ChannelConfig ch;
  ch.chip_rate = 1.28e6 * (1 << cfg.rate);
  ch.noise_rms = kNoiseRms;
  ch.nw = nw;
  ch.seed = seed;
  nd::Channel channel(ch);
  channel.add(a);
  channel.add(b);
  const size_t beats = size_t(2 * ((kRunningFirstSlot + c.lag + cfg.r + 4) * nw + 400));
  for (const nd::Iq& x : channel.next(beats)) model.beat(0, x);

  // Match the reports at the cell to the two terminals
  RunningTrial out;
  const uint32_t cell = uint32_t(std::llround(std::floor(a.start_half))) % uint32_t(2 * nw);
  std::vector<const nd::ReportFields*> mine;
  for (const nd::ReportRecord& r : model.reports) {
    if (r.fields.sig == c.sig && nd::pos_distance(r.fields.pos, cell, nw) <= 2) {
      mine.push_back(&r.fields);
    } else {
      ++out.others;
    }
  }
  out.at_cell = int(mine.size());
  for (size_t i = 0; i < mine.size(); ++i) {
    if (!owns_report(a, *mine[i], cfg, 0)) continue;
    out.first = out.first || !owns_report(b, *mine[i], cfg, 0);
    for (size_t j = 0; j < mine.size(); ++j)
      out.both = out.both || (j != i && owns_report(b, *mine[j], cfg, 0));
  }

  // Take A's word R from the first context that ends at the cell
  for (const nd::EndingRecord& e : model.endings) {
    if (e.sig != c.sig || nd::pos_distance(e.pos, cell, nw) > 2) continue;
    const nd::WordRecord* last = nullptr;
    for (const nd::WordRecord& w : model.words) {
      if (w.ctx == e.ctx && w.word == cfg.r && w.end_chip <= e.chip) last = &w;
    }
    if (last) {
      out.cuw_ratio =
          double(last->stats.cuw()) / double(std::max<uint32_t>(1, last->stats.cpre()));
    }
    break;
  }
  if (show) {
    char buf[256];
    std::snprintf(buf, sizeof(buf), "lag %d, sig %d at h %.1f, A %.1f dB %+.0f Hz, B %.1f dB "
                  "%+.0f Hz: %d reports at the cell (%s, %s), %d elsewhere, CUW/Cpre of A's "
                  "word R %.3f",
                  c.lag, c.sig, c.h, first_db, c.first_hz, second_db, c.second_hz, out.at_cell,
                  out.both ? "one for each" : "not one for each",
                  out.first ? "one from before B" : "none from before B", out.others,
                  out.cuw_ratio);
    out.text = buf;
    for (const nd::ReportRecord& r : model.reports) {
      std::snprintf(buf, sizeof(buf), "\n    report sig %d slot %u pos %u %s PW %d MD %d Cpre %u "
                    "CUW %u", r.fields.sig, r.fields.slot, r.fields.pos,
                    ending_name(r.fields.ending), r.fields.pw, r.fields.md, r.fields.cpre,
                    r.fields.cuw);
      out.text += buf;
    }
  }
  return out;
}

// The cases of top_running_pair, then random cells, signatures and offsets at each lag
int run_running_pairs(const PairOptions& opt) {
  const CarrierConfig cfg = tb::operating_point();
  std::printf("running pair: N_W %d, M %d, R %d, N_MD %d, 5.12 Mcps, NEARFAR %u, A at %.0f dB "
              "from slot %d, B at %.0f dB at A's cell, rule 1 with %d times the CUW statistic, "
              "%d trials a lag, %u threads\n",
              cfg.nw(), cfg.m(), cfg.r, cfg.nmd, tb::recommended_nearfar(cfg), kRunningFirstDb,
              kRunningFirstSlot, kRunningSecondDb, 1 << nd::cuw_ratio_shift(), opt.trials,
              opt.threads);
  const auto t0 = std::chrono::steady_clock::now();
  for (const RunningCase& c : kRunningCases) {
    const RunningTrial t = running_trial(c, 61 + uint64_t(c.lag), kRunningFirstDb,
                                         kRunningSecondDb, true);
    std::printf("running pair: top case %s\n", t.text.c_str());
  }

  for (int lag = 1; lag <= 5; ++lag) {
    std::vector<RunningTrial> results(size_t(opt.trials));
    std::atomic<int> next{0};
    std::vector<std::thread> pool;
    for (unsigned w = 0; w < opt.threads; ++w) {
      pool.emplace_back([&]() {
        for (int i = next++; i < opt.trials; i = next++) {
          std::mt19937_64 rng(nd::mix(opt.seed, uint64_t(lag), uint64_t(i)));
          std::uniform_real_distribution<double> unit(0.0, 1.0);
          RunningCase c;
          c.lag = lag;
          c.h = 4.0 + 180.0 * unit(rng);
          c.sig = int(rng() % nd::kNumSigs);
          c.first_hz = opt.max_offset_hz * (2.0 * unit(rng) - 1.0);
          c.second_hz = opt.max_offset_hz * (2.0 * unit(rng) - 1.0);
          results[size_t(i)] =
              running_trial(c, nd::mix(opt.seed, uint64_t(lag), uint64_t(i) + 1000000),
                            kRunningFirstDb, kRunningSecondDb, i < opt.examples);
        }
      });
    }
    for (std::thread& t : pool) t.join();
    int both = 0;
    int first = 0;
    int one = 0;
    int none = 0;
    int others = 0;
    std::vector<double> ratios;
    for (const RunningTrial& t : results) {
      both += t.both ? 1 : 0;
      first += t.first ? 1 : 0;
      one += t.at_cell == 1 ? 1 : 0;
      none += t.at_cell == 0 ? 1 : 0;
      others += t.others;
      if (t.cuw_ratio > 0) ratios.push_back(t.cuw_ratio);
      if (!t.text.empty()) std::printf("  %s\n", t.text.c_str());
    }
    std::sort(ratios.begin(), ratios.end());
    std::printf("running pair: lag %d, %d trials: a report for each terminal %d, one from "
                "before B %d, one report at the cell %d, none %d, reports elsewhere %d; CUW/Cpre "
                "of A's word R smallest %.3f, median %.3f, largest %.3f, %.0f s\n",
                lag, opt.trials, both, first, one, none, others,
                ratios.empty() ? 0.0 : ratios.front(),
                ratios.empty() ? 0.0 : ratios[ratios.size() / 2],
                ratios.empty() ? 0.0 : ratios.back(), nd::seconds_since(t0));
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  PairOptions opt;
  bool pairs = false;
  bool running = false;
  int test = 2;
  int top_seed = 0;
  int carrier = -1;
  int explain = -1;
  for (int i = 1; i < argc; ++i) {
    std::string value;
    if (std::strcmp(argv[i], "--pairs") == 0) {
      pairs = true;
    } else if (std::strcmp(argv[i], "--running") == 0) {
      running = true;
    } else if (arg_value(i, argc, argv, "--cuw-shift", value)) {
      nd::set_cuw_ratio_shift(std::atoi(value.c_str()));
    } else if (std::strcmp(argv[i], "--third") == 0) {
      opt.third = true;
    } else if (std::strcmp(argv[i], "--single") == 0) {
      opt.single = true;
    } else if (std::strcmp(argv[i], "--noise-only") == 0) {
      opt.none = true;
    } else if (arg_value(i, argc, argv, "--nmd", value)) {
      opt.nmd = std::atoi(value.c_str());
    } else if (arg_value(i, argc, argv, "--low-db", value)) {
      opt.low_db = std::atof(value.c_str());
    } else if (arg_value(i, argc, argv, "--high-db", value)) {
      opt.high_db = std::atof(value.c_str());
    } else if (arg_value(i, argc, argv, "--scenario", value)) {
      top_seed = std::atoi(value.c_str());
    } else if (arg_value(i, argc, argv, "--test", value)) {
      test = std::atoi(value.c_str());
    } else if (arg_value(i, argc, argv, "--explain", value)) {
      explain = std::atoi(value.c_str());
    } else if (arg_value(i, argc, argv, "--carrier", value)) {
      carrier = std::atoi(value.c_str());
    } else if (arg_value(i, argc, argv, "--trials", value)) {
      opt.trials = std::atoi(value.c_str());
    } else if (arg_value(i, argc, argv, "--threads", value)) {
      opt.threads = unsigned(std::max(1, std::atoi(value.c_str())));
    } else if (arg_value(i, argc, argv, "--seed", value)) {
      opt.seed = std::strtoull(value.c_str(), nullptr, 0);
    } else if (arg_value(i, argc, argv, "--max-offset", value)) {
      opt.max_offset_hz = std::atof(value.c_str());
    } else if (arg_value(i, argc, argv, "--examples", value)) {
      opt.examples = std::atoi(value.c_str());
    } else {
      std::printf("FAIL: unknown option %s\n", argv[i]);
      return 2;
    }
  }
  if (running) return run_running_pairs(opt);
  if (pairs && explain >= 0) return explain_trial(opt, explain);
  if (pairs) return run_pairs(opt);
  if (top_seed > 0 && carrier >= 0 && test >= 1 && test <= 4)
    return run_scenario(test, top_seed, carrier);
  std::printf("FAIL: give --pairs, or --scenario TOP_SEED --carrier C [--test N]\n");
  return 2;
}
