LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SDC_FILE = $(LAYOUT_DIR)/../smn_npu_top.sdc
# the flow hides SDC_FILE from its later steps, and the hooks read the
# launch offset of the inputs from it
export LAYOUT_SDC_FILE = $(SDC_FILE)
# The inputs are launched this much earlier than the tree's estimate after
# clock tree synthesis asks, because the arrivals on the routed wires differ
# from it and the summary checks the launch on those.
export INPUT_LAUNCH_MARGIN = 5

# corners
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros of the netlist
# The macro models exist at one corner only, so the same Liberty file
# serves both corners.
LAYOUT_MACRO_NAMES := fakeram7_2048x39 fakeregfile_64x64
LAYOUT_MACROS := $(foreach macro,$(LAYOUT_MACRO_NAMES),\
	$(if $(shell grep -l -m 1 -w '^ *$(macro)' $(SYNTH_NETLIST_FILES) 2> /dev/null),$(macro)))
ifneq ($(LAYOUT_MACROS),)
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif

# floorplan and placement
# The scratchpad's macros stand in columns with channels and a corridor, and
# each port's request pins stand together, so that routing passes between
# the macros and a request's path to its ready output stays short.
ifeq ($(LAYOUT_UNIT),smn_spad)
export DIE_AREA = 0 0 917.70 799.74
export CORE_AREA = 2.16 2.16 915.54 797.58
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/smn_spad_macros.tcl
export IO_CONSTRAINTS = $(LAYOUT_DIR)/smn_spad_io.tcl
# Hold is repaired to 40 ps above zero, because detailed routing took up to
# 22 ps from paths between branches of this tree at BC that met on the
# global routes, and a margin of 20 ps left one of them short.
export HOLD_SLACK_MARGIN = 40
# The skew of this tree changes most between the estimate and the routed
# wires, so the inputs get a wider margin.
export INPUT_LAUNCH_MARGIN = 10
# Leaves of up to 32 sinks within 40 um gave the most even tree on the
# placed die, on the platform's clock layers. The clock on M6 and M7 alone
# was shorter, but global routing then failed on congestion.
export CTS_CLUSTER_SIZE = 32
export CTS_CLUSTER_DIAMETER = 40
else
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY_LB_ADDON = 0.15

# hooks
export POST_CTS_TCL = $(LAYOUT_DIR)/hold.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/summary.tcl
