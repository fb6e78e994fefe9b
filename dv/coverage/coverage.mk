.PHONY: coverage

# WDW_LIST=FILE runs another top-level list, and WDW_UNITS="keys seq" only the named unit testbenches
coverage:
	bash dv/coverage/run.sh $(BUILD)/coverage $(JOBS)
