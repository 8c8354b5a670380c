# make pnr: stock ORFS flow of robot-min (fdm_top_min) for ASAP7 through detailed routing
# and the final report, then syn/pnr_report.tcl reads the routed design at both corners.
# place-main: robot-main through placement only, timed from placement parasitics.
SHELL     := /bin/bash
FLOW_HOME ?= /opt/orfs/flow
export TMPDIR := /tmp
PNR_CORES ?= 4
BUILD     := $(CURDIR)/build/pnr
WORK      := $(BUILD)/orfs
RESULTS   := $(WORK)/results/asap7/fdm_min/base
REPORTS   := $(WORK)/reports/asap7/fdm_min/base
LOGS      := $(WORK)/logs/asap7/fdm_min/base

ORFS := $(MAKE) -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) FDM_CFG=min \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(WORK) NUM_CORES=$(PNR_CORES)

SELF := $(firstword $(MAKEFILE_LIST))

.PHONY: all flow report place-main
all:
	$(MAKE) -f $(SELF) flow
	$(MAKE) -f $(SELF) report

flow:
	rm -rf $(WORK)
	mkdir -p $(BUILD)
	cd $(BUILD) && $(ORFS) finish

report:
	cd $(BUILD) && RESULTS=$(RESULTS) REPORTS=$(REPORTS) LOGS=$(LOGS) FDM_ROOT=$(CURDIR) \
	  REPORT=$(BUILD)/pnr_min.txt \
	  $(MAKE) -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) FDM_CFG=min \
	    DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(WORK) \
	    RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl run 2>&1 | tee $(BUILD)/pnr_report.log; \
	  test $${PIPESTATUS[0]} -eq 0

# robot-main is not routed: a routed design of its size needs more memory than these
# machines have. Floorplan, macro and global placement, resizing and detailed placement.
MAIN_BUILD := $(CURDIR)/build/pnr_main
MAIN_WORK  := $(MAIN_BUILD)/orfs
MAIN_ORFS  := $(MAKE) -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) FDM_CFG=main \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(MAIN_WORK) NUM_CORES=$(PNR_CORES)

place-main:
	rm -rf $(MAIN_WORK)
	mkdir -p $(MAIN_BUILD)
	cd $(MAIN_BUILD) && $(MAIN_ORFS) place
	cd $(MAIN_BUILD) && PNR_STAGE=3_place REPORT=$(MAIN_BUILD)/place_main.txt \
	  $(MAIN_ORFS) RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl run 2>&1 | tee $(MAIN_BUILD)/place_report.log; \
	  test $${PIPESTATUS[0]} -eq 0
