LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(LAYOUT_DIR)/../..)

# The unit and its synthesized netlist come from the command line.
export PLATFORM = asap7
export DESIGN_NAME ?= om_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PROJECT_DIR)/syn/om_top.sdc

# PDK macros behind the RAM wrappers
LAYOUT_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 fakeram7_64x256 \
	fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# The reset tree is buffered after placement, so recovery and removal are
# timed from clock tree synthesis on.
export PRE_CTS_TCL = $(LAYOUT_DIR)/time_resets.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_figures.tcl

# settings of one unit alone
-include $(LAYOUT_DIR)/$(DESIGN_NAME).mk
