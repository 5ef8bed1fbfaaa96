# layout of one unit at 8 lanes on the stock asap7 platform (DESIGN_NAME)
export PLATFORM = asap7
export DESIGN_NAME ?= nc_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

NC_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
NC_REPO := $(abspath $(NC_SYN_DIR)/..)

export VERILOG_FILES = $(sort $(wildcard $(NC_REPO)/rtl/*.sv))

# the equalizer's units come from its own file list, in its order
ifneq ($(filter nc_eq_%,$(DESIGN_NAME)),)
export VERILOG_FILES = $(addprefix $(NC_REPO)/,$(filter %.sv,$(shell cat $(NC_REPO)/rtl/nc_eq_top.f)))
endif
ifneq ($(filter nc_cd_%,$(DESIGN_NAME)),)
export VERILOG_FILES = $(addprefix $(NC_REPO)/,$(filter %.sv,$(shell cat $(NC_REPO)/rtl/nc_cd_top.f)))
endif
export VERILOG_DEFINES = -D NC_LANES=8 -D NC_ASAP7_MACROS
export SDC_FILE = $(NC_REPO)/syn/nc_top.sdc

# Border figure of each block, the earliest time at which a signal between
# two of its units may change (syn/nc_top.sdc). Outputs that leave earlier at
# BC take hold buffers, and so do inputs whose registers are clocked later at
# WC. Neath-CPR's figure lies below the earliest outputs of its fastest units.
# The equalizer's trees are deeper and further apart, and its figure lies
# after the tree of its register unit so that fewer hold buffers go into the
# inputs of the filter, gradient, tap and error units.
export NC_BORDER_CLOCK = 70
ifneq ($(filter nc_eq_%,$(DESIGN_NAME)),)
export NC_BORDER_CLOCK = 250
endif

# symbol fifo macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# The reset is cut from timing in the SDC until it can be buffered, and is
# timed from the first step after global placement on.
export PRE_RESIZE_TCL = $(NC_REPO)/syn/time_reset.tcl
export PRE_DETAIL_PLACE_TCL = $(NC_REPO)/syn/time_reset.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(NC_REPO)/syn/time_reset.tcl
export PRE_CTS_TCL = $(NC_REPO)/syn/time_reset.tcl

# slack of each corner and unrouted nets, for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(NC_REPO)/syn/finish_report.tcl

# die, pins and density of each unit
include $(NC_SYN_DIR)/units/$(DESIGN_NAME).mk
