# Synthesis of the whole cluster at the ASAP7 slow corner. The command comes
# from tools/tools.mk, and results land in $(BUILD_DIR)/synth.
SYNTH_DIR     ?= $(BUILD_DIR)/synth
SYNTH_TOP     ?= gdt_cluster
SYNTH_LIST    ?= rtl/gdt_cluster.f
SYNTH_SDC     ?= syn/gdt_cluster.sdc
SYNTH_THREADS ?= 4
PLATFORM_DIR  ?= $(FLOW_HOME)/platforms/asap7

# Units counted apart in the cell report
SYNTH_UNITS ?= gdt_core_tlb* gdt_slice_xbar* gdt_l2_slice* gdt_walk_scheduler* \
               gdt_walker* gdt_walk_cache* gdt_axi_master* gdt_shootdown_engine* \
               gdt_inv_tree* gdt_fabric_port* gdt_apb_regs* \
               gdt_walk_unit* gdt_shootdown_unit*

# Port budgets of the unit layouts, from the timing of this netlist
BUDGET_DIR      ?= $(SYNTH_DIR)/budgets
BUDGET_UNIT_SDC ?= syn/gdt_unit.sdc
BUDGET_MARK     := $(BUDGET_DIR)/budgets.log

.PHONY: synth budgets

# The budgets are written before the report, because a missed layout
# estimate fails the report but leaves the netlist and its timing usable.
synth:
	@test -f "$(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib" || \
	  { echo "synth: no ASAP7 platform in '$(PLATFORM_DIR)'"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.txt $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/$(SYNTH_TOP).v
	$(SYNTH_CMD) $(SYNTH_DIR) $(SYNTH_TOP) $(SYNTH_LIST) $(SYNTH_SDC) $(PLATFORM_DIR) \
	  $(SYNTH_THREADS) "$(SYNTH_UNITS)" > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -n 30 $(SYNTH_DIR)/synth.log; exit 1; }
	@status=0; \
	if [ "$(SYNTH_TOP)" = gdt_cluster ]; then \
	  $(MAKE) --no-print-directory budgets || status=1; \
	fi; \
	$(SYNTH_REPORT) $(SYNTH_DIR) || status=1; \
	exit $$status

# The router times the netlist, and the log is kept beside the files only
# when every unit got its budgets.
budgets:
	@test -f $(SYNTH_DIR)/gdt_cluster.v || \
	  { echo "budgets: no cluster netlist in $(SYNTH_DIR), run make synth"; exit 1; }
	@rm -rf $(BUDGET_DIR)
	@mkdir -p $(BUDGET_DIR)
	BUDGET_NETLIST=$(abspath $(SYNTH_DIR)/gdt_cluster.v) BUDGET_SDC=$(abspath $(SYNTH_SDC)) \
	BUDGET_UNIT_SDC=$(abspath $(BUDGET_UNIT_SDC)) BUDGET_DIR=$(abspath $(BUDGET_DIR)) \
	PLATFORM_DIR=$(PLATFORM_DIR) \
	  $(PNR_EXE) -no_init -exit syn/port_budgets.tcl > $(SYNTH_DIR)/budgets.log 2>&1 || \
	  { tail -n 30 $(SYNTH_DIR)/budgets.log; exit 1; }
	@grep '^port_budgets:' $(SYNTH_DIR)/budgets.log
	@mv $(SYNTH_DIR)/budgets.log $(BUDGET_MARK)
