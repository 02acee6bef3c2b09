# Decode loop of the in-field build: bit window, row decoder, decode controller
# and the active decode tables, laid out alone and placed in the top
export DESIGN_NAME = lnl_decode_loop_infield
export DESIGN_NICKNAME = lnl_infield_lnl_decode_loop_infield
include $(dir $(lastword $(MAKEFILE_LIST)))../../block.mk

export VERILOG_FILES = $(addprefix $(LNL_ROOT)/,$(shell cat $(LNL_ROOT)/rtl/lnl_infield.f))
export SDC_FILE = $(LNL_ROOT)/syn/pnr/infield/lnl_decode_loop_infield/lnl_decode_loop_infield.sdc

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# Registers of the bit window, which start and end the decoder loop
export LNL_LOOP_REGS = *u_bit_window*
