.PHONY: coverage

# WDW_LIST=FILE runs another top-level list
coverage:
	bash dv/coverage/run.sh $(BUILD)/coverage $(JOBS)
