# Top-level tests, one shared Verilator build of nd_rach_top

TOP_BUILD := build/top
TOP_SIM := $(TOP_BUILD)/obj/Vnd_rach_top
TOP_RTL_LIST := rtl/nd_rach.f
TOP_RTL_FILES := $(shell sed -n 's/^-f //p' $(TOP_RTL_LIST) 2>/dev/null | xargs cat 2>/dev/null)
TOP_RTL := $(filter %.sv %.svh %.v,$(TOP_RTL_FILES)) rtl/nd_rach_top.sv
TOP_TB_SRC := $(sort $(wildcard dv/top/*.cpp))
TOP_TB_HDR := $(sort $(wildcard dv/top/*.h))
TOP_MODEL_SRC := $(filter-out %_test.cpp %_mc.cpp %main.cpp,$(sort $(wildcard dv/model/nd_*.cpp)))
TOP_MODEL_HDR := $(sort $(wildcard dv/model/*.h))
TOP_SEED ?= 1
TOP_ARGS ?=
TOP_BUILD_JOBS ?= 8

# Tests run by make test
TOP_TESTS := regs reset discards single timings noise_only endings nmd0 quarter_mdp ring_full \
    axi_error coalesce frame_tick latency late_find collision reconfig reset_traffic burst64 \
    false_alarm envelope long_words nmd3_cuw rates freq_edge stop_in_job code_in_job \
    random_1 random_2 random_3 random_4 ring_resize renew_evict nearfar_edge nearfar_weak \
    nearfar_carriers nearfar_cuw nearfar_strong nearfar_drop error_wrap stall_disable reset_burst \
    code_live error_disabled resize_waiting error_w_ahead code_after_commit code_pending \
    late_start verify_load running_pair ring_enlarge ring_shrink ring_resize_flight \
    ring_move_flight ring_move_halted tick_moved_twice tick_aligned_moved tick_moved_many \
    tick_random restart_release_1 restart_release_2 restart_release_3 restart_release_4

# Paired carriers, failing until the block pairs carriers
TOP_TESTS += pair_regs pair_single pair_mix pair_tick pair_swap pair_lost pair_live pair_pending \
    pair_sweep random_pair_1 random_pair_2 pair_second_stop pair_tick_twice restart_release_5

# Restarts of a single carrier and of a pair over the release of a search job's candidates
TOP_TESTS += restart_release_enable restart_release_pair restart_release_commit

# Long tests, left out of make test to keep CI near its time and run by make run-top_<name>
TOP_ALONE_TESTS := churn renew_evict_long renew_scan renew_scan_pass1 sidelobe_write slow_long \
    stall_full stop_full reset_full verify_load_aligned verify_load_commit

# Long paired-carrier tests: the restart sweeps over the 41 cycles of a 5.12 Mcps beat, the pair
# envelope, the late-find case and the running reject beside eight late paired contexts
TOP_ALONE_TESTS += pair_sweep_boundary pair_sweep_commit pair_sweep_enable pair_sweep_code \
    pair_envelope pair_late_find pair_running_reject

TESTS += $(addprefix top_,$(TOP_TESTS)) top_harness top_levels

.PHONY: $(addprefix run-top_,$(TOP_TESTS) $(TOP_ALONE_TESTS)) run-top_harness run-top_levels
.PHONY: top-sim

# Checkers and drivers against a behavioural stand-in of the ports
$(TOP_BUILD)/tb_selftest: dv/top/selftest/tb_selftest.cpp $(TOP_TB_HDR)
	@mkdir -p $(TOP_BUILD)
	$(CXX) -O2 -std=c++17 -Wall -Idv/top -o $@ dv/top/selftest/tb_selftest.cpp

run-top_harness: $(TOP_BUILD)/tb_selftest
	set -o pipefail; $(TOP_BUILD)/tb_selftest | tee $(TOP_BUILD)/top_harness.log

# Model word statistics at the level that makes a terminal expected
$(TOP_BUILD)/tb_levels: dv/top/selftest/tb_levels.cpp dv/top/tb_levels.h $(TOP_MODEL_SRC) \
    $(TOP_MODEL_HDR)
	@mkdir -p $(TOP_BUILD)
	$(CXX) -O2 -std=c++17 -Wall -Idv/top -Idv/model -o $@ dv/top/selftest/tb_levels.cpp \
	    $(TOP_MODEL_SRC)

run-top_levels: $(TOP_BUILD)/tb_levels
	set -o pipefail; $(TOP_BUILD)/tb_levels | tee $(TOP_BUILD)/top_levels.log

top-sim: $(TOP_SIM)

# Split generated functions past 5,000 statements. Unsplit, the controller's unrolled context
# state makes one function that takes about 200 CPU-s to compile, and the whole build takes twice
# the CPU time.
$(TOP_SIM): $(TOP_RTL_LIST) $(TOP_RTL) $(TOP_TB_SRC) $(TOP_TB_HDR) $(TOP_MODEL_SRC) \
    $(TOP_MODEL_HDR) dv/top/tests.mk
	$(call verilate,$@,nd_rach_top,$(TOP_BUILD_JOBS),--cc --exe --build --x-assign unique \
	    --x-initial unique --output-split-cfuncs 5000 -MAKEFLAGS "OPT_FAST=-O2" \
	    -CFLAGS "-std=c++17 -I$(abspath dv/top) -I$(abspath dv/model)" \
	    -f $(TOP_RTL_LIST) $(abspath $(TOP_TB_SRC) $(TOP_MODEL_SRC)))

define TOP_RUN_RULE
run-top_$(1): $$(TOP_SIM)
	@echo "top_$(1): running"
	set -o pipefail; $$(TOP_SIM) +test=$(1) +seed=$$(TOP_SEED) +verilator+rand+reset+2 \
	    +verilator+seed+$$(TOP_SEED) $$(TOP_ARGS) $$(SIM_ARGS) | tee $$(TOP_BUILD)/top_$(1).log
endef

$(foreach test,$(TOP_TESTS) $(TOP_ALONE_TESTS),$(eval $(call TOP_RUN_RULE,$(test))))
