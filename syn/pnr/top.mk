# A top with hardened blocks and register-file macros. Set DESIGN_NICKNAME and
# BLOCKS before including this.
include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

# The flow adds a typical library of each block by itself, which an abstract
# made at two corners does not have. The override keeps it out, synthesis and
# the slow corner read the block's slow library, and the fast corner its fast
# one.
BLOCK_RESULTS = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block))
override export ADDITIONAL_LIBS = $(REGFILE_LIB) $(addsuffix _WC.lib,$(BLOCK_RESULTS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(REGFILE_LIB) $(addsuffix _BC.lib,$(BLOCK_RESULTS))
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/$(REGFILE).lef

export PDN_TCL = $(PNR_DIR)/pdn.tcl
