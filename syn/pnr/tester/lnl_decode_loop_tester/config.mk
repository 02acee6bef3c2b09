# Decode loop of the tester build: bit window, row decoder, decode controller
# and the active decode tables, laid out alone and placed in the top
export DESIGN_NAME = lnl_decode_loop_tester
export DESIGN_NICKNAME = lnl_tester_lnl_decode_loop_tester
include $(dir $(lastword $(MAKEFILE_LIST)))../../block.mk

export VERILOG_FILES = $(addprefix $(LNL_ROOT)/,$(shell cat $(LNL_ROOT)/rtl/lnl_tester.f))
export SDC_FILE = $(LNL_ROOT)/syn/pnr/tester/lnl_decode_loop_tester/lnl_decode_loop_tester.sdc

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# Registers of the bit window, which start and end the decoder loop
export LNL_LOOP_REGS = *u_bit_window*
