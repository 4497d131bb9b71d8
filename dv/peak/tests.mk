# Noise estimator and peak manager tests, one shared Verilator build

PEAK_BUILD := build/peak
PEAK_SIM := $(PEAK_BUILD)/obj/Vtb_peak
PEAK_TB := dv/peak/tb_peak.sv
PEAK_INC := dv/peak/noise_bench.svh
PEAK_CPP := $(CURDIR)/dv/peak/peak_model_dpi.cpp $(CURDIR)/dv/model/nd_model.cpp
PEAK_RTL := $(shell cat rtl/common.f rtl/peak.f 2>/dev/null)
# Build the benches without optimization, because the test sequence of tb_peak compiles to one
# 12 MB function that takes -O2 over half an hour
PEAK_FLAGS := --binary --timing --timescale 1ns/1ps --x-assign unique --x-initial unique \
    -MAKEFLAGS "OPT_FAST=-O0" -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model" -Idv/peak -f rtl/common.f \
    -f rtl/peak.f
PEAK_TESTS := noise_xi10 noise_xi15 level_rise exclusion_edge segment collision sidelobe overflow owned \
    quiet_renew renew_burst renew_replace renew_window edges plateau interleave restart near_prev \
    near_live near_off near_restart near_drop restart_release restart_drop

TESTS += $(addprefix peak_,$(PEAK_TESTS))

.PHONY: $(addprefix run-peak_,$(PEAK_TESTS))

$(PEAK_SIM): $(PEAK_RTL) $(PEAK_TB) $(PEAK_INC) $(PEAK_CPP) dv/model/nd_model.h rtl/common.f \
    rtl/peak.f dv/peak/tests.mk
	$(call verilate,$@,tb_peak,2,$(PEAK_FLAGS) $(PEAK_TB) $(PEAK_CPP))

$(addprefix run-peak_,$(PEAK_TESTS)): run-peak_%: $(PEAK_SIM)
	@echo "peak_$*: running"
	set -o pipefail; $(PEAK_SIM) +test=$* +verilator+seed+1 +verilator+rand+reset+2 $(SIM_ARGS) \
	    | tee $(PEAK_BUILD)/peak_$*.log

# Noise threshold tests, a bench of nd_noise alone. Name and place it as a PEAK_ simulator, so
# that the area build makes it once before its tests start and coverage instruments it.
PEAK_NOISE_BUILD := $(PEAK_BUILD)/noise
PEAK_NOISE_SIM := $(PEAK_NOISE_BUILD)/obj/Vtb_noise
NOISE_TB := dv/peak/tb_noise.sv
NOISE_TESTS := noise_ver noise_ver_random

TESTS += $(addprefix peak_,$(NOISE_TESTS))

.PHONY: $(addprefix run-peak_,$(NOISE_TESTS))

$(PEAK_NOISE_SIM): $(PEAK_RTL) $(NOISE_TB) $(PEAK_INC) $(PEAK_CPP) dv/model/nd_model.h rtl/common.f \
    rtl/peak.f dv/peak/tests.mk
	$(call verilate,$@,tb_noise,2,$(PEAK_FLAGS) $(NOISE_TB) $(PEAK_CPP))

$(addprefix run-peak_,$(NOISE_TESTS)): run-peak_%: $(PEAK_NOISE_SIM)
	@echo "peak_$*: running"
	set -o pipefail; $(PEAK_NOISE_SIM) +test=$* +verilator+seed+1 +verilator+rand+reset+2 $(SIM_ARGS) \
	    | tee $(PEAK_NOISE_BUILD)/peak_$*.log
