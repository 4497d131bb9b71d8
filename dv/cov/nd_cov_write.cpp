// Coverage dump from a final block

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Write the coverage file of the calling model once. Testbenches with their own main never
// write it, and the model's counters are gone once its destructor has run.
extern "C" void nd_cov_write() {
  static bool written = false;
  if (written) return;
  written = true;
  Verilated::threadContextp()->coveragep()->write();
}
