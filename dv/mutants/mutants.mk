# One-line RTL faults of dv/mutants/mutants.tsv, each run against its named test
EQUIV_CMD    ?= eqy -j 2
MUTANT_UNITS ?= apb_regs axi core_tlb engine fabric l1_shadow miss slice switch top tree walk walk_cache walker xlate common

.PHONY: mutants

mutants:
	SIM_CMD="$(SIM_CMD)" BUILD_CHECK="$(LINT_SLANG)" EQUIV_CMD="$(EQUIV_CMD)" BUILD_DIR="$(BUILD_DIR)" \
	  python3 dv/mutants/run_mutants.py --units "$(MUTANT_UNITS)"
