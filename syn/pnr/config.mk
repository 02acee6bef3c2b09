# Layout of one unit with the stock flow, LNL_RUN naming its row in runs.mk
PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
LNL_ROOT := $(abspath $(PNR_DIR)/../..)
include $(PNR_DIR)/runs.mk

ifeq ($(filter $(LNL_RUN),$(LNL_RUNS)),)
$(error LNL_RUN must name one of $(LNL_RUNS))
endif
run = $($(LNL_RUN)_$(1))

export PLATFORM = asap7
export DESIGN_NAME = $(call run,MODULE)
export DESIGN_NICKNAME = $(LNL_RUN)
export VERILOG_FILES = $(addprefix $(LNL_ROOT)/,$(shell cat $(LNL_ROOT)/rtl/lnl_$(call run,LIST).f))
export VERILOG_TOP_PARAMS = $(call run,PARAMS)
export SDC_FILE = $(PNR_DIR)/unit.sdc

# Flow synthesis from the RTL. The slang frontend defines SYNTHESIS, so each
# clock gate becomes the library's ICG cell. A unit's interface ports become
# flat ports named after the port and the signal (cfg.addr).
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Setup and hold are repaired and signed off at both corners. The register
# file has one liberty view, which serves at both.
REGFILE = fakeregfile_64x64
export CORNER = WC
export CORNERS = WC BC
ifeq ($(call run,MACROS),1)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/$(REGFILE).lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/$(REGFILE).lib
endif
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
ifneq ($(call run,AREA),)
export DIE_AREA = $(call run,AREA)
export CORE_AREA = $(shell echo $(call run,AREA) | awk '{ print $$1 + 2, $$2 + 2, $$3 - 2, $$4 - 2 }')
else
export CORE_UTILIZATION = $(call run,UTIL)
export CORE_MARGIN = 2
endif
export PLACE_DENSITY = $(or $(call run,DENSITY),0.60)
ifneq ($(call run,PAD),)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(call run,PAD)
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = $(call run,PAD)
endif

# The project's grid, which also reaches the register files' M4 pins
export PDN_TCL = $(PNR_DIR)/pdn.tcl

# Hold is repaired 20 ps past zero after clock-tree synthesis and global
# routing, because detailed routing moves it by a few picoseconds (-5.9 ps at
# a register-file input without the margin). Sign-off still reads the slack
# against zero.
export HOLD_SLACK_MARGIN = 20

# Run table entries for the SDC and the reports. The flow drops its own
# variables outside their steps, so the reports read the parameters from
# LNL_PARAMS.
export LNL_PARAMS = $(call run,PARAMS)
export LNL_PORTS = $(call run,PORTS)
export LNL_HOLD = $(call run,HOLD)
export LNL_FEEDS = $(call run,FEEDS)
export LNL_CONSTANTS = $(call run,CONSTANTS)
export LNL_TIED = $(call run,TIED)
export LNL_LOOP_REGS = $(call run,LOOP)
export LNL_BUFFER_PERCENT = $(call run,BUFFERS)

# Reset exceptions before placement, the grid check, the hold buffer limit
# and our timing reports
export PRE_FLOORPLAN_TCL = $(PNR_DIR)/reset_untimed.tcl
export POST_PDN_TCL = $(PNR_DIR)/grid_check.tcl
export PRE_CTS_TCL = $(PNR_DIR)/reset_timed.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_DIR)/buffer_limit.tcl
export POST_CTS_TCL = $(PNR_DIR)/report_cts.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/report_final.tcl
export LNL_PNR_DIR = $(PNR_DIR)
