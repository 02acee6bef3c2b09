# A hardened block: its own grid from the platform, which leaves the grid's
# pins on M5 for the top to reach
include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
