# Coverage and formal checks

# Read once, whether from the Makefile or from a second -f
ifndef ND_CHECKS_MK
ND_CHECKS_MK := 1

SBY ?= sby
FORMAL_BUILD := build/formal
FORMAL_SBY := $(sort $(shell find formal -name '*.sby' 2>/dev/null))

.PHONY: coverage formal

coverage:
	@scripts/coverage.sh

# Print a variable or the list of <AREA>_*SIM variables for the coverage script
cov-print-vars-%:
	@echo $(sort $(filter $*_SIM $*_%_SIM,$(.VARIABLES)))

cov-print-%:
	@echo $($*)

# Option of one task from a .sby file: $(call sby_option,file,task,key)
sby_option = awk -v task=$(2) -v key=$(3) '/^\[/ { on = ($$0 == "[options]") } \
  on && ($$1 == key || $$1 == task":" && $$2 == key) { print $$NF }' $(1) | tail -n 1

# Run every SymbiYosys task and accept only PASS
formal:
	@test -n "$(FORMAL_SBY)" || { echo "formal: FAIL no .sby files under formal/"; exit 1; }
	@status=0; \
	for sby in $(FORMAL_SBY); do \
	  name=$$(basename $$sby .sby); \
	  dir=$(CURDIR)/$(FORMAL_BUILD)/$$(dirname $$sby | sed 's|^formal/||; s|/|_|g'); \
	  mkdir -p $$dir; \
	  tasks=$$(awk '/^\[/ { on = ($$0 == "[tasks]"); next } on && NF { print $$1 }' $$sby); \
	  for task in $${tasks:-default}; do \
	    work=$$dir/$${name}_$$task; \
	    args=$$task; [ $$task = default ] && args=""; \
	    mode=$$($(call sby_option,$$sby,$$task,mode)); \
	    depth=$$($(call sby_option,$$sby,$$task,depth)); \
	    engine=$$(awk -v task=$$task '/^\[/ { on = ($$0 == "[engines]"); next } \
	      on && NF { sub("^" task ":", ""); if ($$0 !~ /^[a-z_]+:/) print $$1 }' $$sby | head -n 1); \
	    echo "formal: $$sby task $$task, $$mode with $$engine, running"; \
	    rm -rf $$work; \
	    (cd $$(dirname $$sby) && timeout $${FORMAL_TIMEOUT:-1800} $(SBY) -f -d $$work \
	      $$(basename $$sby) $$args) > $$dir/$${name}_$$task.log 2>&1; \
	    rc=$$?; \
	    result=$$(awk '{ print $$1; exit }' $$work/status 2>/dev/null); \
	    [ $$rc -eq 124 ] && result=TIMEOUT; \
	    [ -n "$$result" ] || result="ERROR (exit $$rc)"; \
	    if [ "$$mode" = bmc ]; then bound="bounded, depth $${depth:-20}"; \
	    elif [ "$$engine" = abc ]; then bound="unbounded (pdr)"; \
	    else bound="unbounded (induction, depth $${depth:-20})"; fi; \
	    echo "formal: $$sby task $$task $$result, $$bound"; \
	    if [ "$$result" != PASS ]; then \
	      status=1; tail -n 8 $$dir/$${name}_$$task.log | sed 's/^/    /'; \
	    fi; \
	  done; \
	done; \
	if [ $$status -eq 0 ]; then echo "formal: passed"; else echo "formal: FAILED"; fi; \
	exit $$status

endif
