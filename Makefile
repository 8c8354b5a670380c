# Fafnir-DMA: lint, test, elaboration and formal checks of both shipped configurations.
PYTHON   ?= .venv/bin/python
TEST_JOBS ?= 2
TOPS     := fdm_top fdm_top_min
RTL_F    := rtl/fdm.f
BUILD    := build

.PHONY: all lint lint-verilator lint-slang test elab formal synth clean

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

elab:
	@mkdir -p $(BUILD)
	@for top in $(TOPS); do \
	  echo "yosys elab $$top"; \
	  FDM_TOP=$$top yosys -q -l $(BUILD)/elab_$$top.log -c syn/elab.tcl || exit 1; \
	  grep -q "Number of cells\|cells" $(BUILD)/elab_$$top.txt || { echo "elab report missing for $$top"; exit 1; }; \
	  echo "  $$top: no latch, loop, undriven or multiply driven net"; \
	done

# SymbiYosys proofs, one .sby per block; every task must end in PASS (FORMAL_SBY picks files,
# FORMAL_JOBS caps the tasks sby runs at once).
FORMAL_SBY  ?= $(wildcard dv/formal/*.sby)
FORMAL_JOBS ?= 2

formal:
	@mkdir -p $(BUILD)/formal
	@fail=0; for sby in $(FORMAL_SBY); do \
	  name=$$(basename $$sby .sby); \
	  tasks=$$(sby --dumptasks $$sby); start=$$(date +%s); \
	  (cd dv/formal && sby -f -j $(FORMAL_JOBS) --prefix ../../$(BUILD)/formal/$$name $$name.sby) \
	    > $(BUILD)/formal/$$name.log 2>&1; \
	  echo "sby $$name: $$(( $$(date +%s) - start )) s"; \
	  for task in $${tasks:-none}; do \
	    dir=$(BUILD)/formal/$$name$${tasks:+_$$task}; \
	    status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	    echo "  $$name $${tasks:+$$task }$${status:-NOT RUN}"; \
	    [ "$$status" = PASS ] || fail=1; \
	  done; \
	done; exit $$fail

# Synthesis and static timing of robot-main for ASAP7 (outside the per-landing CI).
synth:
	$(MAKE) -f syn/synth.mk

clean:
	rm -rf $(BUILD)
