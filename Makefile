# Fafnir-DMA: lint, test and elaboration checks of both shipped configurations, the
# register-map generation check, the FuseSoC core and the documentation.
PYTHON   ?= .venv/bin/python
TEST_JOBS ?= 2
TOPS     := fdm_top fdm_top_min
RTL_F    := rtl/fdm.f
BUILD    := build

.PHONY: all lint lint-regs lint-core lint-verilator lint-slang fusesoc-lint test elab doc synth pnr mutants clean

all: lint test elab

# Files regs/gen_regs.py writes from regs/fdm.rdl; each is committed.
GENERATED := include/fdm_regs.h include/fdm_regs_min.h rtl/fdm_regs_pkg.sv dv/fdm_regs.py \
             doc/registers.rst regs/fdm_top.xml regs/fdm_top_min.xml

lint: lint-regs lint-core lint-verilator lint-slang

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

# The core file's RTL fileset lists the files of rtl/fdm.f in the same order.
lint-core:
	@mkdir -p $(BUILD)
	@echo "fafnir_dma.core against $(RTL_F)"
	@sed -n '/^  rtl:/,/^  [a-z_]*:$$/p' fafnir_dma.core | grep -o 'rtl/[a-z0-9_]*\.sv\b' > $(BUILD)/core_files.txt
	@grep -v '^+incdir' $(RTL_F) | diff -u - $(BUILD)/core_files.txt || { echo "fafnir_dma.core and $(RTL_F) differ"; exit 1; }

# The core file parses and its lint targets (both top levels) pass, run by FuseSoC.
fusesoc-lint:
	@mkdir -p $(BUILD)/fusesoc
	@for target in lint lint_min; do \
	  echo "fusesoc run --target $$target"; \
	  (cd $(BUILD)/fusesoc && $(abspath $(dir $(PYTHON)))/fusesoc --cores-root $(CURDIR) \
	    run --target $$target fafnir:dma:fafnir_dma) > $(BUILD)/fusesoc/$$target.log 2>&1 \
	    || { tail -20 $(BUILD)/fusesoc/$$target.log; exit 1; }; \
	done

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

# Sphinx over doc/, warnings as errors.
doc:
	$(PYTHON) -m sphinx -W --keep-going -b html -q doc $(BUILD)/doc

# Synthesis and static timing of both configurations for ASAP7 (outside the per-landing CI).
synth:
	$(MAKE) -f syn/synth.mk

# Layout of robot-min through detailed routing and its sign-off report (hours; outside CI).
pnr:
	$(MAKE) -f syn/pnr.mk

# One-line RTL faults of dv/mutants/mutants.tsv, each run on its own copy of the repository
# in /tmp, two at a time (outside CI); prints the kill ratio.
mutants:
	PATH="$(dir $(abspath $(PYTHON))):$$PATH" $(PYTHON) dv/mutants/fdm_mutants.py run

clean:
	rm -rf $(BUILD)
