# Noddy-RACH build and checks

SHELL := /bin/bash
TOP := nd_rach_top
FILELIST := rtl/nd_rach.f
BUILD := build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_FLAGS := --indentation_spaces=2 --column_limit=100 --wrap_spaces=4
SV_SOURCES := $(shell find rtl dv formal -name '*.sv' 2>/dev/null | sort)

# Test simulators carry line, branch and cover-point coverage, so that one run of a test serves
# make test and make coverage. SIM_COVERAGE=0 leaves it out, as the mutant copies do.
SIM_COVERAGE ?= 1
COV_SOURCES := $(sort $(wildcard dv/cov/*.sv)) dv/cov/nd_cov_write.cpp
SIM_VERILATOR = $(VERILATOR) $(if $(filter 1,$(SIM_COVERAGE)),--coverage-line --coverage-user \
  $(abspath $(COV_SOURCES)))
COV_DATA := $(BUILD)/cov/data
SIM_ARGS = +verilator+coverage+file+$(COV_DATA)/$(@:run-%=%).dat

# Build a test simulator with assertions: $(call verilate,<simulator>,<top>,<jobs>,<arguments>)
verilate = @echo "building $(1)"; mkdir -p $(dir $(1)); \
  $(SIM_VERILATOR) --assert -O2 -Wno-fatal -Wno-lint -Wno-style --top-module $(2) -Mdir $(dir $(1)) \
  -o $(notdir $(1)) -j $(3) $(4) >$(dir $(1))build.log 2>&1 || { tail -40 $(dir $(1))build.log; exit 1; }

TESTS :=
-include $(sort $(wildcard dv/*/tests.mk))
include mk/checks.mk

.PHONY: lint lint-verilator lint-slang lint-layout lint-ports lint-format format test elab synth pnr list-tests

# ci, coverage, formal and mutants are scheduled in mk/checks.mk

lint: lint-verilator lint-slang lint-layout lint-ports lint-format
	@echo "lint: passed"

# Lint both shipped builds, simulation and synthesis
lint-verilator:
	@echo "lint: verilator -Wall (simulation build)"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(FILELIST) rtl/lint_waivers.vlt
	@echo "lint: verilator -Wall (synthesis build)"
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS --top-module $(TOP) -f $(FILELIST) rtl/lint_waivers.vlt

lint-slang:
	@echo "lint: slang (simulation build)"
	$(SLANG) --top $(TOP) -f $(FILELIST) --error-limit 50
	@echo "lint: slang (synthesis build)"
	$(SLANG) --top $(TOP) -DSYNTHESIS -f $(FILELIST) --error-limit 50

# Lint every unit at the reduced size it is laid out at. Signals and constants left
# unused by the smaller counts are expected there, so only those warnings are off.
LAYOUT_SIZES := syn/layout_sizes.txt

lint-layout:
	@set -e; grep -v '^#' $(LAYOUT_SIZES) | while read -r unit params; do \
	  flags=$$(echo $$params | awk '{for (i = 1; i < NF; i += 2) printf "-G%s=%s ", $$i, $$(i + 1)}'); \
	  echo "lint: $$unit at $$params (verilator and slang, synthesis build)"; \
	  $(VERILATOR) --lint-only -Wall -Wno-UNUSED -DSYNTHESIS --top-module $$unit $$flags \
	    -f $(FILELIST) rtl/lint_waivers.vlt; \
	  $(SLANG) --top $$unit -DSYNTHESIS $$flags -f $(FILELIST) --error-limit 50 -q; \
	done

# Fail on a combinational path from an input port to an output port of a unit laid out alone,
# because the referred input delays of syn/constraints.sdc leave such a path almost no time.
# Yosys finds the paths at the layout size, and only those in PORT_PATHS are accepted, each with
# its reason.
LAYOUT_UNITS := $(shell sed -n '/^units="/,/"$$/p' scripts/orfs.sh | tr -d '"' | sed 's/^units=//')
PORT_UNITS ?= $(LAYOUT_UNITS)
PORT_PATHS := syn/port_paths.txt

lint-ports:
	@start=$$(date +%s); failed=""; mkdir -p $(BUILD)/port_paths; \
	test -n "$(strip $(LAYOUT_UNITS))" || { echo "lint: no units in scripts/orfs.sh"; exit 1; }; \
	for unit in $$(awk '!/^#/ && NF { print $$1 }' $(PORT_PATHS) | sort -u); do \
	  case " $(strip $(LAYOUT_UNITS)) " in *" $$unit "*) continue;; esac; \
	  echo "lint: $(PORT_PATHS) names $$unit, which is not a laid-out unit"; \
	  failed="$$failed $$unit"; \
	done; \
	for unit in $(PORT_UNITS); do \
	  out=$(BUILD)/port_paths/$$unit.txt; rm -f $$out; \
	  params=$$(awk -v unit=$$unit '$$1 == unit {$$1 = ""; print}' $(LAYOUT_SIZES)); \
	  echo "lint: input-to-output paths of $$unit$${params:+ at$$params}"; \
	  ND_UNIT=$$unit ND_PARAMS="$$params" ND_PATHS_OUT=$$out \
	    $(YOSYS) -q -l $(BUILD)/port_paths/$$unit.log -c syn/port_paths.tcl >/dev/null; \
	  if [ "$$(tail -n 1 $$out 2>/dev/null)" != "end $$unit" ]; then \
	    echo "lint: $$unit FAILED, yosys gave no result (log in $(BUILD)/port_paths/$$unit.log)"; \
	    failed="$$failed $$unit"; \
	  elif ! diff <(awk -v unit=$$unit '$$1 == unit {print $$1, $$2, $$3}' $(PORT_PATHS) | sort) \
	      <(sed '$$d' $$out | sort) > $$out.diff; then \
	    echo "lint: $$unit FAILED, paths listed (<) and found (>) differ"; \
	    cat $$out.diff; \
	    failed="$$failed $$unit"; \
	  else \
	    sed '$$d' $$out | sed 's/^/lint: listed /'; \
	  fi; \
	done; \
	echo "lint: port paths checked in $$(($$(date +%s) - start)) s"; \
	test -z "$$failed" || { echo "lint: input-to-output paths FAILED in$$failed"; exit 1; }

lint-format:
	@echo "lint: verible format check on $(words $(SV_SOURCES)) files"
	@bad=0; for f in $(SV_SOURCES); do \
	  $(VERIBLE_FORMAT) --verify $(VERIBLE_FLAGS) $$f >/dev/null 2>&1 || { echo "lint: $$f needs formatting"; bad=1; }; \
	done; exit $$bad

format:
	$(VERIBLE_FORMAT) --inplace $(VERIBLE_FLAGS) $(SV_SOURCES)

test:
	+@$(CHECK_MAKE) -j$(TEST_JOBS) test-check

list-tests:
	@echo $(TESTS)

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang of $(TOP)"
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	@echo "elab: passed"

synth:
	@mkdir -p $(BUILD)/synth
	scripts/orfs.sh synth

pnr:
	@mkdir -p $(BUILD)/pnr
	scripts/orfs.sh pnr
