// Reference model calls for the estimator bench

#include <cstdint>

#include "nd_model.h"

extern "C" {

int est_model_freq(long long x, long long y) { return nd::cordic_freq(x, y); }

int est_model_timing(int h, unsigned int early, unsigned int ontime, unsigned int late) {
  return nd::timing_value(h, early, ontime, late);
}

}
