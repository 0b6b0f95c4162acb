# Tool commands of the flow. Everything that names a particular tool stays here.
SIM_CMD      ?= poppy sim
ELAB_CMD     ?= gatesyn lint --top gdt_cluster --rules chip --no-latches \
                --ours syn/macros.sv --blackbox fakeram7_64x256
LINT_VERILATOR ?= verilator --lint-only -Wall
LINT_SLANG   ?= slang --quiet
SYNTH_CMD    ?= gatesyn tools/synth.tcl
SYNTH_REPORT ?= python3 tools/synth_report.py
SIM_RANDINIT ?= --two-state=random:{seed} --two-state-module {module}
