# Multi-dwell controller tests, one shared Verilator build

VERILATOR ?= verilator
CONTROLLER_BUILD := build/controller
CONTROLLER_SIM := $(CONTROLLER_BUILD)/obj/Vtb_controller
CONTROLLER_TB := dv/controller/tb_controller.sv dv/controller/tb_controller_tests.svh
CONTROLLER_C := dv/controller/ctrl_model_dpi.cpp dv/model/nd_model.cpp
CONTROLLER_RTL := $(shell cat rtl/common.f rtl/controller.f 2>/dev/null) rtl/verify/nd_verify_pkg.sv
CONTROLLER_TESTS := pti mdp reject nmd0 cuw_md late_find same_sig collision sidelobe sidelobe_write \
    timeout ver_rule dp_full dup_order \
    tomb_race tomb_renew tomb_free tomb_evict \
    kill_dup kill_timeout kill_reconfig all_busy displace displace_wait displace_guard \
    displace_race displace_restart reset \
    nearfar_192 nearfar_new nearfar_old nearfar_first nearfar_off nearfar_miss nearfar_ending \
    cuw_cpre live_cpre running \
    random random_nearfar random_pair weight_displace pair_restart restart_cand \
    restart_tomb

TESTS += $(addprefix controller_,$(CONTROLLER_TESTS))

.PHONY: $(addprefix run-controller_,$(CONTROLLER_TESTS))

# Compile the bench without optimization. Its test sequences make a 7 MB source file, and the
# build and the tests together take about 370 CPU-s at -O0 against 600 at -Os.
$(CONTROLLER_SIM): $(CONTROLLER_RTL) $(CONTROLLER_TB) $(CONTROLLER_C) dv/model/nd_model.h rtl/common.f \
    rtl/controller.f dv/controller/tests.mk
	$(call verilate,$@,tb_controller,2,--binary --timing --timescale 1ns/1ps -Idv/controller \
	    -CFLAGS "-I$(CURDIR)/dv/model" -MAKEFLAGS "OPT_FAST=-O0" \
	    -f rtl/common.f rtl/verify/nd_verify_pkg.sv -f rtl/controller.f dv/controller/tb_controller.sv \
	    $(addprefix $(CURDIR)/,$(CONTROLLER_C)))

define CONTROLLER_RUN_RULE
run-controller_$(1): $$(CONTROLLER_SIM)
	@echo "controller_$(1): running"
	set -o pipefail; $$(CONTROLLER_SIM) +test=$(1) +verilator+seed+1 $$(SIM_ARGS) | tee $$(CONTROLLER_BUILD)/controller_$(1).log
endef

$(foreach test,$(CONTROLLER_TESTS),$(eval $(call CONTROLLER_RUN_RULE,$(test))))
