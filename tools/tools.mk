# Tool commands of the flow. Everything that names a particular tool stays here.
SIM_CMD      ?= poppy sim
ELAB_CMD     ?= gatesyn lint --top gdt_cluster --rules chip --no-latches
LINT_VERILATOR ?= verilator --lint-only -Wall
LINT_SLANG   ?= slang --quiet
