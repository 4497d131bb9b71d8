// Reference model calls for the estimator bench

#include <cstdint>

#include "nd_model.h"

extern "C" {

int est_model_freq(long long x, long long y) { return nd::cordic_freq(x, y); }

int est_model_timing(int h, unsigned int early, unsigned int ontime, unsigned int late) {
  return nd::timing_value(h, early, ontime, late);
}

unsigned int est_model_word0(int seq, int carrier, int sig, int ending, unsigned char pair) {
  nd::ReportFields f;
  f.seq = uint16_t(seq);
  f.carrier = carrier;
  f.sig = sig;
  f.ending = nd::Ending(ending);
  f.pair = pair != 0;
  return nd::pack_report(f)[0];
}

}
