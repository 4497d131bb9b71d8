# Front-end unit tests, one shared Verilator build

UNIT_BUILD_JOBS ?= 4
FRONT_BUILD := build/front
FRONT_SIM := $(FRONT_BUILD)/obj/Vtb_front
FRONT_TB := $(sort $(wildcard dv/front/*.sv))
FRONT_MODELS := dv/front/models/tb_macro_pkg.sv $(filter-out %/tb_macro_pkg.sv,$(sort $(wildcard dv/front/models/*.sv)))
FRONT_MACRO_SIM := $(FRONT_BUILD)/obj_macros/Vtb_front
FRONT_RTL := $(shell cat rtl/common.f rtl/front.f 2>/dev/null)

# The pair bench runs the ingress with the register block that restarts it
FRONT_REGS := rtl/back/nd_admission.sv rtl/back/nd_carrier_counters.sv rtl/back/nd_pair_restart.sv \
    rtl/back/nd_regs.sv
FRONT_TESTS := fifo ram codegen gold smem ingress pair_ingress chain

TESTS += $(addprefix front_,$(FRONT_TESTS))

.PHONY: $(addprefix run-front_,$(FRONT_TESTS))

# Compile the benches without optimization. A coverage build of a bench takes about 75 CPU-s at
# -O0 against about 240 at -Os, and the longest test (front_ingress) 50 CPU-s against 21.
FRONT_FLAGS := --binary --timing --timescale 1ns/1ps -MAKEFLAGS "OPT_FAST=-O0"

$(FRONT_SIM): $(FRONT_RTL) $(FRONT_REGS) $(FRONT_TB) rtl/common.f rtl/front.f dv/front/tests.mk
	$(call verilate,$@,tb_front,$(UNIT_BUILD_JOBS),$(FRONT_FLAGS) -f rtl/common.f -f rtl/front.f \
	    $(FRONT_REGS) $(FRONT_TB))

# Same testbench with the RAM wrappers mapped onto the ASAP7 macro models
$(FRONT_MACRO_SIM): $(FRONT_RTL) $(FRONT_REGS) $(FRONT_TB) $(FRONT_MODELS) rtl/common.f rtl/front.f \
    dv/front/tests.mk
	$(call verilate,$@,tb_front,$(UNIT_BUILD_JOBS),$(FRONT_FLAGS) -DND_ASAP7_MACROS -f rtl/common.f \
	    -f rtl/front.f $(FRONT_MODELS) $(FRONT_REGS) $(FRONT_TB))

TESTS += front_ram_macros

.PHONY: run-front_ram_macros

run-front_ram_macros: $(FRONT_MACRO_SIM)
	@echo "front_ram_macros: running"
	set -o pipefail; $(FRONT_MACRO_SIM) +front_ram +verilator+seed+1 $(SIM_ARGS) | tee $(FRONT_BUILD)/front_ram_macros.log

define FRONT_RUN_RULE
run-front_$(1): $$(FRONT_SIM)
	@echo "front_$(1): running"
	set -o pipefail; $$(FRONT_SIM) +front_$(1) +verilator+seed+1 $$(SIM_ARGS) | tee $$(FRONT_BUILD)/front_$(1).log
endef

$(foreach test,$(FRONT_TESTS),$(eval $(call FRONT_RUN_RULE,$(test))))
