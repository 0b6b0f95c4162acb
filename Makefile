# Gooding-TLB build entry points. Tool commands come from tools/tools.mk.
include tools/tools.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

BUILD_DIR ?= build
TOP_F     := rtl/gdt_cluster.f
FORMAT_CMD ?= verible-verilog-format
export SIM_CMD SIM_RANDINIT BUILD_DIR

.PHONY: all lint format-check test elab clean

all: lint test elab

RTL_SOURCES := $(wildcard rtl/*/*.sv rtl/*/*.svh)

lint: format-check
	$(LINT_VERILATOR) -f $(TOP_F) rtl/lint_waivers.vlt --top-module gdt_cluster
	$(LINT_VERILATOR) -f $(TOP_F) rtl/lint_waivers.vlt --top-module gdt_cluster_formal
	$(LINT_SLANG) -f $(TOP_F) --top gdt_cluster
	$(LINT_SLANG) -f $(TOP_F) --top gdt_cluster_formal

# every RTL file as the formatter would write it (rtl/verible.flags)
format-check:
	@fail=0; for f in $(RTL_SOURCES); do \
	  $(FORMAT_CMD) --flagfile=rtl/verible.flags --verify $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; fail=1; }; \
	done; exit $$fail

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
