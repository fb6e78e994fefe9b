FORMAL_TASKS := banks wait segments admit bmc

.PHONY: formal $(addprefix formal-,$(FORMAL_TASKS))

formal: $(addprefix formal-,$(FORMAL_TASKS))

# sby stops a task at the timeout of formal/sched/sched.sby and reports TIMEOUT, which fails
# the target like FAIL, UNKNOWN or ERROR
$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@sby -f -d $(BUILD)/formal/$* formal/sched/sched.sby $* >$(BUILD)/formal/$*.log 2>&1; \
	  status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $(BUILD)/formal/$*.log | tail -n 1); \
	  mode=$$(sed -n 's/^\(proof\|$*\): mode //p' formal/sched/sched.sby | tail -n 1); \
	  depth=$$(sed -n 's/^$*: depth //p' formal/sched/sched.sby); \
	  case $$mode in prove) method=k-induction ;; *) method=$$mode ;; esac; \
	  grep -h 'summary: Elapsed clock time' $(BUILD)/formal/$*.log | tail -n 1; \
	  if [ "$$status" = PASS ]; then echo "PASS formal/$* ($$method, depth $$depth)"; \
	  else tail -n 20 $(BUILD)/formal/$*.log; \
	    echo "FAIL formal/$*: $${status:-no verdict} ($$method, depth $$depth)"; exit 1; fi

# make ci runs every task. A known issue excuses an undecided proof only, whose sby verdict is
# UNKNOWN, and only where its entry quotes that verdict.
.PHONY: formal-ci
formal-ci:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) -s -k formal >$(BUILD)/formal/ci.log 2>&1; \
	  for task in $(FORMAL_TASKS); do \
	    grep -E "^(PASS|FAIL) formal/$$task[ :]" $(BUILD)/formal/ci.log | tail -n 1 | grep . || \
	      echo "FAIL formal/$$task: no verdict"; \
	  done >$(BUILD)/formal/verdicts.txt; \
	  awk -f dv/known_issues.awk dv/tests/known_issues.txt $(BUILD)/formal/verdicts.txt | \
	    sed -E '/^KNOWN formal\/[a-z]+: UNKNOWN /!s/^KNOWN /FAIL /' >$(BUILD)/formal/ci.txt; \
	  cat $(BUILD)/formal/ci.txt; \
	  if grep -q '^FAIL' $(BUILD)/formal/ci.txt || [ "$$(grep -cE '^(PASS|KNOWN) ' $(BUILD)/formal/ci.txt)" -ne $(words $(FORMAL_TASKS)) ]; then \
	    cat $(BUILD)/formal/ci.log; exit 1; fi
