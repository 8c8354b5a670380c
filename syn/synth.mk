# make synth: stock ORFS synthesis of both configurations for ASAP7, then OpenSTA at the
# slow corner (FDM_CFGS selects them).
SHELL     := /bin/bash
FLOW_HOME ?= /opt/orfs/flow
FDM_CFGS  ?= main min
# ABC can hang under a long TMPDIR.
export TMPDIR := /tmp
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7

# Slow corner (SS, 0.63 V, 100 C) cell libraries, as ORFS's asap7 WC corner lists them.
WC_LIBS := $(addprefix $(PLATFORM_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS := $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

top_main := fdm_top
top_min  := fdm_top_min

SELF := $(firstword $(MAKEFILE_LIST))

.PHONY: all FORCE
all:
	@for cfg in $(FDM_CFGS); do \
	  $(MAKE) -f $(SELF) netlist-$$cfg && $(MAKE) -f $(SELF) sta-$$cfg || exit 1; \
	done

# Always rerun: the RTL may change under an unchanged file list.
netlist-%: FORCE
	rm -rf $(CURDIR)/build/syn/$*
	mkdir -p $(CURDIR)/build/syn/$*
	cd $(CURDIR)/build/syn/$* && $(MAKE) -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk FDM_CFG=$* WORK_HOME=$(CURDIR)/build/syn/$*/orfs \
	  NUM_CORES=2 synth

# Timing of the last netlist; also runs alone.
sta-%: FORCE
	test -s build/syn/$*/orfs/results/asap7/fdm_$*/base/1_2_yosys.v
	cd build/syn/$* && NETLIST=orfs/results/asap7/fdm_$*/base/1_2_yosys.v \
	  SDC=$(CURDIR)/syn/fdm.sdc LIBS="$(WC_LIBS) $(MACRO_LIBS)" FDM_CFG=$* FDM_TOP=$(top_$*) \
	  STAT=orfs/reports/asap7/fdm_$*/base/synth_stat.txt REPORT=timing_$*.txt \
	  sta -no_init -no_splash -threads 2 -exit $(CURDIR)/syn/sta.tcl 2>&1 | tee sta_$*.log; \
	  test $${PIPESTATUS[0]} -eq 0

FORCE:
