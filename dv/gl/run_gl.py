"""make gl: the synthesized robot-min netlist in Icarus (zero delay, from X) under the cocotb
test dv/tests/gl_smoke.py. Argument: the netlist; exits non-zero on a missing file or a
failed test."""
import os
import sys
import time
from pathlib import Path

from cocotb_tools.runner import Icarus, get_results

ROOT = Path(__file__).resolve().parents[2]
DV = ROOT / "dv"
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELL_DIR = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
CELL_GROUPS = ("AO", "INVBUF", "OA", "SEQ", "SIMPLE")   # the RVT libraries synthesis maps to
BUILD = ROOT / "build" / "gl"


def cell_models():
    files = []
    for group in CELL_GROUPS:
        found = sorted(CELL_DIR.glob(f"asap7sc7p5t_{group}_RVT_*.v"))
        if len(found) != 1:
            sys.exit(f"gl: expected one {group} RVT cell model in {CELL_DIR}, found {len(found)}")
        files.append(found[0])
    return files + [CELL_DIR / "empty.v"]


def main():
    netlist = Path(sys.argv[1]).resolve()
    sources = [DV / "gl" / "fdm_gl_tb.sv", netlist, DV / "gl" / "fakeregfile_128x64.v"]
    sources += cell_models()
    missing = [str(f) for f in sources if not f.is_file()]
    if missing:
        sys.exit(f"gl: missing {', '.join(missing)}")

    for path in (str(DV), str(DV / "tests")):
        sys.path.insert(0, path)   # the runner hands sys.path to the simulator's Python
    runner = Icarus()
    start = time.monotonic()
    runner.build(
        sources=sources,
        includes=[ROOT / "rtl"],
        hdl_toplevel="fdm_gl_tb",
        build_args=["-gno-specify"],   # zero-delay functional run; no timing checks
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
        always=True,   # the netlist given may be older than the last build
    )
    built = time.monotonic()
    results = runner.test(
        test_module="gl_smoke",
        hdl_toplevel="fdm_gl_tb",
        hdl_toplevel_lang="verilog",
        build_dir=BUILD,
        test_dir=BUILD / "gl_smoke",
        extra_env={"FDM_CFG": "min"},
        timescale=("1ns", "1ps"),
    )
    done = time.monotonic()
    tests, failed = get_results(results)
    print(f"gl: {netlist.relative_to(ROOT) if netlist.is_relative_to(ROOT) else netlist}: "
          f"{tests - failed} of {tests} passed; Icarus build {built - start:.0f} s, "
          f"simulation {done - built:.0f} s")
    if tests != 1 or failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
