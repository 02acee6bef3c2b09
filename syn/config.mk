# OpenROAD flow settings for the tester build on ASAP7
LNL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = lnl_top_tester
export DESIGN_NICKNAME = lnl_tester

# Layout starts from the make synth netlist, so both time the same gates.
# LNL_STOCK_SYNTH=1 runs the flow's own synthesis on the RTL instead, which
# reads lnl_core with its hierarchy kept.
ifeq ($(LNL_STOCK_SYNTH),1)
export VERILOG_FILES = $(addprefix $(LNL_ROOT)/,$(shell cat $(LNL_ROOT)/rtl/lnl_tester.f))
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
else
export SYNTH_NETLIST_FILES = $(LNL_ROOT)/build/synth/lnl_top_tester.v
endif
export SDC_FILE = $(LNL_ROOT)/syn/lnl.sdc

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
