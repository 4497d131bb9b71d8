# Gate-level checks of the synthesized netlists, outside make test

GATE_UNITS := nd_ingress nd_sample_mem nd_codegen nd_search nd_fht_dpdi nd_noise nd_peak \
    nd_verify nd_controller nd_estimator nd_scheduler nd_report_dma nd_regs
GATE_SYNTH ?= build/synth
GATE_RTL := $(shell sed -n 's/^-f //p' rtl/nd_rach.f 2>/dev/null | xargs cat 2>/dev/null) rtl/nd_rach_top.sv
GATE_NETLIST = $(GATE_SYNTH)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
GATE_FLAT = build/gate/flat/$(1)_netlist.v
GATE_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBERTY = $(addprefix $(GATE_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
    INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
    SIMPLE_RVT_SS_nldm_211120.lib.gz)
GATE_MACROS = $(addprefix $(GATE_LIB_DIR)/,$(addsuffix .lib,fakeram7_256x256 fakeram7_64x256 \
    fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46))
GATE_MACRO_MODELS := dv/front/models/tb_macro_pkg.sv \
    $(filter-out %/tb_macro_pkg.sv,$(sort $(wildcard dv/front/models/*.sv)))

.PHONY: gate gate-cells gate-top gate-top-mixed gate-top-units gate-back gate-front gate-search
.PHONY: gate-force $(addprefix gate-,$(GATE_UNITS) nd_rach_top)

# Reset from X of every unit and of the whole block in Icarus
gate: $(addprefix gate-,$(GATE_UNITS) nd_rach_top)

# Hold every process of a flatten, an Icarus check or a Verilator build to GATE_MEM_LIMIT MB of
# virtual memory
GATE_MEM_LIMIT ?= 8192
GATE_LIMIT = ulimit -v $$(( $(GATE_MEM_LIMIT) * 1024 ))

# Synthesize a missing or old netlist, flatten it onto the Liberty functions of the flow with the
# macros left as instances, and reset it from X. A netlist missing from another GATE_SYNTH stops
# the target, because orfs.sh would synthesize into build/synth and never write it. A flatten
# stopped in its write removes the part written, so that no later target takes it as done.
define GATE_UNIT_RULE
$(call GATE_NETLIST,$(1)): $(if $(filter build/synth,$(GATE_SYNTH)),$(GATE_RTL) syn/config.mk)
	$(if $(filter build/synth,$(GATE_SYNTH)),scripts/orfs.sh synth $(1),\
	    @echo "gate: FAIL, no netlist $$@ (GATE_SYNTH is not build/synth)"; exit 1)

$(call GATE_FLAT,$(1)): $(call GATE_NETLIST,$(1)) dv/gate/flatten.tcl
	@mkdir -p $$(@D)
	$$(GATE_LIMIT); GATE_TOP=$(1) GATE_NETLIST=$$< GATE_OUT=$$@ GATE_LIBERTY="$$(GATE_LIBERTY)" \
	    GATE_MACROS="$$(GATE_MACROS)" /usr/bin/time -f "gate: flattened $(1) in %e s, %M kB" \
	    $$(YOSYS) -q -l $$@.log -c dv/gate/flatten.tcl || { rm -f $$@ $$@.ports; exit 1; }

gate-$(1): $(call GATE_FLAT,$(1))
	$$(GATE_LIMIT); scripts/gate_sim.sh $(1) $(call GATE_FLAT,$(1))
endef

$(foreach unit,$(GATE_UNITS) nd_rach_top,$(eval $(call GATE_UNIT_RULE,$(unit))))

# Prove every combinational cell that Yosys read equal to its vendor model
gate-cells:
	@mkdir -p build/gate/cells
	GATE_LOG=build/gate/cells/cells.log GATE_LIBERTY="$(GATE_LIBERTY)" GATE_MODELS="$(filter-out %SEQ_RVT_TT_220101.v, \
	    $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v))" \
	    $(YOSYS) -q -l build/gate/cells/cells.log -c dv/gate/cells.tcl

# Verilator build in folder $(1) of top $(2), with the RTL of the units $(3) replaced by their
# netlists behind adapters, from the sources $(4) and with the options $(5). The conversion and
# the C++ compile are timed apart.
GATE_JOBS ?= 2
GATE_GROUPS ?= 16
GATE_TIMES = awk -F': ' '/Elapsed/ {time = $$NF} /Maximum resident/ {size = $$NF} \
    END {printf "%s %s, %.2f GB", "$(1)", time, size / 1048576}' $(2)
define GATE_BUILD
	@mkdir -p $(1)/adapters
	$(foreach unit,$(3),python3 dv/gate/gate_adapter.py $(unit) $(filter %/$(unit).sv,$(GATE_RTL)) \
	    $(call GATE_FLAT,$(unit)).ports $(1)/adapters/$(unit).sv &&) true
	@echo "gate: converting $(2) with $(3) as netlists, log in $(1)/build.log"
	$(GATE_LIMIT); /usr/bin/time -v -o $(1)/convert.txt $(VERILATOR) --cc --exe -O1 -Wno-fatal \
	    -Wno-lint -Wno-style -Werror-USERFATAL --x-assign unique --x-initial unique \
	    --top-module $(2) -Mdir $(1)/obj -o V$(2) -j $(GATE_JOBS) --output-groups $(GATE_GROUPS) \
	    $(5) $(filter-out $(addprefix %/,$(addsuffix .sv,$(3))),$(4)) $(GATE_MACRO_MODELS) \
	    $(foreach unit,$(3),$(1)/adapters/$(unit).sv $(call GATE_FLAT,$(unit))) \
	    > $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; }
	@echo "gate: compiling $(2)"
	$(GATE_LIMIT); /usr/bin/time -v -o $(1)/compile.txt env -u MAKEFLAGS -u MFLAGS \
	    make -C $(1)/obj -f V$(2).mk -j $(GATE_JOBS) OPT_FAST=-O1 V$(2) \
	    >> $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; }
	@convert=$$($(call GATE_TIMES,Verilator,$(1)/convert.txt)); \
	    compile=$$($(call GATE_TIMES,C++ compile,$(1)/compile.txt)); \
	    echo "$$convert, $$compile" | tee $(1)/times.txt
endef

# Run the tests $(3) of the binary $(1), each named with the plusarg prefix $(2)
GATE_TIMEOUT ?= 2400
define GATE_RUN
	@failed=0; for test in $(3); do \
	  log=$(dir $(1))../$$test.log; \
	  echo "gate: running $$test on $(1)"; \
	  /usr/bin/time -f "gate: $$test ran %e s, %M kB" timeout $(GATE_TIMEOUT) $(1) $(2)$$test \
	    +seed=1 +verilator+seed+1 +verilator+rand+reset+2 > $$log 2>&1 \
	    && grep -qE ": PASS(ED)?( |$$)" $$log || failed=$$((failed + 1)); \
	  grep -E ": (PASS|FAIL)|watchdog|ERROR" $$log | tail -n 3 || echo "gate: no result in $$log"; \
	done; echo "gate: $$failed of $(words $(3)) tests failed"; [ $$failed -eq 0 ]
endef

# Estimator and DMA netlists against their unit testbench
GATE_BACK_UNITS := nd_estimator nd_report_dma
GATE_BACK_BIN := build/gate/back/obj/Vtb_back
GATE_BACK_TESTS := est_cordic est_throughput est_reset est_wide_sum dma_burst dma_backpressure \
    dma_drop dma_error dma_coalesce dma_disable

$(GATE_BACK_BIN): $(foreach unit,$(GATE_BACK_UNITS),$(call GATE_FLAT,$(unit))) $(BACK_RTL) $(BACK_TB) \
    $(BACK_C) $(GATE_MACRO_MODELS) dv/gate/gate_adapter.py dv/gate/tests.mk
	$(call GATE_BUILD,build/gate/back,tb_back,$(GATE_BACK_UNITS),$(BACK_RTL) $(BACK_TB) \
	    $(abspath $(BACK_C)),--main --timing --timescale 1ns/1ps -DND_GATE \
	    -CFLAGS "-O1 -I$(CURDIR)/sw/include -I$(CURDIR)/dv/model")

gate-back: $(GATE_BACK_BIN)
	$(call GATE_RUN,$(GATE_BACK_BIN),+back_,$(GATE_BACK_TESTS))

# Sample memory netlist against the front-end testbench
GATE_FRONT_BIN := build/gate/front/obj/Vtb_front

$(GATE_FRONT_BIN): $(call GATE_FLAT,nd_sample_mem) $(FRONT_RTL) $(FRONT_TB) $(GATE_MACRO_MODELS) \
    dv/gate/gate_adapter.py dv/gate/tests.mk
	$(call GATE_BUILD,build/gate/front,tb_front,nd_sample_mem,$(FRONT_RTL) $(FRONT_TB), \
	    --main --timing --timescale 1ns/1ps -CFLAGS -O1)

gate-front: $(GATE_FRONT_BIN)
	$(call GATE_RUN,$(GATE_FRONT_BIN),+front_,smem chain)

# DPDI netlist against the search testbench
GATE_SEARCH_BIN := build/gate/search/obj/Vtb_search
GATE_SEARCH_SRC := $(shell cat rtl/common.f rtl/search.f) dv/search/tb_search.sv $(abspath dv/search/tb_search.cpp \
    dv/model/nd_model.cpp)

$(GATE_SEARCH_BIN): $(call GATE_FLAT,nd_fht_dpdi) $(GATE_SEARCH_SRC) $(GATE_MACRO_MODELS) \
    dv/gate/gate_adapter.py dv/gate/tests.mk
	$(call GATE_BUILD,build/gate/search,tb_search,nd_fht_dpdi,$(GATE_SEARCH_SRC), \
	    -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/model")

gate-search: $(GATE_SEARCH_BIN)
	$(call GATE_RUN,$(GATE_SEARCH_BIN),+test=,m256 restart)

# Top-level test with the units of GATE_MIXED_UNITS as netlists in the RTL top level
GATE_MIXED_UNITS ?= nd_sample_mem nd_fht_dpdi nd_estimator nd_report_dma
GATE_MIXED_BUILD ?= build/gate/mixed
GATE_MIXED_BIN := $(GATE_MIXED_BUILD)/obj/Vnd_rach_top
GATE_TOP_SRC := $(GATE_RTL) $(abspath $(sort $(wildcard dv/top/*.cpp)) \
    $(filter-out %_test.cpp %_mc.cpp %main.cpp,$(sort $(wildcard dv/model/nd_*.cpp))))
GATE_TOP_TEST ?= single

# Rewrite the unit list only when it changes, so that another list rebuilds the bench
$(GATE_MIXED_BUILD)/units.txt: gate-force
	@mkdir -p $(@D)
	@echo "$(GATE_MIXED_UNITS)" | cmp -s - $@ || echo "$(GATE_MIXED_UNITS)" > $@

$(GATE_MIXED_BIN): $(foreach unit,$(GATE_MIXED_UNITS),$(call GATE_FLAT,$(unit))) $(GATE_TOP_SRC) \
    $(wildcard dv/top/*.h dv/model/*.h) $(GATE_MACRO_MODELS) dv/gate/gate_adapter.py \
    dv/gate/tests.mk $(GATE_MIXED_BUILD)/units.txt
	$(call GATE_BUILD,$(GATE_MIXED_BUILD),nd_rach_top,$(GATE_MIXED_UNITS),$(GATE_TOP_SRC), \
	    -CFLAGS "-O1 -std=c++17 -I$(abspath dv/top) -I$(abspath dv/model)")

gate-top-mixed: $(GATE_MIXED_BIN)
	$(call GATE_RUN,$(GATE_MIXED_BIN),+test=,$(GATE_TOP_TEST))

# The whole-block netlist in place of the RTL top level
gate-top:
	$(MAKE) --no-print-directory gate-top-mixed GATE_MIXED_UNITS=nd_rach_top \
	    GATE_MIXED_BUILD=build/gate/top

# Top-level test with one unit netlist at a time, each build and run limited together
GATE_TOP_UNITS ?= $(GATE_UNITS)
GATE_UNIT_TIMEOUT ?= 4800

gate-top-units:
	@mkdir -p build/gate/unit
	@failed=0; for unit in $(GATE_TOP_UNITS); do \
	  echo "gate-top-units: $$unit"; \
	  timeout $(GATE_UNIT_TIMEOUT) $(MAKE) --no-print-directory gate-top-mixed GATE_MIXED_UNITS=$$unit \
	    GATE_MIXED_BUILD=build/gate/unit/$$unit && result=PASS || result=FAIL; \
	  [ $$result = PASS ] || failed=$$((failed + 1)); \
	  echo "gate-top-units: $$unit $$result, $$(cat build/gate/unit/$$unit/times.txt 2> /dev/null)" \
	    | tee -a build/gate/unit/summary.txt; \
	done; echo "gate-top-units: $$failed units failed"; [ $$failed -eq 0 ]
