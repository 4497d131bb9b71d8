# Reference model tests and Monte Carlo study

MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
MODEL_LIB_SRCS := $(MODEL_DIR)/nd_model.cpp $(MODEL_DIR)/nd_model_top.cpp $(MODEL_DIR)/nd_channel.cpp
MODEL_HDRS := $(MODEL_DIR)/nd_model.h $(MODEL_DIR)/nd_channel.h
MODEL_TEST_NAMES := gold walsh arith pair cordic cordic_norm preamble noise peaks controller admission \
    block_pti block_tick block_tick_aligned block_mdp block_collision block_converge_race block_reconfig block_missed \
    block_two_carriers block_noise_only displace no_displace tomb_free renewal nearfar_rules \
    cuw_rule search_ref search_race nearfar_block nearfar_off nearfar_ending running_rule \
    pair_search pair_word pair_order weight_alloc weight_displace pair_admission pair_report \
    pair_restart_align pair_commit_refusal pair_sample_order pair_live_restart pair_frame_tick \
    dual_channel

TESTS += $(addprefix model_,$(MODEL_TEST_NAMES)) model_mc_quick model_dualpol_mc_quick

$(MODEL_BUILD)/nd_model_test: $(MODEL_LIB_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/nd_model_test.cpp
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_LIB_SRCS) $(MODEL_DIR)/nd_model_test.cpp

MODEL_MC_COMMON := $(MODEL_DIR)/nd_mc_common.cpp $(MODEL_DIR)/nd_false_alarm_mc.cpp
MODEL_MC_SRCS := $(MODEL_DIR)/nd_mc.cpp $(MODEL_DIR)/nd_strong_mc.cpp $(MODEL_MC_COMMON)

$(MODEL_BUILD)/nd_mc: $(MODEL_LIB_SRCS) $(MODEL_HDRS) $(MODEL_MC_SRCS) $(MODEL_DIR)/nd_mc.h \
    $(MODEL_DIR)/nd_mc_acquisition.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -pthread -o $@ $(MODEL_LIB_SRCS) $(MODEL_MC_SRCS)

$(addprefix run-model_,$(MODEL_TEST_NAMES)): run-model_%: $(MODEL_BUILD)/nd_model_test
	$(MODEL_BUILD)/nd_model_test $*

run-model_mc_quick: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --quick

DUALPOL_MC := $(MODEL_BUILD)/nd_dualpol_mc

$(DUALPOL_MC): $(MODEL_LIB_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/nd_dualpol_mc.cpp $(MODEL_MC_COMMON) \
    $(MODEL_DIR)/nd_mc.h $(MODEL_DIR)/nd_mc_acquisition.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -pthread -o $@ $(MODEL_LIB_SRCS) $(MODEL_MC_COMMON) \
	    $(MODEL_DIR)/nd_dualpol_mc.cpp

run-model_dualpol_mc_quick: $(DUALPOL_MC)
	$(DUALPOL_MC) --quick

# Full Monte Carlo study, outside CI. MC_NEARFAR is the recommended NEARFAR of the operating
# point (N_W 4096, M 256, 5.12 Mcps) from make mc-sidelobes.
MC_THREADS ?= 3
MC_NEARFAR ?= 71

# Study option of rule 1 for the acquisition, strong-terminal and running-pair studies. A
# CUW_SHIFT n above 0 compares 2^n times the CUW statistic with the word's Cpre statistic, which
# is not the specified rule and not the block's.
CUW_SHIFT ?= 0
CUW_STUDY = $(if $(filter-out 0,$(CUW_SHIFT)),--cuw-shift $(CUW_SHIFT))
.PHONY: mc mc-operating fa-case
mc: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --nearfar $(MC_NEARFAR) $(CUW_STUDY)
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --losses

# Operating point alone, the figures of the algorithm specification
mc-operating: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --operating --nearfar $(MC_NEARFAR) \
	    $(CUW_STUDY)

# Miss rate of the operating point at high Ec/N0, outside CI
.PHONY: mc-deep
mc-deep: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --operating --fixed --trials 30000 \
	    --noise-slots 1200 --ec -20 -20 1 --nearfar $(MC_NEARFAR) $(CUW_STUDY)
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --operating --fixed --trials 30000 \
	    --noise-slots 1200 --ec -19.5 -19.5 1 --nearfar $(MC_NEARFAR) $(CUW_STUDY)

# Miss rate of the operating point from -18.5 to -17 dB, outside CI
DEEP_RUN = $(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --operating --fixed --trials 30000 \
    --noise-slots 1200 --nearfar $(MC_NEARFAR) $(CUW_STUDY)
.PHONY: mc-deep-high
mc-deep-high: $(MODEL_BUILD)/nd_mc
	$(DEEP_RUN) --ec -18.5 -18.5 1
	$(DEEP_RUN) --ec -18 -18 1
	$(DEEP_RUN) --ec -17.5 -17.5 1
	$(DEEP_RUN) --ec -17 -17 1

# Limits of top_false_alarm, committed in dv/tests/cases
fa-case: $(MODEL_BUILD)/nd_mc
	@mkdir -p dv/tests/cases
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --case dv/tests/cases/false_alarm_limits.txt

# Noise-free sidelobe profile of every N_W, M and chip rate, and the recommended NEARFAR
.PHONY: mc-sidelobes
mc-sidelobes: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --strong --threads $(MC_THREADS) --sidelobe-table

# Sidelobe ratio of one terminal at each offset step up to 1/(2 M Tc), the estimator's range, or
# 3 kHz where that is wider, for the combinations of the strong-terminal study
SWEEP_RUN = $(MODEL_BUILD)/nd_mc --strong --sidelobes --trials 0 --r 8
.PHONY: mc-sidelobes-range mc-sidelobes-range-other
mc-sidelobes-range: $(MODEL_BUILD)/nd_mc
	$(SWEEP_RUN) --nw 4096 --m 256 --rate 5.12 --max-offset 10000 --sweep-step 500
	$(SWEEP_RUN) --nw 4096 --m 256 --rate 2.56 --max-offset 5000 --sweep-step 250
	$(SWEEP_RUN) --nw 4096 --m 256 --rate 1.28 --max-offset 3000 --sweep-step 125
	$(SWEEP_RUN) --nw 4096 --m 512 --rate 5.12 --max-offset 5000 --sweep-step 250
	$(SWEEP_RUN) --nw 4096 --m 512 --rate 2.56 --max-offset 3000 --sweep-step 125
	$(SWEEP_RUN) --nw 4096 --m 512 --rate 1.28 --max-offset 3000 --sweep-step 62.5
	$(SWEEP_RUN) --nw 2048 --m 128 --rate 5.12 --max-offset 20000 --sweep-step 1000
	$(SWEEP_RUN) --nw 2048 --m 128 --rate 2.56 --max-offset 10000 --sweep-step 500
	$(SWEEP_RUN) --nw 2048 --m 128 --rate 1.28 --max-offset 5000 --sweep-step 250

# The other combinations at 5.12 Mcps. The ratio depends on the offset only through f Tc, so this
# also gives the lower chip rates up to their own 1/(2 M Tc).
mc-sidelobes-range-other: $(MODEL_BUILD)/nd_mc
	$(SWEEP_RUN) --nw 4096 --m 128 --rate 5.12 --max-offset 20000 --sweep-step 1000
	$(SWEEP_RUN) --nw 2048 --m 256 --rate 5.12 --max-offset 10000 --sweep-step 500
	$(SWEEP_RUN) --nw 2048 --m 512 --rate 5.12 --max-offset 5000 --sweep-step 250
	$(SWEEP_RUN) --nw 1024 --m 128 --rate 5.12 --max-offset 20000 --sweep-step 1000
	$(SWEEP_RUN) --nw 1024 --m 256 --rate 5.12 --max-offset 10000 --sweep-step 500
	$(SWEEP_RUN) --nw 1024 --m 512 --rate 5.12 --max-offset 5000 --sweep-step 250

# False reports and live false contexts near one strong terminal, outside CI, at the recommended
# NEARFAR, and the operating point's run also at NEARFAR 0 on the same trials. M 512 at 1.28 Mcps
# is unprotected at 3 kHz, so that run takes the value for offsets up to 1/(2 M Tc), 1.25 kHz.
STRONG_RUN = $(MODEL_BUILD)/nd_mc --strong --threads $(MC_THREADS) --r 8 $(CUW_STUDY)
STRONG_LEVELS := -21,-6,-1,0
STRONG_TRIALS ?= 600
.PHONY: mc-strong mc-strong-4096-256 mc-strong-4096-512 mc-strong-2048-128 mc-strong-weak \
    mc-strong-edge mc-guard
mc-strong: mc-strong-4096-256 mc-strong-4096-512 mc-strong-4096-512-l8 mc-strong-2048-128 \
    mc-strong-long mc-strong-weak mc-strong-edge mc-strong-multi mc-strong-multi-long \
    mc-strong-multi-3k

mc-strong-4096-256: $(MODEL_BUILD)/nd_mc
	$(STRONG_RUN) --nw 4096 --m 256 --rate 5.12 --nearfar 71,0 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS)
	$(STRONG_RUN) --nw 4096 --m 256 --rate 2.56 --nearfar 73 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS)
	$(STRONG_RUN) --nw 4096 --m 256 --rate 1.28 --nearfar 169 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS)

mc-strong-4096-512: $(MODEL_BUILD)/nd_mc
	$(STRONG_RUN) --nw 4096 --m 512 --rate 5.12 --nearfar 55 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS)
	$(STRONG_RUN) --nw 4096 --m 512 --rate 2.56 --nearfar 131 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS)
	$(STRONG_RUN) --nw 4096 --m 512 --rate 1.28 --nearfar 87 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS) --max-offset 1250
	$(STRONG_RUN) --nw 4096 --m 512 --rate 5.12 --nearfar 55,0 --levels none --trials 300

# N_W 4096, M 512 with the thresholds recommended for L 8 carriers, on noise alone and near one
# terminal, down to -23 dB for the miss rate
L8_THRESHOLDS = --xi-cpre $(L8_XI_CPRE) --xi-ver $(L8_XI_VER) --xi-cuw $(L8_XI_CUW)
L8_XI_CPRE ?= 0x60
L8_XI_VER ?= 0x28
L8_XI_CUW ?= 0x60
.PHONY: mc-strong-4096-512-l8
mc-strong-4096-512-l8: $(MODEL_BUILD)/nd_mc
	$(STRONG_RUN) --nw 4096 --m 512 --rate 5.12 --nearfar 55 --levels none --trials 1500 \
	    $(L8_THRESHOLDS)
	$(STRONG_RUN) --nw 4096 --m 512 --rate 5.12 --nearfar 55 --levels -23,-21,-6,-1,0 \
	    --trials $(STRONG_TRIALS) $(L8_THRESHOLDS)
	$(STRONG_RUN) --nw 4096 --m 512 --rate 2.56 --nearfar 131 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS) $(L8_THRESHOLDS)
	$(STRONG_RUN) --nw 4096 --m 512 --rate 1.28 --nearfar 87 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS) --max-offset 1250 $(L8_THRESHOLDS)

mc-strong-2048-128: $(MODEL_BUILD)/nd_mc
	$(STRONG_RUN) --nw 2048 --m 128 --rate 5.12 --nearfar 127 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS)
	$(STRONG_RUN) --nw 2048 --m 128 --rate 2.56 --nearfar 129 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS)
	$(STRONG_RUN) --nw 2048 --m 128 --rate 1.28 --nearfar 142 --levels $(STRONG_LEVELS) \
	    --trials $(STRONG_TRIALS)

# Longer runs at -6 dB where 600 trials left a single false report above the 1e-3 bound
.PHONY: mc-strong-long
mc-strong-long: $(MODEL_BUILD)/nd_mc
	$(STRONG_RUN) --nw 4096 --m 256 --rate 2.56 --nearfar 73 --levels -6 --trials 2400 \
	    --examples 5
	$(STRONG_RUN) --nw 2048 --m 128 --rate 5.12 --nearfar 127 --levels -6 --trials 2400 \
	    --examples 5

# Two and three strong terminals on one carrier, at -6 to 0 dB, offsets within 1/(2 M Tc), first
# chips inside the window and starting in slots 0 to 2, with one terminal at MULTI_WEAK dB on
# another signature. Each case runs again on the same trials without noise, with the thresholds
# of noise alone. NEARFAR takes the recommended value, twice the largest sidelobe ratio over the
# whole offset range (make mc-sidelobes-range), twice the recommended value and 0.
MULTI_TRIALS ?= 400
MULTI_WEAK ?= -21
MULTI_RUN = $(STRONG_RUN) --levels 0 --spread 6 --start-slots 2 --weak $(MULTI_WEAK) \
    --examples 3 --trials $(MULTI_TRIALS)
MULTI_4096_256 = --nw 4096 --m 256 --rate 5.12 --max-offset 10000 --nearfar 71,99,142,0
MULTI_2048_128 = --nw 2048 --m 128 --rate 5.12 --max-offset 20000 --nearfar 127,220,254,0
.PHONY: mc-strong-multi
mc-strong-multi: $(MODEL_BUILD)/nd_mc
	$(MULTI_RUN) $(MULTI_4096_256) --terminals 2 2 --explain
	$(MULTI_RUN) $(MULTI_4096_256) --terminals 2 2 --domain clean
	$(MULTI_RUN) $(MULTI_4096_256) --terminals 3 3 --explain
	$(MULTI_RUN) $(MULTI_4096_256) --terminals 3 3 --domain clean
	$(MULTI_RUN) $(MULTI_2048_128) --terminals 2 2 --explain
	$(MULTI_RUN) $(MULTI_2048_128) --terminals 2 2 --domain clean
	$(MULTI_RUN) $(MULTI_2048_128) --terminals 3 3 --explain
	$(MULTI_RUN) $(MULTI_2048_128) --terminals 3 3 --domain clean

# The cases of mc-strong-multi with noise on four times the trials, for the false-report bound
.PHONY: mc-strong-multi-long
mc-strong-multi-long: $(MODEL_BUILD)/nd_mc
	$(MULTI_RUN) $(MULTI_4096_256) --terminals 2 2 --trials 1600 --explain
	$(MULTI_RUN) $(MULTI_4096_256) --terminals 3 3 --trials 1600 --explain
	$(MULTI_RUN) $(MULTI_2048_128) --terminals 2 2 --trials 1600 --explain
	$(MULTI_RUN) $(MULTI_2048_128) --terminals 3 3 --trials 1600 --explain

# Three strong terminals with offsets within 3 kHz, the range over which the recommended NEARFAR
# is measured
.PHONY: mc-strong-multi-3k
mc-strong-multi-3k: $(MODEL_BUILD)/nd_mc
	$(MULTI_RUN) $(MULTI_4096_256) --terminals 3 3 --trials 1600 --explain --max-offset 3000
	$(MULTI_RUN) $(MULTI_2048_128) --terminals 3 3 --trials 1600 --explain --max-offset 3000

# A terminal at -21 dB next to a stronger one on another signature
mc-strong-weak: $(MODEL_BUILD)/nd_mc
	$(STRONG_RUN) --nw 4096 --m 256 --rate 5.12 --nearfar 71,0 --weak -21 \
	    --levels none,-6,-5,-4,-3,-2,-1 --trials 400 --examples 0
	$(STRONG_RUN) --nw 4096 --m 256 --rate 5.12 --nearfar 71,0 --weak -21 \
	    --levels -12,-10,-8 --trials 400 --examples 0

# A terminal at or past the window edge (96 to 110 chips), and a dropped job in its preamble
mc-strong-edge: $(MODEL_BUILD)/nd_mc
	$(STRONG_RUN) --nw 4096 --m 256 --rate 5.12 --nearfar 71,0 --delay 96 110 \
	    --levels -11,-6,-1,0 --trials 300
	$(STRONG_RUN) --nw 4096 --m 256 --rate 5.12 --nearfar 71,0 --delay 96 96 \
	    --levels -1,0 --trials 300
	$(STRONG_RUN) --nw 4096 --m 256 --rate 5.12 --nearfar 71,0 --drop-job 1 \
	    --levels -6,-1,0 --trials 300

# Cost of the ending guards at the operating point, on the trials of make mc
STRONG_GUARDS := --guard 0x40/all/mdp --guard 0x40/all/both --guard 0x10/all/both \
    --guard 0x40/64/mdp
mc-guard: $(MODEL_BUILD)/nd_mc
	$(MODEL_BUILD)/nd_mc --threads $(MC_THREADS) --operating --fixed $(STRONG_GUARDS) \
	    $(CUW_STUDY)

# Strong terminals of one signature on an N_W 2048, M 128, R 5, N_MD 3 carrier, outside CI. The
# case target replays carrier 8 of top_random_2 at TOP_SEED=13 in the model, as drawn and with
# noise, terminals or offsets taken away. The pair target measures the false reports near two
# terminals 10 to 60 chips apart, and the context target the same with offsets up to 18 kHz,
# near a third terminal of another signature, on noise alone at N_MD 3, 2 and 1, and at one
# terminal near the threshold.
PAIR_MC := $(MODEL_BUILD)/nd_pair_mc
PAIR_THREADS ?= 2
PAIR_TRIALS ?= 2400
PAIR_RUN = $(PAIR_MC) --pairs --threads $(PAIR_THREADS) $(CUW_STUDY)
.PHONY: mc-same-sig-case mc-same-sig-pair mc-same-sig-context

$(PAIR_MC): $(MODEL_LIB_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/nd_pair_mc.cpp \
    $(MODEL_DIR)/nd_false_alarm_mc.cpp $(MODEL_DIR)/nd_mc.h $(MODEL_DIR)/nd_mc_acquisition.h \
    dv/top/tb_levels.h dv/top/tb_nearfar.h dv/top/tb_draw.h dv/top/tb_draw.cpp
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -pthread -I$(MODEL_DIR) -Idv/top -o $@ $(MODEL_LIB_SRCS) \
	    $(MODEL_DIR)/nd_false_alarm_mc.cpp $(MODEL_DIR)/nd_pair_mc.cpp dv/top/tb_draw.cpp

mc-same-sig-case: $(PAIR_MC)
	$(PAIR_MC) --scenario 13 --test 2 --carrier 8 $(CUW_STUDY)

mc-same-sig-pair: $(PAIR_MC)
	$(PAIR_RUN) --trials $(PAIR_TRIALS)

mc-same-sig-context: $(PAIR_MC)
	$(PAIR_RUN) --trials 1200 --max-offset 18000
	$(PAIR_RUN) --trials 1200 --third
	$(PAIR_RUN) --trials 1200 --noise-only
	$(PAIR_RUN) --trials 1200 --noise-only --nmd 2
	$(PAIR_RUN) --trials 1200 --noise-only --nmd 1
	$(PAIR_RUN) --trials 1000 --single --low-db -19 --high-db -16
	$(PAIR_RUN) --trials 1000 --single --low-db -19 --high-db -16 --nmd 1

# Recommended N_MD of each R on noise alone, outside CI, with the operating point's thresholds
# (L 16): the recommended value for about 13,500 word periods and one more for about 4,500
# (20,000 at R 4)
NOISE_RUN = $(MODEL_BUILD)/nd_mc --strong --threads $(MC_THREADS) --examples 0 $(CUW_STUDY)
NMD_RUN = $(NOISE_RUN) --levels none --nw 4096 --m 256 --rate 5.12 --nearfar 71
.PHONY: mc-noise-nmd
mc-noise-nmd: $(MODEL_BUILD)/nd_mc
	$(NMD_RUN) --r 4 --nmd 0 --trials 2700
	$(NMD_RUN) --r 4 --nmd 1 --trials 4000
	$(NMD_RUN) --r 5 --nmd 1 --trials 2250
	$(NMD_RUN) --r 5 --nmd 2 --trials 750
	$(NMD_RUN) --r 6 --nmd 2 --trials 1929
	$(NMD_RUN) --r 6 --nmd 3 --trials 643
	$(NMD_RUN) --r 7 --nmd 3 --trials 1688
	$(NMD_RUN) --r 7 --nmd 4 --trials 563
	$(NMD_RUN) --r 8 --nmd 3 --trials 1500
	$(NMD_RUN) --r 8 --nmd 4 --trials 500
	$(NMD_RUN) --r 9 --nmd 4 --trials 1350
	$(NMD_RUN) --r 9 --nmd 5 --trials 450
	$(NMD_RUN) --r 10 --nmd 5 --trials 1228
	$(NMD_RUN) --r 10 --nmd 6 --trials 410
	$(NMD_RUN) --r 11 --nmd 6 --trials 1125
	$(NMD_RUN) --r 11 --nmd 7 --trials 375
	$(NMD_RUN) --r 12 --nmd 7 --trials 1039
	$(NMD_RUN) --r 12 --nmd 8 --trials 347
	$(NMD_RUN) --r 13 --nmd 8 --trials 965
	$(NMD_RUN) --r 13 --nmd 9 --trials 322
	$(NMD_RUN) --r 14 --nmd 8 --trials 900
	$(NMD_RUN) --r 14 --nmd 9 --trials 300
	$(NMD_RUN) --r 15 --nmd 9 --trials 844
	$(NMD_RUN) --r 15 --nmd 10 --trials 282
	$(NMD_RUN) --r 16 --nmd 10 --trials 795
	$(NMD_RUN) --r 16 --nmd 11 --trials 265

# Noise alone at R 8 and N_MD 3 with the recommended thresholds of each L on the combinations
# that make mc and make mc-strong-4096-512-l8 leave out, at 5.12 Mcps and the recommended
# NEARFAR, and the miss rate of one terminal at L 4 and L 2
L4_THRESHOLDS = --xi-cpre 0x70 --xi-ver 0x40 --xi-cuw 0x70
L2_THRESHOLDS = --xi-cpre 0x80 --xi-ver 0x40 --xi-cuw 0x90
THRESHOLD_RUN = $(NOISE_RUN) --r 8 --nmd 3 --rate 5.12
.PHONY: mc-noise-thresholds
mc-noise-thresholds: $(MODEL_BUILD)/nd_mc
	$(THRESHOLD_RUN) --nw 4096 --m 128 --nearfar 81 --levels none --trials 1500
	$(THRESHOLD_RUN) --nw 2048 --m 128 --nearfar 127 --levels none --trials 1500
	$(THRESHOLD_RUN) --nw 2048 --m 256 --nearfar 128 --levels none --trials 1500 $(L8_THRESHOLDS)
	$(THRESHOLD_RUN) --nw 1024 --m 128 --nearfar 209 --levels none --trials 1500 $(L8_THRESHOLDS)
	$(THRESHOLD_RUN) --nw 2048 --m 512 --nearfar 104 --levels none --trials 1500 $(L4_THRESHOLDS)
	$(THRESHOLD_RUN) --nw 1024 --m 256 --nearfar 178 --levels none --trials 1500 $(L4_THRESHOLDS)
	$(THRESHOLD_RUN) --nw 1024 --m 512 --nearfar 204 --levels none --trials 1500 $(L2_THRESHOLDS)
	$(THRESHOLD_RUN) --nw 2048 --m 512 --nearfar 104 --levels -21,-20,-19 --trials 600 \
	    $(L4_THRESHOLDS)
	$(THRESHOLD_RUN) --nw 1024 --m 256 --nearfar 178 --levels -18,-17,-16 --trials 600 \
	    $(L4_THRESHOLDS)
	$(THRESHOLD_RUN) --nw 1024 --m 512 --nearfar 204 --levels -19,-18,-17,-16 --trials 600 \
	    $(L2_THRESHOLDS)

# CUW statistic over the word's Cpre statistic at the word ends near one terminal, outside CI, on
# the recommended configurations at 5.12 Mcps with the thresholds of their L, from 0 dB down to
# the sensitivity level, and N_W 1024 with M 512, where an ordinary word passes Th_CUW
RATIO_RUN = $(MODEL_BUILD)/nd_mc --strong --threads $(MC_THREADS) --r 8 --rate 5.12 --ratios \
    --examples 0 --trials 600
.PHONY: mc-cuw-ratio
mc-cuw-ratio: $(MODEL_BUILD)/nd_mc
	$(RATIO_RUN) --nw 4096 --m 256 --nearfar 71 --levels 0,-1,-3,-6,-21
	$(RATIO_RUN) --nw 4096 --m 512 --nearfar 55 --levels 0,-1,-3,-6,-21 $(L8_THRESHOLDS)
	$(RATIO_RUN) --nw 2048 --m 128 --nearfar 127 --levels 0,-1,-3,-6,-18
	$(RATIO_RUN) --nw 1024 --m 256 --nearfar 178 --levels 0,-1,-3,-6,-17 $(L4_THRESHOLDS)
	$(RATIO_RUN) --nw 1024 --m 512 --nearfar 204 --levels 0,-1,-3,-6,-17 $(L2_THRESHOLDS)

# Terminal A at -6 dB and terminal B of the same signature at -3 dB at one cell, B starting 1 to 5
# words after A, at the operating point, outside CI: the cases of top_running_pair and random
# cells, signatures and offsets, at the CUW_SHIFT given
RUNNING_TRIALS ?= 200
.PHONY: mc-running-pair
mc-running-pair: $(PAIR_MC)
	$(PAIR_MC) --running --threads $(PAIR_THREADS) --trials $(RUNNING_TRIALS) --examples 0 \
	    $(CUW_STUDY)

# Dual-polarization study, outside CI: the Ec/N0 per branch at Pmd 1e-2 of one branch alone and of
# a pair at an even and a 3:1 split, the fixed-point loss, and false reports on noise alone at
# the thresholds recommended for pairs
DUALPOL_XI_CPRE ?= 0x50
DUALPOL_XI_VER ?= 0x28
DUALPOL_XI_CUW ?= 0x50
DUALPOL_NMD ?= 3
.PHONY: mc-pair
mc-pair: $(DUALPOL_MC)
	$(DUALPOL_MC) --threads $(MC_THREADS) --nearfar $(MC_NEARFAR) --splits 1:1,3:1 \
	    --xi-cpre $(DUALPOL_XI_CPRE) --xi-ver $(DUALPOL_XI_VER) --xi-cuw $(DUALPOL_XI_CUW) \
	    --nmd $(DUALPOL_NMD)
