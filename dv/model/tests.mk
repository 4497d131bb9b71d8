# Reference model tests and Monte Carlo study

MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
MODEL_LIB_SRCS := $(MODEL_DIR)/nd_model.cpp $(MODEL_DIR)/nd_model_top.cpp $(MODEL_DIR)/nd_channel.cpp
MODEL_HDRS := $(MODEL_DIR)/nd_model.h $(MODEL_DIR)/nd_channel.h
MODEL_TEST_NAMES := gold walsh arith pair cordic cordic_norm preamble noise peaks controller admission \
    block_pti block_tick block_mdp block_collision block_converge_race block_reconfig block_missed \
    block_two_carriers block_noise_only displace no_displace tomb_free renewal

TESTS += $(addprefix model_,$(MODEL_TEST_NAMES)) model_mc_quick

$(MODEL_BUILD)/nd_model_test: $(MODEL_LIB_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/nd_model_test.cpp
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_LIB_SRCS) $(MODEL_DIR)/nd_model_test.cpp

MODEL_MC_SRCS := $(MODEL_DIR)/nd_mc.cpp $(MODEL_DIR)/nd_false_alarm_mc.cpp

$(MODEL_BUILD)/nd_mc: $(MODEL_LIB_SRCS) $(MODEL_HDRS) $(MODEL_MC_SRCS) $(MODEL_DIR)/nd_mc.h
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
