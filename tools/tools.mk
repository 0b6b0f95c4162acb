# Tool commands of the flow. Everything that names a particular tool stays here.
SIM_CMD      ?= poppy sim --threads 1 --build-threads 1
ELAB_CMD     ?= gatesyn lint --top gdt_cluster --rules chip --no-latches \
                --ours syn/macros.sv --blackbox fakeram7_64x256
LINT_VERILATOR ?= verilator --lint-only -Wall
LINT_SLANG   ?= slang --quiet
SYNTH_CMD    ?= gatesyn tools/synth.tcl
SYNTH_REPORT ?= python3 tools/synth_report.py
SIM_RANDINIT ?= --two-state=random:{seed} --two-state-module {module}
PNR_EXE      ?= $(shell command -v laypnr)
PNR_EQUIV_CMD ?= bash tools/equiv.sh
GATE_SIM_CMD ?= poppy sim -nospecify
GATE_CELLS   ?= $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
PNR_WIRING_HOOK ?= $(abspath tools/wiring_check.tcl)
PNR_ROUTE_HOOK ?= $(abspath tools/route_repair.tcl)
