// Reference model calls for the peak testbench

#include <cstdint>
#include <vector>

#include "nd_model.h"

namespace {

nd::StatGrid grid(nd::kNumHyps);
nd::NoiseEstimator estimators[nd::kNumCarriers];
std::vector<nd::Owner> owners(nd::kNumCtx + nd::kNumTombs);
nd::PeakResult peaks;

}  // namespace

extern "C" {

void pm_stat_set(int h, int s, unsigned int t) { grid[h][s] = t; }

void pm_noise_restart(int c) { estimators[c].restart(); }

// Update one carrier with the grid, returns 1 for a quiet job
int pm_noise_update(int c, int exclusion, unsigned int floor_value, int shift, int xi_cpre,
                    int xi_cuw) {
  nd::NoiseParams p;
  p.exclusion = uint8_t(exclusion);
  p.floor = floor_value;
  p.shift = shift;
  p.xi_cpre = uint8_t(xi_cpre);
  p.xi_cuw = uint8_t(xi_cuw);
  return estimators[c].update(grid, p) ? 1 : 0;
}

int pm_noise_valid(int c) { return estimators[c].valid() ? 1 : 0; }

unsigned int pm_noise(int c) { return estimators[c].noise(); }

unsigned int pm_scale(unsigned int n, int factor) { return nd::scale_4p4(n, uint8_t(factor)); }

void pm_owner_set(int i, int valid, int carrier, int sig, int pos) {
  owners[i].valid = valid != 0;
  owners[i].carrier = carrier;
  owners[i].sig = sig;
  owners[i].pos = uint32_t(pos);
}

// Run the peak rules on the grid, returns the number released
int pm_find_peaks(unsigned int th_cpre, int estimate_valid, int sidelobe, int carrier, int slot,
                  unsigned int start_chip, int nw) {
  peaks = nd::find_peaks(grid, th_cpre, estimate_valid != 0, uint8_t(sidelobe), carrier,
                         uint32_t(slot), start_chip, nw, owners);
  return int(peaks.released.size());
}

int pm_cand_sig(int i) { return peaks.released[i].sig; }
int pm_cand_h(int i) { return peaks.released[i].h; }
unsigned int pm_cand_t(int i) { return peaks.released[i].t; }
int pm_cand_pos(int i) { return int(peaks.released[i].pos); }
int pm_dropped() { return int(peaks.dropped); }
int pm_hits() { return int(peaks.owner_hits.size()); }
int pm_hit(int i) { return peaks.owner_hits[i]; }

}
