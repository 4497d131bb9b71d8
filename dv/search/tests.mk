# Search path tests, one shared Verilator build

UNIT_BUILD_JOBS ?= 4
SEARCH_BUILD := build/search
SEARCH_SIM := $(SEARCH_BUILD)/obj/Vtb_search
SEARCH_RTL := $(shell cat rtl/common.f rtl/search.f 2>/dev/null)
SEARCH_TB := dv/search/tb_search.sv dv/search/tb_search.cpp
SEARCH_MODEL := dv/model/nd_model.cpp dv/model/nd_model.h dv/model/nd_channel.cpp dv/model/nd_channel.h
SEARCH_TESTS := m256 m128 m512 sizes mixed cycles restart restart_issue realign realign_again \
    realign_full overload review review_aligned lanes_all \
    pair_m256 pair_m128 pair_mixed pair_restart pair_restart_issue pair_solo_restart_issue \
    pair_slow_ring pair_stalled_ring pair_cycles pair_overload expire_first expire_second \
    pair_expire_lead

TESTS += $(addprefix search_,$(SEARCH_TESTS))

.PHONY: $(addprefix run-search_,$(SEARCH_TESTS))

$(SEARCH_SIM): $(SEARCH_RTL) $(SEARCH_TB) $(SEARCH_MODEL) rtl/common.f rtl/search.f dv/search/tests.mk
	$(call verilate,$@,tb_search,$(UNIT_BUILD_JOBS),--cc --exe --build \
	    -MAKEFLAGS "OPT_FAST=-O2" -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model" -f rtl/common.f \
	    -f rtl/search.f $(SEARCH_TB) \
	    $(CURDIR)/dv/model/nd_model.cpp $(CURDIR)/dv/model/nd_channel.cpp)

define SEARCH_RUN_RULE
run-search_$(1): $$(SEARCH_SIM)
	@echo "search_$(1): running"
	set -o pipefail; $$(SEARCH_SIM) +test=$(1) +verilator+rand+reset+2 +verilator+seed+1 $$(SIM_ARGS) | tee $$(SEARCH_BUILD)/search_$(1).log
endef

$(foreach test,$(SEARCH_TESTS),$(eval $(call SEARCH_RUN_RULE,$(test))))
