// Reference model calls for the controller bench

#include <cstdint>

#include "nd_model.h"
#include "svdpi.h"

namespace {

bool flag(const svBitVecVal* v, int i) { return (v[i / 32] >> (i % 32)) & 1u; }

}  // namespace

extern "C" {

// Allocation by weight of one candidate from the bench's context flags. Returns the context the
// model gives the candidate, or -1 when it is dropped, and the displaced contexts as a mask.
int ctrl_model_choose(const svBitVecVal* live, const svBitVecVal* paired,
                      const svBitVecVal* displaceable, svBit paired_cand, svBitVecVal* displaced) {
  std::array<nd::Context, nd::kNumCtx> ctx{};
  for (int i = 0; i < nd::kNumCtx; ++i) {
    nd::Context& c = ctx[size_t(i)];
    c.live = flag(live, i);
    c.paired = flag(paired, i);
    if (flag(displaceable, i)) {
      c.words_done = 1;
      c.pw = 1;
      c.md = 1;
    }
  }
  const nd::Allocation a = nd::choose_by_weight(ctx, paired_cand != 0);
  displaced[0] = 0;
  displaced[1] = 0;
  for (int i : a.displaced) displaced[i / 32] |= 1u << (i % 32);
  return a.ctx;
}

// Live weight of the bench's context flags
int ctrl_model_weight(const svBitVecVal* live, const svBitVecVal* paired) {
  std::array<nd::Context, nd::kNumCtx> ctx{};
  for (int i = 0; i < nd::kNumCtx; ++i) {
    ctx[size_t(i)].live = flag(live, i);
    ctx[size_t(i)].paired = flag(paired, i);
  }
  return nd::live_weight(ctx);
}
}
