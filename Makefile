# Fafnir-DMA: lint, test and elaboration checks of both shipped configurations.
PYTHON   ?= .venv/bin/python
TEST_JOBS ?= 2
TOPS     := fdm_top fdm_top_min
RTL_F    := rtl/fdm.f
BUILD    := build

.PHONY: all lint lint-verilator lint-slang test elab cover synth clean

all: lint test elab

lint: lint-verilator lint-slang

# Waivers are in the RTL at the line they cover, each with its reason.
lint-verilator:
	@for top in $(TOPS); do \
	  echo "verilator -Wall $$top"; \
	  verilator --lint-only -Wall rtl/fdm_lint.vlt -f $(RTL_F) --top-module $$top || exit 1; \
	done

lint-slang:
	@for top in $(TOPS); do \
	  echo "slang $$top"; \
	  slang -q -f $(RTL_F) --top $$top || exit 1; \
	done

# The venv's bin goes first on PATH: Verilator's build scripts call python3, which must
# be the interpreter cocotb was installed for. TEST_JOBS pytest-xdist workers (0: none);
# --maxschedchunk 1 hands out the long simulation items one at a time.
PYTEST = PATH="$(dir $(abspath $(PYTHON))):$$PATH" $(PYTHON) -m pytest -v -rA

test:
	$(PYTEST) -n $(TEST_JOBS) --dist load --maxschedchunk 1 dv/tests

# Coverage (outside the per-landing CI): the unit and top-level suites on coverage builds
# (build/cov_unit, build/cov_<cfg>), one configuration after the other so that only one
# model compiles at a time, merged per configuration, then the report against the
# exclusion list; COV_CFGS selects configurations.
COV_CFGS ?= main min

cover:
	@for cfg in $(COV_CFGS); do \
	  mkdir -p $(BUILD); rm -f $(BUILD)/cov_$$cfg.dat; \
	  find $(BUILD) -path "*/cov_*" -name coverage.dat -path "*$$cfg/*" -delete; \
	  FDM_COVERAGE=1 FDM_CFGS=$$cfg $(PYTEST) -n 0 dv/tests/test_unit.py || exit 1; \
	  FDM_COVERAGE=1 FDM_CFGS=$$cfg $(PYTEST) -n $(TEST_JOBS) --dist load --maxschedchunk 1 \
	    dv/tests/test_sim.py || exit 1; \
	  verilator_coverage --write $(BUILD)/cov_$$cfg.dat \
	    $$(find $(BUILD)/cov_$$cfg $(BUILD)/cov_unit/$$cfg -name coverage.dat | sort) || exit 1; \
	done
	$(PYTHON) dv/cov_report.py dv/cov_exclude.txt \
	  $(foreach cfg,$(COV_CFGS),$(cfg)=$(BUILD)/cov_$(cfg).dat)

elab:
	@mkdir -p $(BUILD)
	@for top in $(TOPS); do \
	  echo "yosys elab $$top"; \
	  FDM_TOP=$$top yosys -q -l $(BUILD)/elab_$$top.log -c syn/elab.tcl || exit 1; \
	  grep -q "Number of cells\|cells" $(BUILD)/elab_$$top.txt || { echo "elab report missing for $$top"; exit 1; }; \
	  echo "  $$top: no latch, loop, undriven or multiply driven net"; \
	done

# Synthesis and static timing of robot-main for ASAP7 (outside the per-landing CI).
synth:
	$(MAKE) -f syn/synth.mk

clean:
	rm -rf $(BUILD)
