# Back-end unit tests, one shared Verilator build

BACK_BUILD := build/back
BACK_SIM := $(BACK_BUILD)/obj/Vtb_back
BACK_TB := $(sort $(wildcard dv/back/*.sv))
BACK_C := dv/back/header_check.c dv/back/admission_model.c dv/back/est_model_dpi.cpp dv/model/nd_model.cpp
BACK_RTL := $(shell cat rtl/common.f rtl/back.f 2>/dev/null)
BACK_BUILD_JOBS ?= 2
BACK_TESTS := regs_apb regs_events regs_commit regs_nearfar regs_admission_model regs_pair regs_pair_admission \
    regs_admission_limit regs_ring_lock header \
    dma_burst dma_backpressure dma_drop dma_error dma_coalesce dma_disable dma_resize est_cordic est_throughput est_reset est_wide_sum

TESTS += $(addprefix back_,$(BACK_TESTS))

.PHONY: $(addprefix run-back_,$(BACK_TESTS))

# Compile the bench without optimization. Verilator inlines the estimator bench's loops into one
# coroutine of about 12 MB of C++, which takes over ten minutes at -Os, and every back test runs
# in under a second at -O0.
$(BACK_SIM): $(BACK_RTL) $(BACK_TB) $(BACK_C) dv/model/nd_model.h sw/include/nd_rach_regs.h rtl/common.f rtl/back.f \
    dv/back/tests.mk
	$(call verilate,$@,tb_back,$(BACK_BUILD_JOBS),--binary --timing --timescale 1ns/1ps \
	    -CFLAGS "-I$(CURDIR)/sw/include -I$(CURDIR)/dv/model" -MAKEFLAGS "OPT_FAST=-O0" \
	    -f rtl/common.f -f rtl/back.f $(BACK_TB) $(addprefix $(CURDIR)/,$(BACK_C)))

define BACK_RUN_RULE
run-back_$(1): $$(BACK_SIM)
	@echo "back_$(1): running"
	set -o pipefail; $$(BACK_SIM) +back_$(1) +verilator+seed+1 $$(SIM_ARGS) | tee $$(BACK_BUILD)/back_$(1).log
endef

$(foreach test,$(BACK_TESTS),$(eval $(call BACK_RUN_RULE,$(test))))
