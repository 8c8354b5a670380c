# Fafnir-DMA: lint, test, elaboration and formal checks of both shipped configurations, the
# register-map generation check, the FuseSoC core and the documentation.
PYTHON   ?= .venv/bin/python
TEST_JOBS ?= 2
TOPS     := fdm_top fdm_top_min
RTL_F    := rtl/fdm.f
BUILD    := build

.PHONY: all lint lint-regs lint-core lint-verilator lint-slang fusesoc-lint test contain bench elab formal cover doc synth pnr gl mutants clean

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

# FDM_ASAP7_MACROS: the RAM macro tiles synthesis builds; the model gives the macro's ports.
MACRO_MODEL := dv/gl/fakeregfile_128x64.v

# Waivers are in the RTL at the line they cover, each with its reason.
lint-verilator:
	@for top in $(TOPS); do \
	  echo "verilator -Wall $$top"; \
	  verilator --lint-only -Wall rtl/fdm_lint.vlt -f $(RTL_F) --top-module $$top || exit 1; \
	  echo "verilator -Wall $$top, FDM_ASAP7_MACROS"; \
	  verilator --lint-only -Wall +define+FDM_ASAP7_MACROS rtl/fdm_lint.vlt -f $(RTL_F) \
	    $(MACRO_MODEL) --top-module $$top || exit 1; \
	done

lint-slang:
	@for top in $(TOPS); do \
	  echo "slang $$top"; \
	  slang -q -f $(RTL_F) --top $$top || exit 1; \
	  echo "slang $$top, FDM_ASAP7_MACROS"; \
	  slang -q -D FDM_ASAP7_MACROS -f $(RTL_F) $(MACRO_MODEL) --top $$top || exit 1; \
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

# Outside CI: containment over CONTAIN_SEEDS ("a-b" or "a,b,c") per configuration, and
# the limit sweeps of dv/tests/bench_limits.py with the record latency at unaligned
# buffers and behind one long burst; each prints BENCH lines.
CONTAIN_SEEDS ?= 9201-9250
SIM_EXTRA = PATH="$(dir $(abspath $(PYTHON))):$$PATH" $(PYTHON) -m pytest -v -rA \
	  -n $(TEST_JOBS) dv/tests/sim_extra.py

contain:
	CONTAIN_SEEDS=$(CONTAIN_SEEDS) $(SIM_EXTRA) -k contain; rc=$$?; cat $(BUILD)/contain_*.txt; exit $$rc

bench:
	$(SIM_EXTRA) -k bench; rc=$$?; cat $(BUILD)/bench_*.txt; exit $$rc

# Each top level as simulated, then with FDM_ASAP7_MACROS (FDM_MACROS=1) as synthesized.
elab:
	@mkdir -p $(BUILD)
	@for top in $(TOPS); do for macros in "" 1; do \
	  name=$$top$${macros:+_macros}; \
	  echo "yosys elab $$top$${macros:+, FDM_ASAP7_MACROS}"; \
	  FDM_TOP=$$top FDM_MACROS=$$macros yosys -q -l $(BUILD)/elab_$$name.log -c syn/elab.tcl \
	    || { grep -A3 ': error:' $(BUILD)/elab_$$name.log; exit 1; }; \
	  grep -q "Number of cells\|cells" $(BUILD)/elab_$$name.txt || { echo "elab report missing for $$name"; exit 1; }; \
	  echo "  $$name: no latch, loop, undriven or multiply driven net"; \
	done; done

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

# Sphinx over doc/, warnings as errors.
doc:
	$(PYTHON) -m sphinx -W --keep-going -b html -q doc $(BUILD)/doc

# Synthesis and static timing of both configurations for ASAP7 (outside the per-landing CI).
synth:
	$(MAKE) -f syn/synth.mk

# Layout of robot-min through detailed routing and its sign-off report (hours; outside CI).
pnr:
	$(MAKE) -f syn/pnr.mk

# Gate-level smoke test of robot-min's synthesized netlist in Icarus (outside CI). The
# netlist is remade when missing or older than the RTL or the synthesis setup.
GL_NETLIST ?= $(BUILD)/syn/min/orfs/results/asap7/fdm_min/base/1_2_yosys.v
RTL_SRCS   := $(filter-out +incdir%,$(shell cat $(RTL_F))) $(wildcard rtl/*.svh)

$(BUILD)/syn/min/orfs/results/asap7/fdm_min/base/1_2_yosys.v: $(RTL_SRCS) syn/config.mk
	$(MAKE) -f syn/synth.mk netlist-min

gl: $(GL_NETLIST)
	PATH="$(dir $(abspath $(PYTHON))):$$PATH" $(PYTHON) dv/gl/run_gl.py $(GL_NETLIST)

# One-line RTL faults of dv/mutants/mutants.tsv, each run on its own copy of the repository
# in /tmp, two at a time (outside CI); prints the kill ratio.
mutants:
	PATH="$(dir $(abspath $(PYTHON))):$$PATH" $(PYTHON) dv/mutants/fdm_mutants.py run

clean:
	rm -rf $(BUILD)
