LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SDC_FILE = $(LAYOUT_DIR)/../smn_npu_top.sdc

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
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.15

# hooks
export POST_CTS_TCL = $(LAYOUT_DIR)/hold.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/summary.tcl
