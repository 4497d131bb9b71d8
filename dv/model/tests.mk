# Reference model tests and Monte Carlo study

MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
MODEL_LIB_SRCS := $(MODEL_DIR)/nd_model.cpp $(MODEL_DIR)/nd_model_top.cpp $(MODEL_DIR)/nd_channel.cpp
MODEL_HDRS := $(MODEL_DIR)/nd_model.h $(MODEL_DIR)/nd_channel.h
MODEL_TEST_NAMES := gold walsh arith pair cordic cordic_norm preamble noise peaks controller admission \
    block_pti block_tick block_mdp block_collision block_converge_race block_reconfig block_missed \
    block_two_carriers block_noise_only displace no_displace tomb_free renewal nearfar_rules \
    cuw_rule search_ref search_race nearfar_block nearfar_off

TESTS += $(addprefix model_,$(MODEL_TEST_NAMES)) model_mc_quick

$(MODEL_BUILD)/nd_model_test: $(MODEL_LIB_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/nd_model_test.cpp
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_LIB_SRCS) $(MODEL_DIR)/nd_model_test.cpp

MODEL_MC_SRCS := $(MODEL_DIR)/nd_mc.cpp $(MODEL_DIR)/nd_false_alarm_mc.cpp $(MODEL_DIR)/nd_strong_mc.cpp

$(MODEL_BUILD)/nd_mc: $(MODEL_LIB_SRCS) $(MODEL_HDRS) $(MODEL_MC_SRCS) $(MODEL_DIR)/nd_mc.h \
    $(MODEL_DIR)/nd_mc_acquisition.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -pthread -o $@ $(MODEL_LIB_SRCS) $(MODEL_MC_SRCS)

$(addprefix run-model_,$(MODEL_TEST_NAMES)): run-model_%: $(MODEL_BUILD)/nd_model_test
	$(MODEL_BUILD)/nd_model_test $*

run-model_mc_quick: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --quick

# Full Monte Carlo study, outside CI
MC_THREADS ?= 3
.PHONY: mc fa-case
mc: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS)
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --losses

# Miss rate of the operating point at high Ec/N0, outside CI
.PHONY: mc-deep
mc-deep: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --operating --fixed --trials 30000 \
	    --noise-slots 1200 --ec -20 -20 1
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --operating --fixed --trials 30000 \
	    --noise-slots 1200 --ec -19.5 -19.5 1

# Limits of top_false_alarm, committed in dv/tests/cases
fa-case: $(MODEL_BUILD)/nd_mc
	@mkdir -p dv/tests/cases
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --case dv/tests/cases/false_alarm_limits.txt

# False reports near one strong terminal, outside CI. The rows of each ending guard come from
# the same trials as the product rules.
STRONG_GUARDS := --guard 0x40/all/mdp --guard 0x40/all/both --guard 0x10/all/both \
    --guard 0x40/64/mdp
.PHONY: mc-strong mc-guard
mc-strong: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --strong --threads $(MC_THREADS) --nw 4096 --m 256 --r 8 \
	    --levels none,-16,-11,-6,-1 --trials 2000 $(STRONG_GUARDS)
	$(MODEL_BUILD)/nd_mc --strong --threads $(MC_THREADS) --nw 2048 --m 128 --r 8 \
	    --levels none,-16,-11,-6,-1.9,-1,0 --trials 2000 $(STRONG_GUARDS)
	$(MODEL_BUILD)/nd_mc --strong --threads $(MC_THREADS) --nw 4096 --m 256 --r 8 \
	    --levels none,-6,-1 --weak -21 --trials 1000 --examples 0 $(STRONG_GUARDS)

# Cost of the ending guards at the operating point, on the trials of make mc
mc-guard: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --operating --fixed $(STRONG_GUARDS)
