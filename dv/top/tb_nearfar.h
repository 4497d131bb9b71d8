// Recommended near-far ratios

#ifndef TB_NEARFAR_H
#define TB_NEARFAR_H

#include <cstdint>

#include "nd_model.h"

namespace tb {

// NEARFAR in units of 2^-12 by N_W, M and chip rate, as doc/algorithm.rst lists them: twice the
// largest sidelobe ratio over offsets up to 3 kHz. M 512 at 1.28 Mcps is listed as unprotected,
// since no value keeps its sidelobes out, so the tests turn the rules off there (0). The tests
// take every value from here.
constexpr uint16_t kNearfarTable[3][3][3] = {
    // M 128, 256 and 512, each at 1.28, 2.56 and 5.12 Mcps
    {{225, 212, 209}, {542, 194, 178}, {0, 466, 204}},  // N_W 1024
    {{142, 129, 127}, {257, 128, 128}, {0, 272, 104}},  // N_W 2048
    {{91, 81, 81}, {169, 73, 71}, {0, 131, 55}},        // N_W 4096
};

inline uint16_t recommended_nearfar(const nd::CarrierConfig& cfg) {
  return kNearfarTable[cfg.nw_code % 3][cfg.m_code % 3][cfg.rate % 3];
}

}  // namespace tb

#endif
