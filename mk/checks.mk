# Checks and their schedule

SBY ?= sby
NPROC := $(shell nproc)
CI_JOBS ?= $(NPROC)
TEST_JOBS ?= $(NPROC)
COV_JOBS ?= $(NPROC)
FORMAL_JOBS ?= $(NPROC)
MUTANT_JOBS ?= $(or $(filter-out 0,$(shell echo $$(($(NPROC) / 2)))),1)
MUTANT_NICE ?= nice -n 10
CI_DIR := build/ci
FORMAL_BUILD := build/formal
FORMAL_SBY := $(sort $(shell find formal -name '*.sby' 2>/dev/null))
CHECK_MAKE = $(MAKE) --no-print-directory -k -Otarget

# Start the tests that take minutes first, longest first by the last measured times, and the
# area that holds them
LONG_TESTS := top_envelope top_freq_edge top_rates top_random_2 top_random_4 top_random_3 \
    top_random_1 top_long_words top_ring_resize top_reset_traffic top_false_alarm top_renew_evict \
    top_nmd3_cuw top_stop_in_job top_nearfar_weak top_nearfar_carriers top_nearfar_edge \
    top_code_in_job top_noise_only top_reconfig top_nearfar_cuw
FIRST_AREAS := top
TEST_ORDER := $(foreach test,$(LONG_TESTS),$(filter $(test),$(TESTS))) $(filter-out $(LONG_TESTS),$(TESTS))

.PHONY: coverage formal ci

# Run a check's last step, keeping its status and output for the CI summary
record = set -o pipefail; mkdir -p $(CI_DIR); status=0; \
  { $(2); } 2>&1 | tee $(CI_DIR)/$(1).log || status=$$?; \
  echo $$status >$(CI_DIR)/$(1).status; exit $$status

cov-print-%:
	@echo $($*)

# Test areas and the simulators each one shares among its tests
TEST_AREAS := $(sort $(foreach test,$(TESTS),$(firstword $(subst _, ,$(test)))))
AREA_NAMES := $(join $(TEST_AREAS),$(addprefix :,$(shell echo $(TEST_AREAS) | tr a-z- A-Z_)))
area_upper = $(patsubst $(1):%,%,$(filter $(1):%,$(AREA_NAMES)))
area_sims = $(foreach name,$(sort $(filter $(call area_upper,$(1))_SIM $(call area_upper,$(1))_%_SIM, \
  $(.VARIABLES))),$($(name)))
area_tests = $(foreach test,$(TEST_ORDER),$(if $(filter $(1)_%,$(test)),$(test)))
test_area = $(firstword $(subst _, ,$(1)))

# Tests, each run once on its area's simulator, which also writes the test's coverage data
AREA_ORDER := $(foreach area,$(FIRST_AREAS),$(filter $(area),$(TEST_AREAS))) \
  $(filter-out $(FIRST_AREAS),$(TEST_AREAS))
BUILT_AREAS := $(foreach area,$(AREA_ORDER),$(if $(strip $(call area_sims,$(area))),$(area)))
TEST_BUILDS := $(addprefix test-build-,$(BUILT_AREAS))
TEST_RUNS := $(addprefix test-run-,$(TEST_ORDER))
ALL_SIMS := $(foreach area,$(BUILT_AREAS),$(call area_sims,$(area)))

.PHONY: test-start test-check test-area-sims $(TEST_BUILDS) $(TEST_RUNS)

test-start:
	@rm -rf build/logs/*.result $(COV_DATA)
	@scripts/shared_builds.sh

# List each test area with the simulators its build makes
test-area-sims:
	@$(foreach area,$(TEST_AREAS),echo "$(area) $(strip $(call area_sims,$(area)))";)

# Start every area build at once, bounded by the job slots. A build that waited for another would
# start on make's next pass over the goals, which in make ci comes only once every top-level test
# has started. The builds of LARGE_BUILDS, whose largest source files each take 2 to 3 GB to
# compile, take turns on a lock instead.
LARGE_BUILDS := back peak

$(TEST_BUILDS): test-build-%: | test-start
	+@$(if $(filter $*,$(LARGE_BUILDS)),mkdir -p build/logs && flock build/logs/large_build.lock) \
	  scripts/run_tests.sh build $* $(call area_sims,$*)

$(TEST_RUNS): test-run-%: | test-start
	+@scripts/run_tests.sh one $*

test-check: $(TEST_RUNS)
	@$(call record,test,scripts/run_tests.sh summary $(TESTS))

# Each test waits for its area's build. Where an area shares no simulator, its first test builds.
define TEST_AREA_RULES
ifneq ($(strip $(call area_sims,$(1))),)
$(addprefix test-run-,$(call area_tests,$(1))): | test-build-$(1)
else
$(addprefix test-run-,$(wordlist 2,999,$(call area_tests,$(1)))): | \
    test-run-$(firstword $(call area_tests,$(1)))
endif
endef
$(foreach area,$(TEST_AREAS),$(eval $(call TEST_AREA_RULES,$(area))))

# Make the folder of the coverage data before a simulator writes to it
$(addprefix run-,$(TESTS)): | $(COV_DATA)

$(COV_DATA):
	@mkdir -p $@

# Rebuild the simulators when a cover-point file changes
ifneq ($(ALL_SIMS),)
$(ALL_SIMS): $(COV_SOURCES)
endif

# Coverage of the test runs of the areas in COV_AREAS (every area by default)
COV_EXCLUDED := $(shell awk '($$1 == "area" || $$1 == "test") && NF >= 3 { print $$2 }' \
  dv/cov/exclusions.txt)
COV_AREA_LIST := $(filter-out $(COV_EXCLUDED), \
  $(if $(COV_AREAS),$(filter $(COV_AREAS),$(TEST_AREAS)),$(TEST_AREAS)))
COV_TESTS := $(filter-out $(COV_EXCLUDED),$(foreach test,$(TESTS), \
  $(if $(filter $(call test_area,$(test)),$(COV_AREA_LIST)),$(test))))
COV_UNBUILT := $(filter-out $(BUILT_AREAS),$(COV_AREA_LIST))

.PHONY: coverage-check

coverage:
	+@$(CHECK_MAKE) -j$(COV_JOBS) coverage-check

coverage-check: $(addprefix test-run-,$(COV_TESTS))
	@$(call record,coverage,COV_UNBUILT="$(COV_UNBUILT)" scripts/run_tests.sh coverage $(COV_TESTS))

# Mutants. In make ci a second make runs them once the top-level build is done, at a lower
# priority, so that they take the cores the other checks leave idle. Each compiles with one job
# to bound the memory.
MUTANT_IDS := $(shell scripts/run_mutants.sh list)
MUTANT_RUNS := $(addprefix mutant-,$(MUTANT_IDS))

.PHONY: mutants mutants-start mutants-check $(MUTANT_RUNS)

mutants:
	+@$(CHECK_MAKE) -j$(MUTANT_JOBS) mutants-check

mutants-start:
	@scripts/run_mutants.sh start
ifdef CI_CHECKS_PID
	@echo "mutants: waiting for the top-level build"
	@while [ ! -f $(CI_TOP_BUILT) ] && kill -0 $(CI_CHECKS_PID) 2>/dev/null; do sleep 5; done
endif

$(MUTANT_RUNS): mutant-%: | mutants-start
	+@$(MUTANT_NICE) scripts/run_mutants.sh one $*

mutants-check: $(MUTANT_RUNS)
	@$(call record,mutants,scripts/run_mutants.sh summary $(sort $(MUTANT_IDS)))

# Option of one task from a .sby file: $(call sby_option,file,task,key)
sby_option = awk -v task=$(2) -v key=$(3) '/^\[/ { on = ($$0 == "[options]") } \
  on && ($$1 == key || $$1 == task":" && $$2 == key) { print $$NF }' $(1) | tail -n 1

# Tasks of a .sby file, or default
sby_tasks = $(or $(shell awk '/^\[/ { on = ($$0 == "[tasks]"); next } on && NF { print $$1 }' $(1)),default)

# Run one SymbiYosys task and accept only PASS: $(call formal_task,file,task)
define formal_task
dir=$(CURDIR)/$(FORMAL_BUILD)/$$(dirname $(1) | sed 's|^formal/||; s|/|_|g'); \
name=$$(basename $(1) .sby); \
work=$$dir/$${name}_$(2); \
args=$(2); [ $(2) = default ] && args=""; \
mode=$$($(call sby_option,$(1),$(2),mode)); \
depth=$$($(call sby_option,$(1),$(2),depth)); \
engine=$$(awk -v task=$(2) '/^\[/ { on = ($$0 == "[engines]"); next } \
  on && NF { sub("^" task ":", ""); if ($$0 !~ /^[a-z_]+:/) print $$1 }' $(1) | head -n 1); \
mkdir -p $$dir; rm -rf $$work; \
echo "formal: $(1) task $(2), $$mode with $$engine, running"; \
start=$$(date +%s); \
(cd $$(dirname $(1)) && timeout $${FORMAL_TIMEOUT:-1800} $(SBY) -f -d $$work \
  $$(basename $(1)) $$args) > $$dir/$${name}_$(2).log 2>&1; \
rc=$$?; \
result=$$(awk '{ print $$1; exit }' $$work/status 2>/dev/null); \
[ $$rc -eq 124 ] && result=TIMEOUT; \
[ -n "$$result" ] || result="ERROR (exit $$rc)"; \
if [ "$$mode" = bmc ]; then bound="bounded, depth $${depth:-20}"; \
elif [ "$$engine" = abc ]; then bound="unbounded (pdr)"; \
else bound="unbounded (induction, depth $${depth:-20})"; fi; \
echo "formal: $(1) task $(2) $$result, $$bound ($$(($$(date +%s) - start))s)"; \
echo "$$result" > $(FORMAL_BUILD)/results/$${name}_$(2).result; \
if [ "$$result" != PASS ]; then tail -n 8 $$dir/$${name}_$(2).log | sed 's/^/    /'; fi
endef

FORMAL_PAIRS := $(foreach sby,$(FORMAL_SBY),$(addprefix $(sby)@,$(call sby_tasks,$(sby))))
formal_name = $(basename $(notdir $(firstword $(subst @, ,$(1)))))_$(lastword $(subst @, ,$(1)))
FORMAL_RUNS := $(foreach pair,$(FORMAL_PAIRS),formal-$(call formal_name,$(pair)))

.PHONY: formal-start formal-check $(FORMAL_RUNS)

formal:
	+@$(CHECK_MAKE) -j$(FORMAL_JOBS) formal-check

formal-start:
	@rm -rf $(FORMAL_BUILD)/results
	@mkdir -p $(FORMAL_BUILD)/results

$(foreach pair,$(FORMAL_PAIRS),$(eval formal-$(call formal_name,$(pair)): | formal-start; \
  @$$(call formal_task,$(firstword $(subst @, ,$(pair))),$(lastword $(subst @, ,$(pair))))))

# Accept the proofs only if every task of every .sby file passed
define formal_summary
status=0; \
test -n "$(FORMAL_SBY)" || { echo "formal: FAIL no .sby files under formal/"; status=1; }; \
for pair in $(FORMAL_PAIRS); do \
  sby=$${pair%@*}; task=$${pair#*@}; name=$$(basename $$sby .sby); \
  result=$$(cat $(FORMAL_BUILD)/results/$${name}_$$task.result 2>/dev/null); \
  [ "$$result" = PASS ] || { echo "formal: $$sby task $$task $${result:-not run}"; status=1; }; \
done; \
if [ $$status -eq 0 ]; then echo "formal: passed"; else echo "formal: FAILED"; fi; \
exit $$status
endef

formal-check: $(FORMAL_RUNS)
	@$(call record,formal,$(formal_summary))

# Lint and elaboration as single steps
.PHONY: lint-check elab-check

lint-check:
	+@$(call record,lint,$(MAKE) --no-print-directory lint)

elab-check:
	+@$(call record,elab,$(MAKE) --no-print-directory elab)

# Every check in one schedule, the long chains first, and the mutants in a second make that
# fills the idle cores. Make starts a target that becomes ready only on its next pass over the
# goals, and a pass waits for a job slot for each ready target, so the mutants in the same make
# would hold back every area's tests until the last mutant had started.
CI_CHECKS := lint test elab formal coverage mutants
CI_RESULT_LINE := ^(lint: passed|[0-9]+ passed, |elab: passed|formal: (passed|FAILED)|total lines |mutants: [0-9])
CI_GOALS := $(addprefix test-run-,$(foreach test,$(LONG_TESTS),$(filter $(test),$(TESTS)))) \
  formal-check lint-check elab-check test-check coverage-check
CI_MUTANT_JOBS ?= $(CI_JOBS)
CI_TOP_BUILT := build/logs/build_$(firstword $(BUILT_AREAS)).result

# Run every check, then list each one's result and last line
ci:
	+@rm -rf $(CI_DIR) $(CI_TOP_BUILT); mkdir -p $(CI_DIR); start=$$(date +%s); \
	echo "ci: $(CI_CHECKS) side by side, $(CI_JOBS) jobs and $(CI_MUTANT_JOBS) for the mutants"; \
	$(CHECK_MAKE) -j$(CI_JOBS) $(CI_GOALS) & checks=$$!; \
	$(CHECK_MAKE) -j$(CI_MUTANT_JOBS) CI_CHECKS_PID=$$checks mutants-check; \
	wait $$checks; \
	status=0; \
	for check in $(CI_CHECKS); do \
	  rc=$$(cat $(CI_DIR)/$$check.status 2>/dev/null); \
	  last=$$(grep -E "$(CI_RESULT_LINE)" $(CI_DIR)/$$check.log 2>/dev/null | tail -n 1); \
	  if [ "$$rc" = 0 ]; then printf 'ci: %-9s passed  %s\n' $$check "$$last"; continue; fi; \
	  [ -n "$$rc" ] || last="not run"; \
	  printf 'ci: %-9s FAILED  %s\n' $$check "$${last:-exit $$rc}"; \
	  status=1; \
	done; \
	echo "ci: finished in $$(($$(date +%s) - start))s"; \
	exit $$status
