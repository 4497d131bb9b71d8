# Verification engine tests, one shared Verilator build

VERILATOR ?= verilator
UNIT_BUILD_JOBS ?= 4
VERIFY_BUILD := build/verify
VERIFY_SIM := $(VERIFY_BUILD)/obj/Vtb_verify
VERIFY_TB := dv/verify/tb_verify.sv
VERIFY_CPP := dv/verify/tb_verify_dpi.cpp dv/model/nd_model.cpp
VERIFY_RTL := $(shell cat rtl/common.f rtl/verify.f 2>/dev/null) rtl/front/nd_code_block.sv \
    rtl/front/nd_smem_arb.sv rtl/front/nd_sample_mem.sv
VERIFY_FLAGS := --binary --timing --timescale 1ns/1ps --x-assign unique --x-initial unique \
    -MAKEFLAGS "OPT_FAST=-O2" -CFLAGS "-I$(CURDIR)/dv/model" -f rtl/common.f rtl/front/nd_code_block.sv \
    rtl/front/nd_smem_arb.sv rtl/front/nd_sample_mem.sv -f rtl/verify.f $(VERIFY_TB) $(VERIFY_CPP)

# Test name, scenario, seed and options: s to read through the design's sample memory, w to
# start every chip count 3 N_W short of 2^32
VERIFY_CASES := basic:0 modes:1 full64:2 backlog:3 kill:4 lastword:5 drop:6 reset:7 reuse:8 kill_random:9 rr:10 full64_seed2:2:2 kill_random_seed3:9:3 \
    chipmatch:11 rr_zero:12 rr_together:13 restart:14 worst_lag:15 basic_smem:0:1:s full64_smem:2:1:s lastword_smem:5:1:s \
    pair_basic:16 pair_lastword:17 pair_lag1024:18 pair_basic_smem:16:1:s \
    full64_wrap:2:1:w modes_wrap:1:1:w drop_wrap:6:1:w pair_basic_wrap:16:1:sw
VERIFY_TESTS := $(foreach case,$(VERIFY_CASES),$(word 1,$(subst :, ,$(case))))

TESTS += $(addprefix verify_,$(VERIFY_TESTS))

.PHONY: $(addprefix run-verify_,$(VERIFY_TESTS))

$(VERIFY_SIM): $(VERIFY_RTL) $(VERIFY_TB) $(VERIFY_CPP) dv/model/nd_model.h rtl/common.f rtl/verify.f dv/verify/tests.mk
	$(call verilate,$@,tb_verify,$(UNIT_BUILD_JOBS),$(VERIFY_FLAGS))

define VERIFY_RUN_RULE
run-verify_$(1): $$(VERIFY_SIM)
	@echo "verify_$(1): running"
	set -o pipefail; $$(VERIFY_SIM) +test=$(2) +seed=$(or $(3),1) +verilator+seed+$(or $(3),1) \
	    +verilator+rand+reset+2 $(if $(findstring s,$(4)),+smem) $(if $(findstring w,$(4)),+wrap) \
	    $$(SIM_ARGS) | tee $$(VERIFY_BUILD)/verify_$(1).log
endef

$(foreach case,$(VERIFY_CASES),$(eval $(call VERIFY_RUN_RULE,$(word 1,$(subst :, ,$(case))),$(word 2,$(subst :, ,$(case))),$(word 3,$(subst :, ,$(case))),$(word 4,$(subst :, ,$(case))))))

# Reduced engine at the layout size, built apart from the full one
VERIFY_SMALL_BUILD := $(VERIFY_BUILD)/small
VERIFY_SMALL_SIM := $(VERIFY_SMALL_BUILD)/obj/Vtb_verify
VERIFY_SMALL_SIZE := -GLANES=2 -GCONTEXTS=16 -GCARRIERS=4 -GSTATE_ROWS=64
VERIFY_SMALL_CASES := small_backlog:3 small_kill:4 small_drop:6 small_chipmatch:11 small_kill_smem:4:1:s
VERIFY_SMALL_TESTS := $(foreach case,$(VERIFY_SMALL_CASES),$(word 1,$(subst :, ,$(case))))

TESTS += $(addprefix verify_,$(VERIFY_SMALL_TESTS))

.PHONY: $(addprefix run-verify_,$(VERIFY_SMALL_TESTS))

$(VERIFY_SMALL_SIM): $(VERIFY_RTL) $(VERIFY_TB) $(VERIFY_CPP) dv/model/nd_model.h rtl/common.f rtl/verify.f dv/verify/tests.mk
	$(call verilate,$@,tb_verify,$(UNIT_BUILD_JOBS),$(VERIFY_SMALL_SIZE) $(VERIFY_FLAGS))

define VERIFY_SMALL_RUN_RULE
run-verify_$(1): $$(VERIFY_SMALL_SIM)
	@echo "verify_$(1): running on the reduced engine"
	set -o pipefail; $$(VERIFY_SMALL_SIM) +test=$(2) +seed=$(or $(3),1) +verilator+seed+$(or $(3),1) \
	    +verilator+rand+reset+2 $(if $(findstring s,$(4)),+smem) $(if $(findstring w,$(4)),+wrap) \
	    $$(SIM_ARGS) | tee $$(VERIFY_SMALL_BUILD)/verify_$(1).log
endef

$(foreach case,$(VERIFY_SMALL_CASES),$(eval $(call VERIFY_SMALL_RUN_RULE,$(word 1,$(subst :, ,$(case))),$(word 2,$(subst :, ,$(case))),$(word 3,$(subst :, ,$(case))),$(word 4,$(subst :, ,$(case))))))
