# In-field build top, with its decode loop as a hardened block
export DESIGN_NAME = lnl_top_infield
export DESIGN_NICKNAME = lnl_infield
export BLOCKS = lnl_decode_loop_infield
include $(dir $(lastword $(MAKEFILE_LIST)))../top.mk

export VERILOG_FILES = $(addprefix $(LNL_ROOT)/,$(shell cat $(LNL_ROOT)/rtl/lnl_infield.f))
export SDC_FILE = $(LNL_ROOT)/syn/lnl_infield.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Pins of the block on the two paths that cross its edge
export LNL_CROSSING = decode_error *error* profile_tables *profile*
