rtl/back/nd_admission.sv
rtl/back/nd_carrier_counters.sv
rtl/back/nd_pair_restart.sv
rtl/back/nd_regs.sv
rtl/back/nd_report_dma.sv
rtl/back/nd_cordic.sv
rtl/back/nd_timing_divider.sv
rtl/back/nd_estimator.sv
