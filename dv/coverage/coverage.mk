# Code coverage of the shipped builds and the unit testbenches

COVERAGE_DIR ?= $(BUILD)/coverage

.PHONY: coverage

coverage:
	@bash dv/coverage/run.sh $(COVERAGE_DIR)
