# Fafnir-DMA: lint, test and elaboration checks of both shipped configurations.
PYTHON   ?= .venv/bin/python
TEST_JOBS ?= 2
TOPS     := fdm_top fdm_top_min
RTL_F    := rtl/fdm.f
BUILD    := build

.PHONY: all lint lint-verilator lint-slang test contain bench elab synth clean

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
test:
	PATH="$(dir $(abspath $(PYTHON))):$$PATH" $(PYTHON) -m pytest -v -rA \
	  -n $(TEST_JOBS) --dist load --maxschedchunk 1 dv/tests

# Outside CI: containment over CONTAIN_SEEDS ("a-b" or "a,b,c") per configuration, and
# the limit sweeps of dv/tests/bench_limits.py; each prints BENCH lines.
CONTAIN_SEEDS ?= 9201-9250
SIM_EXTRA = PATH="$(dir $(abspath $(PYTHON))):$$PATH" $(PYTHON) -m pytest -v -rA \
	  -n $(TEST_JOBS) dv/tests/sim_extra.py

contain:
	CONTAIN_SEEDS=$(CONTAIN_SEEDS) $(SIM_EXTRA) -k contain; rc=$$?; cat $(BUILD)/contain_*.txt; exit $$rc

bench:
	$(SIM_EXTRA) -k bench; rc=$$?; cat $(BUILD)/bench_*.txt; exit $$rc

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
