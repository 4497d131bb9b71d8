rtl/peak/nd_peak_pkg.sv
rtl/peak/nd_noise.sv
rtl/peak/nd_peak_own.sv
rtl/peak/nd_peak_rules.sv
rtl/peak/nd_peak_rank.sv
rtl/peak/nd_peak_near.sv
rtl/peak/nd_peak_renew.sv
rtl/peak/nd_peak.sv
