# make pnr: stock ORFS flow of robot-min (fdm_top_min) for ASAP7 through detailed routing
# and the final report, then syn/pnr_report.tcl reads the routed design at both corners.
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

.PHONY: all flow report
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
