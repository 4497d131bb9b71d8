# Noise estimator and peak manager tests, one shared Verilator build

PEAK_BUILD := build/peak
PEAK_SIM := $(PEAK_BUILD)/obj/Vtb_peak
PEAK_TB := dv/peak/tb_peak.sv
PEAK_INC := dv/peak/noise_bench.svh
PEAK_CPP := $(CURDIR)/dv/peak/peak_model_dpi.cpp $(CURDIR)/dv/model/nd_model.cpp
PEAK_RTL := $(shell cat rtl/common.f rtl/peak.f 2>/dev/null)
PEAK_TESTS := noise_xi10 noise_xi15 level_rise exclusion_edge segment collision sidelobe overflow owned \
    quiet_renew renew_burst renew_replace renew_window edges plateau interleave restart near_prev \
    near_live near_off near_restart near_drop

TESTS += $(addprefix peak_,$(PEAK_TESTS))

.PHONY: $(addprefix run-peak_,$(PEAK_TESTS))

$(PEAK_SIM): $(PEAK_RTL) $(PEAK_TB) $(PEAK_INC) $(PEAK_CPP) dv/model/nd_model.h rtl/common.f \
    rtl/peak.f dv/peak/tests.mk
	@echo "peak: building $(PEAK_SIM)"
	@mkdir -p $(PEAK_BUILD)
	$(VERILATOR) --binary --timing --assert -O2 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
	    -Wno-style --x-assign unique --x-initial unique --top-module tb_peak \
	    -Mdir $(PEAK_BUILD)/obj -o Vtb_peak -j 2 -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/model" \
	    -Idv/peak -f rtl/common.f -f rtl/peak.f $(PEAK_TB) $(PEAK_CPP) \
	    > $(PEAK_BUILD)/build.log 2>&1 \
	    || { tail -40 $(PEAK_BUILD)/build.log; exit 1; }

$(addprefix run-peak_,$(PEAK_TESTS)): run-peak_%: $(PEAK_SIM)
	@echo "peak_$*: running"
	set -o pipefail; $(PEAK_SIM) +test=$* +verilator+seed+1 +verilator+rand+reset+2 \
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
	@echo "noise: building $(PEAK_NOISE_SIM)"
	@mkdir -p $(PEAK_NOISE_BUILD)
	$(VERILATOR) --binary --timing --assert -O2 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
	    -Wno-style --x-assign unique --x-initial unique --top-module tb_noise \
	    -Mdir $(PEAK_NOISE_BUILD)/obj -o Vtb_noise -j 2 -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/model" \
	    -Idv/peak -f rtl/common.f -f rtl/peak.f $(NOISE_TB) $(PEAK_CPP) \
	    > $(PEAK_NOISE_BUILD)/build.log 2>&1 \
	    || { tail -40 $(PEAK_NOISE_BUILD)/build.log; exit 1; }

$(addprefix run-peak_,$(NOISE_TESTS)): run-peak_%: $(PEAK_NOISE_SIM)
	@echo "peak_$*: running"
	set -o pipefail; $(PEAK_NOISE_SIM) +test=$* +verilator+seed+1 +verilator+rand+reset+2 \
	    | tee $(PEAK_NOISE_BUILD)/peak_$*.log
