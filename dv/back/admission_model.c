/* Admission formula of the interface specification */

#include <stdint.h>

/* The simulator calls these through DPI-C, so keep C linkage */
#ifdef __cplusplus
extern "C" {
#endif

/*
 * Fields are packed two bits per carrier, carrier c in bits [2c+1:2c]. Bit 2k of pair_mask
 * pairs carrier 2k with carrier 2k+1, which then does not enter alone, and the pair's passes
 * take both branches, so Q is doubled. Returns 1 when the configuration is admitted.
 */
int nd_admission_model(int enable_mask, int pair_mask, int rate_bits, int nw_bits, int m_bits,
                       int capacity) {
  int enable[16], pair[16], rate[16], nw[16], m[16];
  int64_t p[16], q[16], s[16], w[16];
  int has_128 = 0, has_other = 0;
  int64_t load = 0, block = 0;

  /* Unpack and find whether M = 128 mixes with another M */
  for (int c = 0; c < 16; c++) {
    enable[c] = (enable_mask >> c) & 1;
    pair[c] = (c % 2 == 0) && ((pair_mask >> c) & 1);
    if (c % 2 == 1 && pair[c - 1]) {
      enable[c] = 0;
    }
    rate[c] = ((unsigned)rate_bits >> (2 * c)) & 3;
    nw[c] = ((unsigned)nw_bits >> (2 * c)) & 3;
    m[c] = ((unsigned)m_bits >> (2 * c)) & 3;
    if (enable[c]) {
      if (m[c] == 0) {
        has_128 = 1;
      } else {
        has_other = 1;
      }
    }
  }

  /* Sum the search load */
  for (int j = 0; j < 16; j++) {
    int log2_nw = 10 + nw[j];
    p[j] = (m[j] == 0) ? 6 : 4;
    q[j] = (1 << log2_nw) + 25 + ((has_128 && has_other) ? 64 : 0);
    if (pair[j]) {
      q[j] *= 2;
    }
    s[j] = rate[j] + 16 - log2_nw;
    w[j] = log2_nw - rate[j];
    if (enable[j]) {
      load += (p[j] * q[j]) << s[j];
    }
  }

  /* Find the worst blocking */
  for (int c = 0; c < 16; c++) {
    int64_t job = 0, pass = 0;
    if (!enable[c]) {
      continue;
    }
    for (int j = 0; j < 16; j++) {
      int above = 0;
      if (!enable[j] || w[j] <= w[c]) {
        continue;
      }
      if (q[j] > pass) {
        pass = q[j];
      }
      for (int i = 0; i < 16; i++) {
        if (enable[i] && w[i] > w[j]) {
          above = 1;
        }
      }
      if (above && p[j] * q[j] > job) {
        job = p[j] * q[j];
      }
    }
    if (((job + pass) << s[c]) > block) {
      block = (job + pass) << s[c];
    }
  }
  return (load + block) <= (int64_t)capacity * 62259;
}

#ifdef __cplusplus
}
#endif
