// Recommended near-far ratios

#ifndef TB_NEARFAR_H
#define TB_NEARFAR_H

#include <cstdint>

#include "nd_model.h"

namespace tb {

// NEARFAR in units of 2^-12 by chip rate, N_W and M code. These are twice the largest sidelobe
// ratio at zero offset, and 128 where no ratio was measured. The tests take every value from here.
constexpr uint16_t kNearfarTable[3][3][3] = {
    // N_W 1024        N_W 2048         N_W 4096, each for M 128, 256 and 512
    {{128, 128, 128}, {114, 128, 128}, {128, 51, 35}},  // 1.28 Mcps
    {{128, 128, 128}, {114, 128, 128}, {128, 51, 35}},  // 2.56 Mcps
    {{128, 128, 128}, {114, 128, 128}, {128, 51, 35}},  // 5.12 Mcps
};

inline uint16_t recommended_nearfar(const nd::CarrierConfig& cfg) {
  return kNearfarTable[cfg.rate % 3][cfg.nw_code % 3][cfg.m_code % 3];
}

}  // namespace tb

#endif
