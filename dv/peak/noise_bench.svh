// Noise estimator model imports

import "DPI-C" function void pm_stat_set(
  input int h,
  input int s,
  input int unsigned t
);
import "DPI-C" function void pm_noise_restart(input int c);
import "DPI-C" function int pm_noise_update(
  input int c,
  input int exclusion,
  input int unsigned floor_value,
  input int shift,
  input int xi_cpre,
  input int xi_cuw
);
import "DPI-C" function int pm_noise_valid(input int c);
import "DPI-C" function int unsigned pm_noise(input int c);
import "DPI-C" function int unsigned pm_scale(
  input int unsigned n,
  input int factor
);
