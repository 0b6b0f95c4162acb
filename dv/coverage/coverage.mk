# Line and branch coverage of rtl/ over every test list, merged and annotated
# in $(BUILD_DIR)/coverage. TESTS narrows the run to matching test names.
COV_JOBS ?= $(or $(TEST_JOBS),$(shell nproc))

.PHONY: coverage

coverage:
	COV_DIR=$(or $(BUILD_DIR),build)/coverage COV_JOBS=$(COV_JOBS) \
	  dv/coverage/run_coverage.sh '$(TESTS)'
