"""Builds the unit testbench fdm_pkt_tb (ingress + packet FIFO) with Verilator once per
configuration and runs each unit_*.py cocotb module as one pytest item per (configuration,
module). FDM_CFGS selects configurations."""
import pytest

from test_sim import (BUILD_ARGS, COVERAGE, DV, ROOT, build_model, discover_modules, file_list,
                      known_issue_cases, run_module, skip_unless_selected)

UNIT_TOPS = {"unit_pkt": "fdm_pkt_tb"}  # module -> testbench top
# RTL each unit testbench compiles, taken in rtl/fdm.f order, so it builds apart from the other units
UNIT_RTL = {"fdm_pkt_tb": {"fdm_pkg", "fdm_sync", "fdm_rst_sync", "fdm_hs_sync", "fdm_skid",
                           "fdm_fifo", "fdm_ram_1r1w", "fdm_cdc_fifo", "fdm_ingress_mon", "fdm_ingress",
                           "fdm_pktfifo"}}


MODULES = discover_modules("unit_")
KNOWN_CASES = known_issue_cases("unit_")


def build_dir(cfg, top):
    return ROOT / "build" / (f"cov_unit/{cfg}" if COVERAGE else f"unit_{cfg}") / top


def build(cfg, top):
    sources, includes = file_list()
    return build_model(
        build_dir(cfg, top),
        sources=[src for src in sources if src.stem in UNIT_RTL[top]] + [DV / "tb" / f"{top}.sv"],
        includes=includes,
        hdl_toplevel=top,
        defines={"FDM_CFG_MIN": 1} if cfg == "min" else {},
        build_args=BUILD_ARGS,
        timescale=("1ns", "1ps"),
    )


CASES = [(cfg, mod) for cfg in ("main", "min") for mod in MODULES]


@pytest.mark.parametrize("cfg,module", CASES, ids=[f"{c}-{m}" for c, m in CASES])
def test_unit(cfg, module):
    skip_unless_selected(cfg, module, MODULES)
    top = UNIT_TOPS[module]
    run_module(build(cfg, top), cfg, module, top, build_dir(cfg, top), KNOWN_CASES.get(module))
