# Gooding-TLB build entry points. Tool commands come from tools/tools.mk.
include tools/tools.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

BUILD_DIR ?= build
TOP_F     := rtl/gdt_cluster.f
export SIM_CMD SIM_RANDINIT BUILD_DIR

.PHONY: all lint test elab clean

all: lint test elab

lint:
	$(LINT_VERILATOR) -f $(TOP_F) rtl/lint_waivers.vlt --top-module gdt_cluster
	$(LINT_VERILATOR) -f $(TOP_F) rtl/lint_waivers.vlt --top-module gdt_cluster_formal
	$(LINT_SLANG) -f $(TOP_F) --top gdt_cluster
	$(LINT_SLANG) -f $(TOP_F) --top gdt_cluster_formal

test:
	dv/run_tests.sh '$(TESTS)'

elab:
	$(ELAB_CMD) -f $(TOP_F)

clean:
	rm -rf $(BUILD_DIR)

include syn/synth.mk
include syn/pnr.mk
include model/model.mk
include dv/xcheck/xcheck.mk
