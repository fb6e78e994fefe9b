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
