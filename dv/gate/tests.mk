# Gate-level checks of the synthesized netlists, outside make test

GATE_UNITS := nd_ingress nd_sample_mem nd_codegen nd_search nd_fht_dpdi nd_noise nd_peak \
    nd_verify nd_controller nd_estimator nd_scheduler nd_report_dma nd_regs
GATE_SYNTH ?= build/synth
GATE_RTL := $(shell sed -n 's/^-f //p' rtl/nd_rach.f 2>/dev/null | xargs cat 2>/dev/null) rtl/nd_rach_top.sv
GATE_NETLIST = $(GATE_SYNTH)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

.PHONY: gate gate-top $(addprefix gate-,$(GATE_UNITS) nd_rach_top)

# Reset from X of every unit and of the whole block in Icarus
gate: $(addprefix gate-,$(GATE_UNITS) nd_rach_top)

# Synthesize a unit or the block when its netlist is missing or older than the RTL
define GATE_NETLIST_RULE
$(call GATE_NETLIST,$(1)): $(if $(filter build/synth,$(GATE_SYNTH)),$(GATE_RTL) syn/config.mk)
	scripts/orfs.sh synth $(1)
endef

define GATE_UNIT_RULE
gate-$(1): $(call GATE_NETLIST,$(1))
	scripts/gate_sim.sh $(1) $(call GATE_NETLIST,$(1))
endef

$(foreach unit,$(GATE_UNITS) nd_rach_top,$(eval $(call GATE_UNIT_RULE,$(unit))))
$(foreach unit,$(GATE_UNITS) nd_rach_top,$(eval $(call GATE_NETLIST_RULE,$(unit))))

# Top-level test on the netlist of the whole block in Verilator
GATE_TOP_BUILD := build/gate/top
GATE_TOP_BIN := $(GATE_TOP_BUILD)/obj/Vnd_rach_top
GATE_TOP_NETLIST ?= $(call GATE_NETLIST,nd_rach_top)
GATE_TOP_TEST ?= single
GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := $(filter-out %SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELLS)/*RVT*.v)) \
    $(GATE_CELLS)/dff.v $(GATE_CELLS)/empty.v dv/gate/asap7_flops.sv
GATE_CELL_GROUPS := AO OA INVBUF SIMPLE
GATE_LIBERTY := $(foreach group,$(GATE_CELL_GROUPS),\
    $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group)_RVT_TT_nldm_*.lib.gz))

# The Verilator builds take a copy of each netlist with its cells written as assignments and
# flops from the Liberty functions (dv/gate/netlist_exprs.py). Verilator spent more than 20
# minutes inlining the 133,656 cell instances of nd_search, with either cell model.
GATE_EXPRS := dv/gate/netlist_exprs.py dv/gate/liberty_cells.py

# Compare the Liberty function of every combinational cell with its vendor model in Icarus
.PHONY: gate-cells
gate-cells: dv/gate/liberty_cells.py
	@mkdir -p build/gate/cells
	python3 dv/gate/liberty_cells.py --bench build/gate/cells/check.sv \
	    build/gate/cells/check_cells.v $(GATE_LIBERTY)
	iverilog -g2012 -o build/gate/cells/check.vvp -s cell_check build/gate/cells/check.sv \
	    build/gate/cells/check_cells.v \
	    $(foreach group,$(GATE_CELL_GROUPS),$(wildcard $(GATE_CELLS)/*_$(group)_RVT_*.v)) \
	    2>&1 | grep -v "ifnone with an edge-sensitive path" || true
	vvp -n build/gate/cells/check.vvp | tee build/gate/cells/check.log
	@grep -q "^cells: PASS" build/gate/cells/check.log
GATE_MACRO_MODELS := dv/front/models/tb_macro_pkg.sv \
    $(filter-out %/tb_macro_pkg.sv,$(sort $(wildcard dv/front/models/*.sv)))
GATE_TOP_SRC := $(sort $(wildcard dv/top/*.cpp)) \
    $(filter-out %_test.cpp %_mc.cpp %main.cpp,$(sort $(wildcard dv/model/nd_*.cpp)))
GATE_TOP_HDR := $(sort $(wildcard dv/top/*.h dv/model/*.h))
GATE_TOP_JOBS ?= 2

# Verilator joins its C++ files into as many groups as build jobs by default. A group of a
# 136,000-cell unit netlist took 1.2 GB to compile, so the whole block is split finer.
GATE_TOP_GROUPS ?= 16

# Convert and compile in two steps, each timed and stopped past GATE_MEM_LIMIT (MB) in one
# process, so that the figures of the Verilator conversion and of the C++ compile stay apart
GATE_MEM_LIMIT ?= 6144
GATE_VERILATE = python3 dv/gate/mem_guard.py $(GATE_MEM_LIMIT) -- \
    /usr/bin/time -v -o $(1)/convert.txt \
    $(VERILATOR) --cc --exe -O1 -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Werror-USERFATAL \
    --x-assign unique --x-initial unique --top-module nd_rach_top -Mdir $(1)/obj -o Vnd_rach_top \
    -j $(GATE_TOP_JOBS) $(2) -CFLAGS "-O1 -std=c++17 -I$(abspath dv/top) -I$(abspath dv/model)"
GATE_COMPILE = python3 dv/gate/mem_guard.py $(GATE_MEM_LIMIT) -- \
    /usr/bin/time -v -o $(1)/compile.txt \
    env -u MAKEFLAGS -u MFLAGS make -C $(1)/obj -f Vnd_rach_top.mk -j $(GATE_TOP_JOBS) Vnd_rach_top
GATE_BUILD_TIMES = awk -F': ' '/Elapsed/ {time = $$NF} /Maximum resident/ {size = $$NF} \
    END {printf "%s: %s %s, %.2f GB\n", "$(1)", "$(2)", time, size / 1048576}' $(3)

$(GATE_TOP_BIN): $(GATE_TOP_NETLIST) $(GATE_MACRO_MODELS) $(GATE_TOP_SRC) $(GATE_TOP_HDR) \
    dv/gate/asap7_flops.sv dv/gate/mem_guard.py $(GATE_EXPRS) dv/gate/tests.mk
	@echo "gate-top: building $(GATE_TOP_BIN) from $(GATE_TOP_NETLIST)"
	@mkdir -p $(GATE_TOP_BUILD)
	@rm -f $(GATE_TOP_BUILD)/convert.txt $(GATE_TOP_BUILD)/compile.txt
	cp $(GATE_TOP_NETLIST) $(GATE_TOP_BUILD)/netlist.v
	/usr/bin/time -f "gate-top: netlist_exprs %e s, %M kB" \
	    python3 dv/gate/netlist_exprs.py $(GATE_TOP_BUILD)/netlist.v $(GATE_LIBERTY)
	@echo "gate-top: converting, log in $(GATE_TOP_BUILD)/build.log"
	$(call GATE_VERILATE,$(GATE_TOP_BUILD),--output-groups $(GATE_TOP_GROUPS)) \
	    $(GATE_TOP_BUILD)/netlist.v $(GATE_CELL_MODELS) \
	    $(GATE_MACRO_MODELS) $(abspath $(GATE_TOP_SRC)) \
	    > $(GATE_TOP_BUILD)/build.log 2>&1 || { tail -40 $(GATE_TOP_BUILD)/build.log; exit 1; }
	@$(call GATE_BUILD_TIMES,gate-top,Verilator,$(GATE_TOP_BUILD)/convert.txt)
	@echo "gate-top: compiling"
	$(call GATE_COMPILE,$(GATE_TOP_BUILD)) \
	    >> $(GATE_TOP_BUILD)/build.log 2>&1 || { tail -40 $(GATE_TOP_BUILD)/build.log; exit 1; }
	@$(call GATE_BUILD_TIMES,gate-top,C++ compile,$(GATE_TOP_BUILD)/compile.txt)

# Stand-in for the whole-block netlist from unit netlists side by side, inlined by Verilator
# into one flat module, to measure the conversion and compile before the whole block exists
GATE_STACK_UNITS ?= nd_search nd_verify nd_controller nd_search nd_verify
GATE_STACK_BUILD := build/gate/stack

.PHONY: gate-stack
gate-stack: $(foreach unit,$(sort $(GATE_STACK_UNITS)),$(call GATE_NETLIST,$(unit))) \
    $(GATE_MACRO_MODELS) dv/gate/netlist_stack.py dv/gate/mem_guard.py $(GATE_EXPRS)
	@echo "gate-stack: $(GATE_STACK_UNITS) side by side"
	@rm -rf $(GATE_STACK_BUILD)
	@mkdir -p $(GATE_STACK_BUILD)
	python3 dv/gate/netlist_stack.py $(GATE_STACK_BUILD)/stack.v \
	    $(foreach unit,$(GATE_STACK_UNITS),$(unit)=$(call GATE_NETLIST,$(unit)))
	/usr/bin/time -f "gate-stack: netlist_exprs %e s, %M kB" \
	    python3 dv/gate/netlist_exprs.py $(GATE_STACK_BUILD)/stack.v $(GATE_LIBERTY)
	@echo "gate-stack: converting, log in $(GATE_STACK_BUILD)/build.log"
	python3 dv/gate/mem_guard.py $(GATE_MEM_LIMIT) -- \
	    /usr/bin/time -v -o $(GATE_STACK_BUILD)/convert.txt $(VERILATOR) --cc -O1 -Wno-fatal \
	    -Wno-lint -Wno-style -Wno-SPECIFYIGN --x-assign unique --x-initial unique \
	    --top-module gate_stack -Mdir $(GATE_STACK_BUILD)/obj -j $(GATE_TOP_JOBS) \
	    --output-groups $(GATE_TOP_GROUPS) -CFLAGS -O1 \
	    $(GATE_STACK_BUILD)/stack.v $(GATE_MACRO_MODELS) \
	    > $(GATE_STACK_BUILD)/build.log 2>&1 || { tail -20 $(GATE_STACK_BUILD)/build.log; exit 1; }
	@$(call GATE_BUILD_TIMES,gate-stack,Verilator,$(GATE_STACK_BUILD)/convert.txt)
	@echo "gate-stack: compiling"
	python3 dv/gate/mem_guard.py $(GATE_MEM_LIMIT) -- \
	    /usr/bin/time -v -o $(GATE_STACK_BUILD)/compile.txt env -u MAKEFLAGS -u MFLAGS \
	    make -C $(GATE_STACK_BUILD)/obj -f Vgate_stack.mk -j $(GATE_TOP_JOBS) \
	    >> $(GATE_STACK_BUILD)/build.log 2>&1 || { tail -20 $(GATE_STACK_BUILD)/build.log; exit 1; }
	@$(call GATE_BUILD_TIMES,gate-stack,C++ compile,$(GATE_STACK_BUILD)/compile.txt)

gate-top: $(GATE_TOP_BIN)
	@echo "gate-top: running top_$(GATE_TOP_TEST) on the netlist"
	set -o pipefail; /usr/bin/time -f "gate-top: %e s, %M kB" $(GATE_TOP_BIN) \
	    +test=$(GATE_TOP_TEST) +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
	    | tee $(GATE_TOP_BUILD)/top_$(GATE_TOP_TEST).log

# Estimator and DMA netlists against their own unit testbench, with the rest of tb_back in RTL
GATE_BACK_BUILD := build/gate/back
GATE_BACK_BIN := $(GATE_BACK_BUILD)/obj/Vtb_back
GATE_BACK_UNITS := nd_estimator nd_report_dma
GATE_BACK_RTL := $(filter-out %/nd_estimator.sv %/nd_report_dma.sv %/nd_cordic.sv \
    %/nd_timing_divider.sv,$(shell cat rtl/common.f rtl/back.f 2>/dev/null))
GATE_BACK_TESTS := est_cordic est_throughput est_reset dma_burst dma_backpressure dma_drop \
    dma_error dma_coalesce dma_disable

.PHONY: gate-back

$(GATE_BACK_BIN): $(foreach unit,$(GATE_BACK_UNITS),$(call GATE_NETLIST,$(unit))) $(GATE_BACK_RTL) \
    $(GATE_MACRO_MODELS) $(sort $(wildcard dv/back/*.sv)) dv/gate/asap7_flops.sv dv/gate/tests.mk
	@echo "gate-back: building $(GATE_BACK_BIN)"
	@mkdir -p $(GATE_BACK_BUILD)
	$(VERILATOR) --binary --timing -O1 --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	    -Wno-SPECIFYIGN --x-assign unique --x-initial unique --top-module tb_back \
	    -Mdir $(GATE_BACK_BUILD)/obj -o Vtb_back -j $(GATE_TOP_JOBS) \
	    -CFLAGS "-O1 -I$(CURDIR)/sw/include" $(GATE_BACK_RTL) \
	    $(foreach unit,$(GATE_BACK_UNITS),$(call GATE_NETLIST,$(unit))) $(GATE_CELL_MODELS) \
	    $(GATE_MACRO_MODELS) $(sort $(wildcard dv/back/*.sv)) \
	    $(addprefix $(CURDIR)/,dv/back/header_check.c dv/back/admission_model.c) \
	    > $(GATE_BACK_BUILD)/build.log 2>&1 || { tail -40 $(GATE_BACK_BUILD)/build.log; exit 1; }

gate-back: $(GATE_BACK_BIN)
	@failed=0; for test in $(GATE_BACK_TESTS); do \
	  echo "gate-back: running back_$$test on the netlists"; \
	  log=$(GATE_BACK_BUILD)/back_$$test.log; \
	  $(GATE_BACK_BIN) +back_$$test +verilator+seed+1 +verilator+rand+reset+2 > $$log 2>&1 \
	    && grep -q ": PASS" $$log || failed=$$((failed + 1)); \
	  grep -E ": (PASS|FAIL)|watchdog|checks failed" $$log || echo "gate-back: no result in $$log"; \
	done; echo "gate-back: $$failed tests failed"; [ $$failed -eq 0 ]

# Sample memory netlist against the front-end testbench
GATE_FRONT_BUILD := build/gate/front
GATE_FRONT_BIN := $(GATE_FRONT_BUILD)/obj/Vtb_front
GATE_FRONT_RTL := $(filter-out %/nd_sample_mem.sv,$(shell cat rtl/common.f rtl/front.f 2>/dev/null))
GATE_FRONT_TESTS := smem chain

# DPDI netlist against the search testbench
GATE_SEARCH_BUILD := build/gate/search
GATE_SEARCH_BIN := $(GATE_SEARCH_BUILD)/obj/Vtb_search
GATE_SEARCH_RTL := $(filter-out %/nd_fht_dpdi.sv,$(shell cat rtl/common.f rtl/search.f 2>/dev/null))
GATE_SEARCH_TESTS := m256 restart

.PHONY: gate-front gate-search

$(GATE_FRONT_BIN): $(call GATE_NETLIST,nd_sample_mem) $(GATE_FRONT_RTL) $(GATE_MACRO_MODELS) \
    $(sort $(wildcard dv/front/*.sv)) dv/gate/asap7_flops.sv dv/gate/tests.mk
	@echo "gate-front: building $(GATE_FRONT_BIN)"
	@mkdir -p $(GATE_FRONT_BUILD)
	$(VERILATOR) --binary --timing -O1 --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	    -Wno-SPECIFYIGN --x-assign unique --x-initial unique --top-module tb_front \
	    -Mdir $(GATE_FRONT_BUILD)/obj -o Vtb_front -j $(GATE_TOP_JOBS) -CFLAGS -O1 \
	    $(GATE_FRONT_RTL) $(call GATE_NETLIST,nd_sample_mem) $(GATE_CELL_MODELS) \
	    $(GATE_MACRO_MODELS) $(sort $(wildcard dv/front/*.sv)) \
	    > $(GATE_FRONT_BUILD)/build.log 2>&1 || { tail -40 $(GATE_FRONT_BUILD)/build.log; exit 1; }

$(GATE_SEARCH_BIN): $(call GATE_NETLIST,nd_fht_dpdi) $(GATE_SEARCH_RTL) $(GATE_MACRO_MODELS) \
    dv/search/tb_search.sv dv/search/tb_search.cpp dv/model/nd_model.cpp dv/gate/asap7_flops.sv \
    dv/gate/tests.mk
	@echo "gate-search: building $(GATE_SEARCH_BIN)"
	@mkdir -p $(GATE_SEARCH_BUILD)
	$(VERILATOR) --cc --exe --build -O1 -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	    --x-assign unique --x-initial unique --top-module tb_search \
	    -Mdir $(GATE_SEARCH_BUILD)/obj -o Vtb_search -j $(GATE_TOP_JOBS) \
	    -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/model" \
	    $(GATE_SEARCH_RTL) $(call GATE_NETLIST,nd_fht_dpdi) $(GATE_CELL_MODELS) \
	    $(GATE_MACRO_MODELS) dv/search/tb_search.sv dv/search/tb_search.cpp \
	    $(CURDIR)/dv/model/nd_model.cpp \
	    > $(GATE_SEARCH_BUILD)/build.log 2>&1 || { tail -40 $(GATE_SEARCH_BUILD)/build.log; exit 1; }

gate-front: $(GATE_FRONT_BIN)
	@failed=0; for test in $(GATE_FRONT_TESTS); do \
	  echo "gate-front: running front_$$test on the nd_sample_mem netlist"; \
	  log=$(GATE_FRONT_BUILD)/front_$$test.log; \
	  $(GATE_FRONT_BIN) +front_$$test +verilator+seed+1 +verilator+rand+reset+2 > $$log 2>&1 \
	    && grep -qE ": PASS(ED)?$$" $$log || failed=$$((failed + 1)); \
	  grep -E ": (PASS|FAIL)|ERROR|watchdog" $$log | tail -n 3 || echo "gate-front: no result in $$log"; \
	done; echo "gate-front: $$failed tests failed"; [ $$failed -eq 0 ]

gate-search: $(GATE_SEARCH_BIN)
	@failed=0; for test in $(GATE_SEARCH_TESTS); do \
	  echo "gate-search: running search_$$test on the nd_fht_dpdi netlist"; \
	  log=$(GATE_SEARCH_BUILD)/search_$$test.log; \
	  $(GATE_SEARCH_BIN) +test=$$test +verilator+rand+reset+2 +verilator+seed+1 > $$log 2>&1 \
	    && grep -qE ": PASS(ED)?$$" $$log || failed=$$((failed + 1)); \
	  grep -E ": (PASS|FAIL)|ERROR|watchdog" $$log | tail -n 3 || echo "gate-search: no result in $$log"; \
	done; echo "gate-search: $$failed tests failed"; [ $$failed -eq 0 ]

# Top-level test with some units as netlists behind adapters and the rest in RTL
GATE_MIXED_UNITS ?= nd_sample_mem nd_fht_dpdi nd_estimator nd_report_dma
GATE_MIXED_BUILD ?= build/gate/mixed
GATE_MIXED_BIN := $(GATE_MIXED_BUILD)/obj/Vnd_rach_top
GATE_MIXED_RTL := $(filter-out $(addprefix %/,$(addsuffix .sv,$(GATE_MIXED_UNITS))),$(GATE_RTL))
GATE_MIXED_NETLISTS := $(foreach unit,$(GATE_MIXED_UNITS),$(call GATE_NETLIST,$(unit)))
GATE_ADAPTERS := $(GATE_MIXED_BUILD)/adapters
GATE_MIXED_ADAPTED := $(foreach unit,$(GATE_MIXED_UNITS),$(GATE_ADAPTERS)/$(unit)_adapter.sv \
    $(GATE_ADAPTERS)/$(unit)_netlist.v)

.PHONY: gate-top-mixed gate-top-units gate-force

# Rewrite the unit list only when it changes, so that another list rebuilds the bench
$(GATE_MIXED_BUILD)/units.txt: gate-force
	@mkdir -p $(@D)
	@echo "$(GATE_MIXED_UNITS)" | cmp -s - $@ || echo "$(GATE_MIXED_UNITS)" > $@

$(GATE_MIXED_BIN): $(GATE_MIXED_NETLISTS) $(GATE_MIXED_RTL) $(GATE_MACRO_MODELS) $(GATE_TOP_SRC) \
    $(GATE_TOP_HDR) dv/gate/asap7_flops.sv dv/gate/gate_adapter.py dv/gate/gate_bench.py \
    dv/gate/mem_guard.py $(GATE_EXPRS) dv/gate/tests.mk $(GATE_MIXED_BUILD)/units.txt
	@echo "gate-top-mixed: building $(GATE_MIXED_BIN) with $(GATE_MIXED_UNITS) as netlists"
	@mkdir -p $(GATE_ADAPTERS)
	@rm -f $(GATE_MIXED_BUILD)/convert.txt $(GATE_MIXED_BUILD)/compile.txt
	$(foreach unit,$(GATE_MIXED_UNITS),python3 dv/gate/gate_adapter.py $(unit) \
	    $(filter %/$(unit).sv,$(GATE_RTL)) $(call GATE_NETLIST,$(unit)) $(GATE_ADAPTERS) && \
	    python3 dv/gate/netlist_exprs.py $(GATE_ADAPTERS)/$(unit)_netlist.v $(GATE_LIBERTY) &&) true
	@echo "gate-top-mixed: converting, log in $(GATE_MIXED_BUILD)/build.log"
	$(call GATE_VERILATE,$(GATE_MIXED_BUILD)) $(GATE_MIXED_RTL) $(GATE_MIXED_ADAPTED) \
	    $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS) $(abspath $(GATE_TOP_SRC)) \
	    > $(GATE_MIXED_BUILD)/build.log 2>&1 || { tail -40 $(GATE_MIXED_BUILD)/build.log; exit 1; }
	@$(call GATE_BUILD_TIMES,gate-top-mixed,Verilator,$(GATE_MIXED_BUILD)/convert.txt)
	@echo "gate-top-mixed: compiling"
	$(call GATE_COMPILE,$(GATE_MIXED_BUILD)) \
	    >> $(GATE_MIXED_BUILD)/build.log 2>&1 || { tail -40 $(GATE_MIXED_BUILD)/build.log; exit 1; }
	@$(call GATE_BUILD_TIMES,gate-top-mixed,C++ compile,$(GATE_MIXED_BUILD)/compile.txt)

gate-top-mixed: $(GATE_MIXED_BIN)
	@echo "gate-top-mixed: running top_$(GATE_TOP_TEST) with $(GATE_MIXED_UNITS) as netlists"
	set -o pipefail; /usr/bin/time -f "gate-top-mixed: %e s, %M kB" $(GATE_MIXED_BIN) \
	    +test=$(GATE_TOP_TEST) +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
	    | tee $(GATE_MIXED_BUILD)/top_$(GATE_TOP_TEST).log

# Top-level test with one unit netlist at a time
GATE_TOP_UNITS ?= $(GATE_UNITS)
GATE_UNIT_TIMEOUT ?= 2400

gate-top-units:
	@mkdir -p build/gate/unit
	@failed=0; for unit in $(GATE_TOP_UNITS); do \
	  build=build/gate/unit/$$unit; \
	  netlist=$(GATE_SYNTH)/$$unit/results/asap7/$$unit/base/1_2_yosys.v; \
	  stat=$(GATE_SYNTH)/$$unit/reports/asap7/$$unit/base/synth_stat.txt; \
	  echo "gate-top-units: $$unit"; \
	  result=PASS; build_time=-; run_time=-; convert=; compile=; run_cpu=-; cells=-; \
	  $(MAKE) --no-print-directory $$netlist || result="FAIL, no netlist"; \
	  [ -s $$stat ] && cells=$$(awk '$$NF == "cells" {print $$1; exit}' $$stat); \
	  if [ "$$result" = PASS ]; then \
	    start=$$(date +%s); \
	    timeout $(GATE_UNIT_TIMEOUT) $(MAKE) --no-print-directory GATE_MIXED_UNITS=$$unit \
	      GATE_MIXED_BUILD=$$build $$build/obj/Vnd_rach_top; status=$$?; \
	    build_time=$$(( $$(date +%s) - start )); \
	    convert=$$(awk -F': ' '/Elapsed/ {time = $$NF} /Maximum resident/ {size = $$NF} \
	      END {if (time) printf "%s, %.2f GB", time, size / 1048576}' \
	      $$build/convert.txt 2> /dev/null); \
	    compile=$$(awk -F': ' '/Elapsed/ {print $$NF}' $$build/compile.txt 2> /dev/null); \
	    [ $$status -eq 124 ] && result="FAIL, build past $(GATE_UNIT_TIMEOUT) s"; \
	    [ $$status -ne 0 ] && [ $$status -ne 124 ] && result="FAIL, build stopped"; \
	  fi; \
	  if [ "$$result" = PASS ]; then \
	    echo "gate-top-units: running top_$(GATE_TOP_TEST) with the $$unit netlist"; \
	    start=$$(date +%s); \
	    timeout $(GATE_UNIT_TIMEOUT) /usr/bin/time -f "%U %S" -o $$build/run_cpu.txt \
	      $$build/obj/Vnd_rach_top +test=$(GATE_TOP_TEST) +seed=1 +verilator+rand+reset+2 \
	      +verilator+seed+1 > $$build/top_$(GATE_TOP_TEST).log 2>&1; \
	    status=$$?; run_time=$$(( $$(date +%s) - start )); \
	    run_cpu=$$(awk 'NF == 2 {printf "%d", $$1 + $$2}' $$build/run_cpu.txt 2> /dev/null); \
	    tail -n 3 $$build/top_$(GATE_TOP_TEST).log; \
	    [ $$status -eq 124 ] && result="FAIL, run past $(GATE_UNIT_TIMEOUT) s"; \
	    [ $$status -ne 0 ] && [ $$status -ne 124 ] && result=FAIL; \
	    grep -q "^top_$(GATE_TOP_TEST): PASSED" $$build/top_$(GATE_TOP_TEST).log || result=FAIL; \
	  fi; \
	  [ "$$result" = PASS ] || failed=$$((failed + 1)); \
	  echo "gate-top-units: $$unit $$result, $$cells cells, build $$build_time s" \
	    "(Verilator $${convert:--}, C++ compile $${compile:--})," \
	    "run $$run_time s ($${run_cpu:--} s CPU)" \
	    | tee -a build/gate/unit/summary.txt; \
	done; echo "gate-top-units: $$failed units failed"; [ $$failed -eq 0 ]
