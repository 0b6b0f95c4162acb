# Line and branch coverage of rtl/ over every test list, merged and annotated
# in $(BUILD_DIR)/coverage. TESTS narrows the run to matching test names.
# coverage-ci counts the unit and formal harness rows alone, in
# $(BUILD_DIR)/coverage-ci.
COV_JOBS ?= $(or $(TEST_JOBS),$(shell nproc))

.PHONY: coverage coverage-ci

coverage:
	COV_DIR=$(or $(BUILD_DIR),build)/coverage COV_JOBS=$(COV_JOBS) \
	  dv/coverage/run_coverage.sh '$(TESTS)'

coverage-ci:
	COV_DIR=$(or $(BUILD_DIR),build)/coverage-ci COV_JOBS=$(COV_JOBS) \
	  COV_LISTS='dv/unit dv/formal' dv/coverage/run_coverage.sh '$(TESTS)'
