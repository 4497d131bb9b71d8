// Recommended near-far ratios

#ifndef TB_NEARFAR_H
#define TB_NEARFAR_H

#include <cstdint>

#include "nd_model.h"

namespace tb {

// NEARFAR in units of 2^-12 by N_W, M and chip rate, as doc/algorithm.rst lists them. These are
// twice the largest sidelobe ratio at zero offset, and 128 where no ratio was measured. The tests
// take every value from here.
constexpr uint16_t kNearfarTable[3][3][3] = {
    // M 128, 256 and 512, each at 1.28, 2.56 and 5.12 Mcps
    {{128, 128, 128}, {128, 128, 128}, {128, 128, 128}},  // N_W 1024
    {{114, 114, 114}, {128, 128, 128}, {128, 128, 128}},  // N_W 2048
    {{128, 128, 128}, {51, 51, 51}, {35, 35, 35}},        // N_W 4096
};

inline uint16_t recommended_nearfar(const nd::CarrierConfig& cfg) {
  return kNearfarTable[cfg.nw_code % 3][cfg.m_code % 3][cfg.rate % 3];
}

}  // namespace tb

#endif
