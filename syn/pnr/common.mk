# Layout settings shared by every block and top of both builds
PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
LNL_ROOT := $(abspath $(PNR_DIR)/../..)

export PLATFORM = asap7

# Flow synthesis from the RTL. The slang frontend defines SYNTHESIS, so each
# clock gate becomes the library's ICG cell.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export NUM_CORES := $(shell nproc)

# Slow corner for setup, fast corner for hold. The register file has one
# liberty view, which serves at both corners.
REGFILE = fakeregfile_64x64
REGFILE_LIB = $(PLATFORM_DIR)/lib/NLDM/$(REGFILE).lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Reset exceptions before placement, the grid check, and our timing reports
export PRE_FLOORPLAN_TCL = $(PNR_DIR)/reset_untimed.tcl
export POST_PDN_TCL = $(PNR_DIR)/grid_check.tcl
export PRE_CTS_TCL = $(PNR_DIR)/reset_timed.tcl
export POST_CTS_TCL = $(PNR_DIR)/report_cts.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/report_final.tcl
export LNL_PNR_DIR = $(PNR_DIR)
