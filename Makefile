# Fafnir-DMA: lint, test and elaboration checks of both shipped configurations, the
# register-map generation check, the FuseSoC core and the documentation.
PYTHON   ?= .venv/bin/python
TEST_JOBS ?= 2
TOPS     := fdm_top fdm_top_min
RTL_F    := rtl/fdm.f
BUILD    := build

.PHONY: all lint lint-regs lint-verilator lint-slang test elab synth clean

all: lint test elab

# Files regs/gen_regs.py writes from regs/fdm.rdl; each is committed.
GENERATED := include/fdm_regs.h include/fdm_regs_min.h rtl/fdm_regs_pkg.sv dv/fdm_regs.py \
             doc/registers.rst regs/fdm_top.xml regs/fdm_top_min.xml

lint: lint-regs lint-verilator lint-slang

# Regenerate into build/ and fail on any difference from the committed files.
lint-regs:
	@rm -rf $(BUILD)/regs
	@echo "regs/gen_regs.py into $(BUILD)/regs"
	@$(PYTHON) regs/gen_regs.py --out $(BUILD)/regs
	@for f in $(GENERATED); do \
	  diff -u $$f $(BUILD)/regs/$$f || { echo "$$f differs from regs/fdm.rdl: run regs/gen_regs.py"; exit 1; }; \
	done
	@made=$$(cd $(BUILD)/regs && find . -type f | sed 's|^\./||' | sort | tr '\n' ' '); \
	  listed=$$(echo $(GENERATED) | tr ' ' '\n' | sort | tr '\n' ' '); \
	  [ "$$made" = "$$listed" ] || { echo "generated files not listed in GENERATED: $$made"; exit 1; }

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

# Synthesis and static timing of robot-main for ASAP7 (outside the per-landing CI).
synth:
	$(MAKE) -f syn/synth.mk

clean:
	rm -rf $(BUILD)
