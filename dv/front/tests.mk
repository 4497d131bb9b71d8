# Front-end unit tests, one shared Verilator build

UNIT_BUILD_JOBS ?= 4
FRONT_BUILD := build/front
FRONT_SIM := $(FRONT_BUILD)/obj/Vtb_front
FRONT_TB := $(sort $(wildcard dv/front/*.sv))
FRONT_MODELS := dv/front/models/tb_macro_pkg.sv $(filter-out %/tb_macro_pkg.sv,$(sort $(wildcard dv/front/models/*.sv)))
FRONT_MACRO_SIM := $(FRONT_BUILD)/obj_macros/Vtb_front
FRONT_RTL := $(shell cat rtl/common.f rtl/front.f 2>/dev/null)
FRONT_TESTS := fifo ram codegen gold smem ingress chain

TESTS += $(addprefix front_,$(FRONT_TESTS))

.PHONY: $(addprefix run-front_,$(FRONT_TESTS))

$(FRONT_SIM): $(FRONT_RTL) $(FRONT_TB) rtl/common.f rtl/front.f dv/front/tests.mk
	@echo "front: building $(FRONT_SIM)"
	@mkdir -p $(FRONT_BUILD)
	$(VERILATOR) --binary --timing --assert -O2 --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	    --top-module tb_front -Mdir $(FRONT_BUILD)/obj -o Vtb_front -j $(UNIT_BUILD_JOBS) \
	    -f rtl/common.f -f rtl/front.f $(FRONT_TB) > $(FRONT_BUILD)/build.log 2>&1 \
	    || { tail -40 $(FRONT_BUILD)/build.log; exit 1; }

# Same testbench with the RAM wrappers mapped onto the ASAP7 macro models
$(FRONT_MACRO_SIM): $(FRONT_RTL) $(FRONT_TB) $(FRONT_MODELS) rtl/common.f rtl/front.f dv/front/tests.mk
	@echo "front: building $(FRONT_MACRO_SIM)"
	@mkdir -p $(FRONT_BUILD)
	$(VERILATOR) --binary --timing --assert -O2 --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	    -DND_ASAP7_MACROS --top-module tb_front -Mdir $(FRONT_BUILD)/obj_macros -o Vtb_front -j $(UNIT_BUILD_JOBS) \
	    -f rtl/common.f -f rtl/front.f $(FRONT_MODELS) $(FRONT_TB) > $(FRONT_BUILD)/build_macros.log 2>&1 \
	    || { tail -40 $(FRONT_BUILD)/build_macros.log; exit 1; }

TESTS += front_ram_macros

.PHONY: run-front_ram_macros

run-front_ram_macros: $(FRONT_MACRO_SIM)
	@echo "front_ram_macros: running"
	set -o pipefail; $(FRONT_MACRO_SIM) +front_ram +verilator+seed+1 | tee $(FRONT_BUILD)/front_ram_macros.log

define FRONT_RUN_RULE
run-front_$(1): $$(FRONT_SIM)
	@echo "front_$(1): running"
	set -o pipefail; $$(FRONT_SIM) +front_$(1) +verilator+seed+1 | tee $$(FRONT_BUILD)/front_$(1).log
endef

$(foreach test,$(FRONT_TESTS),$(eval $(call FRONT_RUN_RULE,$(test))))
