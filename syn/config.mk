# ORFS design config of Fafnir-DMA for ASAP7: FDM_CFG=main (fdm_top) or min (fdm_top_min).
FDM_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
FDM_CFG  ?= main

export PLATFORM         = asap7
ifeq ($(FDM_CFG),min)
export DESIGN_NAME      = fdm_top_min
export DESIGN_NICKNAME  = fdm_min
else
export DESIGN_NAME      = fdm_top
export DESIGN_NICKNAME  = fdm_main
endif

export VERILOG_FILES        = $(addprefix $(FDM_ROOT)/,$(filter-out +incdir%,$(shell cat $(FDM_ROOT)/rtl/fdm.f)))
export VERILOG_INCLUDE_DIRS = $(FDM_ROOT)/rtl
export VERILOG_DEFINES      = -D FDM_ASAP7_MACROS
export SDC_FILE             = $(FDM_ROOT)/syn/fdm.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# Map for the fastest clock, aclk (ps).
export ABC_CLOCK_PERIOD_IN_PS = 2000

# RAMs over 4,096 bits are fakeregfile_128x64 tiles, black boxes from their Liberty view.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
# Adders keep the flow's Kogge-Stone carry map instead of chains of full-adder cells.
export ADDER_MAP_FILE =

# Layout (make pnr, robot-min). 40 % utilisation leaves the router room around the
# eight macros. Hold is repaired with 40 ps to spare: the estimate before routing ran
# about 15 ps short of the routed fast corner at the macros' read-address pins.
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.60
export HOLD_SLACK_MARGIN = 40
