SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
MUTANT_JOBS ?= $(JOBS)

FILES := -f rtl/wdw.f
TOP := wdw_top
FULL := WDW_HAS_4096=1 WDW_HAS_X25519=1
REDUCED := WDW_HAS_4096=0 WDW_HAS_X25519=0
BUILDS := full reduced
params = $(if $(filter full,$(1)),$(FULL),$(REDUCED))

.PHONY: all lint elab test test-long ci clean mutants acceptance

include syn/synth.mk
include dv/coverage/coverage.mk
include formal/formal.mk

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt $(FILES) \
	  $(addprefix -G,$(call params,$*))
	slang --quiet --top $(TOP) $(FILES) $(foreach p,$(call params,$*),-G $(p))

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang -D SYNTHESIS --top $(TOP) $(FILES) \
	  $(foreach p,$(call params,$*),-G $(p)); script syn/elab.ys"

test:
	bash dv/run_suite.sh $(BUILD)/test $(JOBS)

# Lint, elab and the proofs run on one core each, so they share the cores with make test instead of
# leaving one idle before it.
ci:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/formal/ci.txt
	@$(MAKE) -s lint elab formal-ci >$(BUILD)/checks.log 2>&1 & checks=$$!; \
	  status=0; $(MAKE) test || status=$$?; \
	  wait $$checks || { cat $(BUILD)/checks.log; echo "FAIL make lint elab formal-ci"; status=1; }; \
	  cat $(BUILD)/formal/ci.txt 2>/dev/null; \
	  [ $$status -eq 0 ]
	$(MAKE) mutants

test-long:
	WDW_LIST=dv/tests/list_long.txt bash dv/run_tests.sh $(BUILD)/test-long $(JOBS)

acceptance:
	bash dv/run_acceptance.sh $(BUILD)/acceptance $(JOBS)

clean:
	rm -rf $(BUILD)

# A mutant builds its unit with two compile jobs but simulates on one core, so one mutant per
# core keeps every core busy.
mutants:
	python3 scripts/mutants.py run --build $(abspath $(BUILD))/mutants --jobs $(MUTANT_JOBS) \
	  --baselines $(abspath $(BUILD))/test/unit.txt

# survivors of make mutants that eqy proves equivalent, one dv/mutants/mutant<id>.eqy each
.PHONY: mutant-proofs
mutant-proofs:
	python3 dv/mutants/prove.py --build $(abspath $(BUILD))/mutant-proofs
