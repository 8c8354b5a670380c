# make synth: stock ORFS synthesis of robot-main for ASAP7, then OpenSTA at the slow corner.
SHELL     := /bin/bash
FLOW_HOME ?= /opt/orfs/flow
# ABC can hang under a long TMPDIR.
export TMPDIR := /tmp
BUILD     := $(CURDIR)/build/syn
WORK      := $(BUILD)/orfs
RESULTS   := $(WORK)/results/asap7/fdm_main/base
REPORTS   := $(WORK)/reports/asap7/fdm_main/base
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7

# Slow corner (SS, 0.63 V, 100 C) cell libraries, as ORFS's asap7 WC corner lists them.
WC_LIBS := $(addprefix $(PLATFORM_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS := $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

ORFS := $(MAKE) -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(WORK) NUM_CORES=2

SELF := $(firstword $(MAKEFILE_LIST))

.PHONY: all netlist sta
all:
	$(MAKE) -f $(SELF) netlist
	$(MAKE) -f $(SELF) sta

# Always rerun: the RTL may change under an unchanged file list.
netlist:
	rm -rf $(WORK)
	mkdir -p $(BUILD)
	cd $(BUILD) && $(ORFS) synth

# Timing of the last netlist; also runs alone.
sta:
	test -s $(RESULTS)/1_2_yosys.v
	cd $(BUILD) && NETLIST=$(RESULTS)/1_2_yosys.v SDC=$(CURDIR)/syn/fdm.sdc \
	  LIBS="$(WC_LIBS) $(MACRO_LIBS)" STAT=$(REPORTS)/synth_stat.txt \
	  REPORT=$(BUILD)/timing_main.txt \
	  sta -no_init -no_splash -threads 2 -exit $(CURDIR)/syn/sta.tcl 2>&1 | tee $(BUILD)/sta_main.log; \
	  test $${PIPESTATUS[0]} -eq 0
