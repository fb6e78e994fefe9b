FORMAL_PROOFS := banks wait segments admit

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

# sby stops a proof at the timeout of formal/sched/sched.sby and reports TIMEOUT, which fails
# the target like FAIL or UNKNOWN
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@sby -f -d $(BUILD)/formal/$* formal/sched/sched.sby $* >$(BUILD)/formal/$*.log 2>&1; \
	  status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $(BUILD)/formal/$*.log | tail -n 1); \
	  grep -h 'summary: Elapsed clock time' $(BUILD)/formal/$*.log | tail -n 1; \
	  if [ "$$status" = PASS ]; then echo "PASS formal/$*"; \
	  else tail -n 20 $(BUILD)/formal/$*.log; echo "FAIL formal/$* ($${status:-no verdict})"; exit 1; fi

# make ci runs every proof and lets a failure pass only where the known-issues list names it
.PHONY: formal-ci
formal-ci:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) -s -k formal >$(BUILD)/formal/ci.log 2>&1; \
	  status=0; \
	  for proof in $(FORMAL_PROOFS); do \
	    if grep -qx "PASS formal/$$proof" $(BUILD)/formal/ci.log; then echo "PASS formal/$$proof"; \
	    elif grep -q "^formal/$$proof " dv/tests/known_issues.txt; then echo "KNOWN formal/$$proof"; \
	    else echo "FAIL formal/$$proof"; status=1; fi; \
	  done; \
	  [ $$status -eq 0 ] || cat $(BUILD)/formal/ci.log; \
	  exit $$status
