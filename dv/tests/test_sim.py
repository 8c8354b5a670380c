"""Builds fdm_tb with Verilator once per configuration and runs each top-level cocotb module
as one pytest item per (configuration, module). FDM_CFGS selects configurations."""
import os
import re
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
DV = ROOT / "dv"
TESTS = DV / "tests"
SIM_SEED = 7  # Verilator's random initial state

def discover_modules(prefix="top_"):
    """Every dv/tests/<prefix>*.py module; a line `FDM_CONFIGS = ("min",)` limits its
    configurations."""
    modules = {}
    for path in sorted(TESTS.glob(f"{prefix}*.py")):
        match = re.search(r"^FDM_CONFIGS\s*=\s*\(([^)]*)\)", path.read_text(), re.M)
        configs = tuple(re.findall(r"[\"'](\w+)[\"']", match.group(1))) if match else ("main", "min")
        modules[path.stem] = configs
    return modules


MODULES = discover_modules()

BUILD_ARGS = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
              "--x-assign", "unique", "--x-initial", "unique"]

_built = {}


def cfgs():
    return os.environ.get("FDM_CFGS", "main min").split()


def file_list():
    """Sources and include folders from rtl/fdm.f (paths relative to the repository)."""
    sources, includes = [], []
    for line in (ROOT / "rtl" / "fdm.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("+incdir+"):
            includes += [ROOT / p for p in line[len("+incdir+"):].split("+") if p]
        else:
            sources.append(ROOT / line)
    return sources, includes


def build(cfg):
    if cfg not in _built:
        _built[cfg] = None
        sources, includes = file_list()
        runner = get_runner("verilator")
        runner.build(
            sources=sources + [DV / "tb" / "fdm_tb.sv"],
            includes=includes,
            hdl_toplevel="fdm_tb",
            defines={"FDM_CFG_MIN": 1} if cfg == "min" else {},
            build_args=BUILD_ARGS,
            build_dir=ROOT / "build" / f"sim_{cfg}",
            timescale=("1ns", "1ps"),
        )
        _built[cfg] = runner
    assert _built[cfg] is not None, f"build of {cfg} failed earlier in this session"
    return _built[cfg]


CASES = [(cfg, mod) for cfg in ("main", "min") for mod in MODULES]


def skip_unless_selected(cfg, module, modules):
    if cfg not in cfgs():
        pytest.skip(f"configuration {cfg} not selected by FDM_CFGS")
    if cfg not in modules[module]:
        pytest.skip(f"{module} applies to robot-{'/'.join(modules[module])} only")


def run_module(runner, cfg, module, top, build_dir):
    """Run one cocotb module on a built testbench; a failing cocotb test fails the item."""
    for path in (str(DV), str(TESTS)):
        if path not in sys.path:
            sys.path.insert(0, path)
    runner.test(
        test_module=module,
        hdl_toplevel=top,
        test_dir=build_dir / module,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SIM_SEED}"],
        extra_env={"FDM_CFG": cfg},
        timescale=("1ns", "1ps"),
    )


@pytest.mark.parametrize("cfg,module", CASES, ids=[f"{c}-{m}" for c, m in CASES])
def test_top(cfg, module):
    skip_unless_selected(cfg, module, MODULES)
    run_module(build(cfg), cfg, module, "fdm_tb", ROOT / "build" / f"sim_{cfg}")
