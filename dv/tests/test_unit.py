"""Builds the unit testbench fdm_pkt_tb (ingress + packet FIFO) with Verilator once per
configuration and runs each unit_*.py cocotb module as one pytest item per (configuration,
module). FDM_CFGS selects configurations."""
import re
import sys

import pytest
from cocotb_tools.runner import get_runner

from test_sim import BUILD_ARGS, DV, ROOT, SIM_SEED, TESTS, cfgs, file_list

UNIT_TOPS = {"unit_pkt": "fdm_pkt_tb"}  # module -> testbench top
# RTL each unit testbench compiles, taken in rtl/fdm.f order, so it builds apart from the other units
UNIT_RTL = {"fdm_pkt_tb": {"fdm_pkg", "fdm_sync", "fdm_rst_sync", "fdm_hs_sync", "fdm_skid",
                           "fdm_fifo", "fdm_ram_1r1w", "fdm_cdc_fifo", "fdm_ingress", "fdm_pktfifo"}}


def discover_modules():
    """Every dv/tests/unit_*.py module; a line `FDM_CONFIGS = ("min",)` limits its configurations."""
    modules = {}
    for path in sorted(TESTS.glob("unit_*.py")):
        match = re.search(r"^FDM_CONFIGS\s*=\s*\(([^)]*)\)", path.read_text(), re.M)
        configs = tuple(re.findall(r"[\"'](\w+)[\"']", match.group(1))) if match else ("main", "min")
        modules[path.stem] = configs
    return modules


MODULES = discover_modules()
_built = {}


def build(cfg, top):
    key = (cfg, top)
    if key not in _built:
        _built[key] = None
        sources, includes = file_list()
        sources = [src for src in sources if src.stem in UNIT_RTL[top]]
        runner = get_runner("verilator")
        runner.build(
            sources=sources + [DV / "tb" / f"{top}.sv"],
            includes=includes,
            hdl_toplevel=top,
            defines={"FDM_CFG_MIN": 1} if cfg == "min" else {},
            build_args=BUILD_ARGS,
            build_dir=ROOT / "build" / f"unit_{cfg}",
            timescale=("1ns", "1ps"),
        )
        _built[key] = runner
    assert _built[key] is not None, f"build of {top} for {cfg} failed earlier in this session"
    return _built[key]


CASES = [(cfg, mod) for cfg in ("main", "min") for mod in MODULES]


@pytest.mark.parametrize("cfg,module", CASES, ids=[f"{c}-{m}" for c, m in CASES])
def test_unit(cfg, module):
    if cfg not in cfgs():
        pytest.skip(f"configuration {cfg} not selected by FDM_CFGS")
    if cfg not in MODULES[module]:
        pytest.skip(f"{module} applies to robot-{'/'.join(MODULES[module])} only")
    top = UNIT_TOPS[module]
    runner = build(cfg, top)
    for path in (str(DV), str(TESTS)):
        if path not in sys.path:
            sys.path.insert(0, path)
    runner.test(
        test_module=module,
        hdl_toplevel=top,
        test_dir=ROOT / "build" / f"unit_{cfg}" / module,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SIM_SEED}"],
        extra_env={"FDM_CFG": cfg},
        timescale=("1ns", "1ps"),
    )
