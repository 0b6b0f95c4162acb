# Layout of each unit at the layout configuration: synthesis, then the router
# under OpenROAD-flow-scripts, the equivalence check of the routed netlist
# and the sign-off figures. Each unit takes its port budgets from the timing
# of the full-size cluster netlist (syn/synth.mk), which is synthesized
# again first when the RTL is newer. Results land in $(BUILD_DIR)/pnr/UNIT.
PNR_DIR     ?= $(BUILD_DIR)/pnr
PNR_UNITS   ?= core_tlb slice xbar walk shootdown
PNR_LIST    ?= syn/units/layout_units.f
PNR_CORES   ?= 3
PNR_THREADS ?= 3
PNR_JOBS    ?= 1
PNR_ABS     := $(abspath $(PNR_DIR))
PNR_SDC      = $(abspath $(BUDGET_DIR))/gdt_layout_$*.sdc
GATE_NETLIST ?= $(SYNTH_DIR)/$(SYNTH_TOP).v

$(GATE_NETLIST): $(shell find rtl -name '*.sv' -o -name '*.svh') $(SYNTH_SDC) tools/synth.tcl
	$(MAKE) --no-print-directory synth

.PHONY: pnr pnr-units pnr-gate
.PHONY: $(addprefix pnr-,$(PNR_UNITS))
.PHONY: $(addprefix pnr-synth-,$(PNR_UNITS)) $(addprefix pnr-flow-,$(PNR_UNITS))
.PHONY: $(addprefix pnr-equiv-,$(PNR_UNITS)) $(addprefix pnr-report-,$(PNR_UNITS))

# PNR_JOBS units are laid out side by side (one by default, so the machine
# keeps cores for others). Every unit runs to its end, and the run fails if
# any of them failed.
pnr: $(BUDGET_MARK)
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-gate || status=1; \
	echo "pnr: gate level took $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory pnr-summary || status=1; \
	exit $$status

# A netlist older than the RTL is synthesized again, which also writes new
# budgets, before any unit starts. Budgets are made here only when they are
# still older than the netlist or their scripts.
$(BUDGET_MARK): $(GATE_NETLIST) syn/port_budgets.tcl $(BUDGET_UNIT_SDC)
	@for input in $^; do \
	  [ -f $@ ] && [ $@ -nt $$input ] || { $(MAKE) --no-print-directory budgets; exit $$?; }; \
	done

# The folders are removed on a line of their own, which make -n leaves alone.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(BUDGET_MARK)
	@rm -rf $(PNR_DIR)/$*/flow $(PNR_DIR)/$*/equiv $(PNR_DIR)/$*/equiv.status
	@start=$$(date +%s); \
	status=0; \
	$(MAKE) --no-print-directory pnr-synth-$* && \
	$(MAKE) --no-print-directory pnr-flow-$* || status=1; \
	if [ $$status -eq 0 ]; then \
	  $(MAKE) --no-print-directory pnr-equiv-$* || status=1; \
	  $(MAKE) --no-print-directory pnr-report-$* || status=1; \
	fi; \
	echo "pnr: $* took $$(( $$(date +%s) - start )) s"; \
	exit $$status

$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%: $(BUDGET_MARK)
	@test -f "$(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib" || \
	  { echo "pnr: no ASAP7 platform in '$(PLATFORM_DIR)'"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/synth
	@mkdir -p $(PNR_DIR)/$*/synth
	$(SYNTH_CMD) $(PNR_ABS)/$*/synth gdt_layout_$* $(PNR_LIST) $(PNR_SDC) $(PLATFORM_DIR) \
	  $(PNR_THREADS) "" $(PNR_ABS)/$*/synth/stages > $(PNR_DIR)/$*/synth/synth.log 2>&1 || \
	  { tail -n 30 $(PNR_DIR)/$*/synth/synth.log; exit 1; }
	@# A miss by the layout estimate (exit 1) is left to the router to repair.
	$(SYNTH_REPORT) $(PNR_DIR)/$*/synth || test $$? -eq 1

# The flow starts from the netlist above and redoes every stage. It runs
# without the -k and -j of the make above it, because its stages leave some
# of their outputs to later rules, which fail when make keeps going.
$(addprefix pnr-flow-,$(PNR_UNITS)): pnr-flow-%: $(BUDGET_MARK)
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/flow
	@mkdir -p $(PNR_DIR)/$*/flow
	MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile finish \
	  DESIGN_CONFIG=$(abspath syn/config.mk) \
	  DESIGN_NAME=gdt_layout_$* \
	  WORK_HOME=$(PNR_ABS)/$*/flow \
	  SYNTH_NETLIST_FILES=$(PNR_ABS)/$*/synth/gdt_layout_$*.v \
	  SDC_FILE=$(PNR_SDC) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  SIGNOFF_WIRING_TCL=$(PNR_WIRING_HOOK) \
	  POST_DETAIL_ROUTE_TCL=$(PNR_ROUTE_HOOK) \
	  NUM_CORES=$(PNR_CORES) > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { tail -n 40 $(PNR_DIR)/$*/flow.log; exit 1; }

# The exit status of the check is kept for the report.
$(addprefix pnr-equiv-,$(PNR_UNITS)): pnr-equiv-%:
	@mkdir -p $(PNR_DIR)/$*
	@rm -f $(PNR_DIR)/$*/equiv.status
	@status=0; \
	$(PNR_EQUIV_CMD) $(PNR_ABS)/$*/equiv gdt_layout_$* $(PNR_LIST) $(PNR_ABS)/$*/synth/stages \
	  $(PNR_ABS)/$*/flow/results/asap7/gdt_layout_$*/base/6_final.v $(PLATFORM_DIR) || status=$$?; \
	echo $$status > $(PNR_DIR)/$*/equiv.status; \
	exit $$status

$(addprefix pnr-report-,$(PNR_UNITS)): pnr-report-%:
	python3 syn/pnr_report.py --unit $* $(PNR_DIR)

.PHONY: pnr-summary
pnr-summary:
	python3 syn/pnr_report.py --summary $(addprefix --unit ,$(PNR_UNITS)) $(PNR_DIR)

# Gate level: the synthesized cluster at full size runs one top-level test,
# and leaves reset from an unknown state with every control output known.
GATE_TESTS   ?= top_smoke:tb_cluster:+TEST=smoke reset_from_x:tb_gate_reset:
GATE_DIR     := $(PNR_DIR)/gate

pnr-gate: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	@status=0; \
	for test in $(GATE_TESTS); do \
	  name=$${test%%:*}; rest=$${test#*:}; top=$${rest%%:*}; args=$${rest#*:}; \
	  start=$$(date +%s); \
	  $(GATE_SIM_CMD) -f dv/gate/tb_gate.f $(GATE_CELLS) $(GATE_NETLIST) --top $$top --seed 1 \
	    $$args > $(GATE_DIR)/$$name.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && tail -n 5 $(GATE_DIR)/$$name.log | grep -q '^TEST PASSED'; then \
	    result=pass; else result=fail; status=1; fi; \
	  echo "gate $$name: $$result (exit $$rc, $$(( $$(date +%s) - start )) s)"; \
	done; \
	exit $$status
