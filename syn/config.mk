# Layout on ASAP7 with the flow scripts of OpenROAD, for the cluster or one
# unit top of syn/units (make pnr names it)
SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

export DESIGN_NAME     ?= gdt_cluster
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM        = asap7

# The flow starts from a netlist of our own synthesis
export SYNTH_NETLIST_FILES ?= $(REPO_DIR)/build/synth/gdt_cluster.v
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)
export SDC_FILE            ?= $(SYN_DIR)/gdt_cluster.sdc

# Slice banks
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow corner for the flow, both corners for sign-off
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# A unit's ports are plain nets between units in the cluster, whose timing
# gives the port budgets, so the layout puts no buffers on them.
ifneq ($(filter gdt_layout_%,$(DESIGN_NAME)),)
export DONT_BUFFER_PORTS = 1
endif

# The slice crossbar has some 3,100 ports and only a few thousand cells, so
# its die is sized for the pins along its edge, not for its cells.
ifeq ($(DESIGN_NAME),gdt_layout_xbar)
export CORE_UTILIZATION = 4
endif

# Reset pins are timed from the resize step on
export PRE_FLOORPLAN_TCL             = $(SYN_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL  = $(SYN_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL          = $(SYN_DIR)/data_pins_only.tcl

# Bare port-to-port nets get a cell for hold repair
export POST_RESIZE_TCL = $(SYN_DIR)/feedthrough_buffers.tcl

# Sign-off figures per corner for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff_report.tcl
