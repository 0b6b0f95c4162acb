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

.PHONY: synth

synth:
	@test -f "$(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib" || \
	  { echo "synth: no ASAP7 platform in '$(PLATFORM_DIR)'"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.txt $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/$(SYNTH_TOP).v
	$(SYNTH_CMD) $(SYNTH_DIR) $(SYNTH_TOP) $(SYNTH_LIST) $(SYNTH_SDC) $(PLATFORM_DIR) \
	  $(SYNTH_THREADS) "$(SYNTH_UNITS)" > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -n 30 $(SYNTH_DIR)/synth.log; exit 1; }
	$(SYNTH_REPORT) $(SYNTH_DIR)
