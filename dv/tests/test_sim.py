"""Builds fdm_tb with Verilator once per configuration and runs each top-level cocotb module
as one pytest item per (configuration, module). FDM_CFGS selects configurations; main_macros
is robot-main with its RAMs tiled from the macro model, for the modules that name it."""
import ast
import fcntl
import os
import re
import sys
import uuid
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest
from cocotb_tools.runner import Verilator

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


def known_issues(prefix="top_"):
    """Modules with a line `FDM_KNOWN_ISSUE = "why"`: failing tests kept in the suite and
    listed in the README; they are reported as XFAIL (or XPASS) and do not fail the run."""
    issues = {}
    for path in sorted(TESTS.glob(f"{prefix}*.py")):
        match = re.search(r"^FDM_KNOWN_ISSUE\s*=\s*[\"'](.+)[\"']", path.read_text(), re.M)
        if match:
            issues[path.stem] = match.group(1)
    return issues


KNOWN_ISSUES = known_issues()


def known_issue_cases(prefix="top_"):
    """Modules with `FDM_KNOWN_ISSUE_CASES = {"case": "why", "main:case": "why", ...}`:
    failing cases kept in the suite and listed in the README (a "cfg:" key limits one to a
    configuration). The module's item reports XFAIL when only those fail and fails when
    any other case does."""
    cases = {}
    for path in sorted(TESTS.glob(f"{prefix}*.py")):
        for node in ast.parse(path.read_text()).body:
            if isinstance(node, ast.Assign) and \
                    any(getattr(t, "id", None) == "FDM_KNOWN_ISSUE_CASES" for t in node.targets):
                cases[path.stem] = ast.literal_eval(node.value)
    return cases


KNOWN_CASES = known_issue_cases()

BUILD_ARGS = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
              "--x-assign", "unique", "--x-initial", "unique"]

# FDM_COVERAGE=1 (make cover): the same tests on coverage builds in build/cov_*; each
# module's run leaves coverage.dat in its test folder for verilator_coverage to merge.
COVERAGE = os.environ.get("FDM_COVERAGE") == "1"
if COVERAGE:
    BUILD_ARGS = BUILD_ARGS + ["--coverage-line", "--coverage-toggle", "--coverage-expr",
                               "--coverage-user"]

OPT_FAST = "-O1"  # model code: Verilator's -Os compiles it 3x slower and runs it slower
BUILD_JOBS = len(os.sched_getaffinity(0))  # make -j; cocotb's own count ignores taskset
RUN_ID = os.environ.get("PYTEST_XDIST_TESTRUNUID") or uuid.uuid4().hex  # one per pytest run

_built = {}


class TbVerilator(Verilator):
    """cocotb's Verilator runner with VPI access to the testbench top's own signals only. The
    tests reach nothing deeper, and cocotb's --public-flat-rw on every signal keeps Verilator
    from optimizing the model (it ran 1.6x slower)."""

    def _build_command(self):
        verilate, make = super()._build_command()
        public = Path(self.build_dir) / "tb_public.vlt"
        text = f'`verilator_config\npublic_flat_rw -module "{self.hdl_toplevel}" -var "*"\n'
        if not public.is_file() or public.read_text() != text:
            public.write_text(text)  # unchanged file keeps Verilator's up-to-date check
        verilate[verilate.index("--public-flat-rw")] = str(public)
        make[make.index("-j") + 1] = str(BUILD_JOBS)
        make.append(f"OPT_FAST={OPT_FAST}")
        return [verilate, make]


def build_model(build_dir, **build_args):
    """Build a testbench into build_dir once per pytest run. pytest-xdist workers lock the
    folder, and one that finds it built in this run takes the model as it is."""
    if build_dir not in _built:
        _built[build_dir] = None
        runner = TbVerilator()
        build_dir.mkdir(parents=True, exist_ok=True)
        stamp = build_dir / "built_in_run"
        with open(build_dir / "build.lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            if not stamp.is_file() or stamp.read_text() != RUN_ID:
                stamp.unlink(missing_ok=True)
                runner.build(build_dir=build_dir, **build_args)
                stamp.write_text(RUN_ID)
        _built[build_dir] = runner
    folder = build_dir.relative_to(ROOT)
    assert _built[build_dir] is not None, f"build in {folder} failed earlier in this run"
    return _built[build_dir]


def cfgs():
    return os.environ.get("FDM_CFGS", "main min main_macros").split()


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


def top_build_dir(cfg):
    return ROOT / "build" / (f"cov_{cfg}" if COVERAGE else f"sim_{cfg}")


# Build -> (configuration the tests see as FDM_CFG, defines, sources beside rtl/fdm.f).
# main_macros tiles robot-main's RAMs over 4,096 bits from fakeregfile_128x64 as synthesis
# does, on the macro's simulation model; the wrapper's simulation checks stay on.
BUILDS = {
    "main": ("main", {}, []),
    "min": ("min", {"FDM_CFG_MIN": 1}, []),
    "main_macros": ("main", {"FDM_ASAP7_MACROS": 1}, [DV / "gl" / "fakeregfile_128x64.v"]),
}


def build(cfg):
    _, defines, extra = BUILDS[cfg]
    sources, includes = file_list()
    return build_model(
        top_build_dir(cfg),
        sources=sources + extra + [DV / "tb" / "fdm_tb.sv", DV / "tb" / "fdm_tb_backdoor.vlt"],
        includes=includes,
        hdl_toplevel="fdm_tb",
        defines=defines,
        build_args=BUILD_ARGS,
        timescale=("1ns", "1ps"),
    )


# Every module on main and min (skipped where it does not apply); on main_macros only the
# modules that name it.
CASES = [(cfg, mod) for cfg in ("main", "min") for mod in MODULES] + \
    [("main_macros", mod) for mod in MODULES if "main_macros" in MODULES[mod]]


def skip_unless_selected(cfg, module, modules):
    if cfg not in cfgs():
        pytest.skip(f"configuration {cfg} not selected by FDM_CFGS")
    if cfg not in modules[module]:
        pytest.skip(f"{module} applies to robot-{'/'.join(modules[module])} only")


def run_module(runner, cfg, module, top, build_dir, known=None, env=None, test_dir=None):
    """Run one cocotb module on a built testbench; a failing cocotb test fails the item,
    unless every failing one is a known-issue case of this configuration (XFAIL).
    env: more variables for the simulation; test_dir: its folder (default per module)."""
    for path in (str(DV), str(TESTS)):
        if path not in sys.path:
            sys.path.insert(0, path)
    test_dir = test_dir or build_dir / module
    if not known:
        run_cocotb(runner, cfg, module, top, build_dir, env, test_dir)
        return
    known = {key.split(":")[-1]: why for key, why in known.items()
             if ":" not in key or key.split(":")[0] == cfg}
    results = test_dir / "results.xml"
    try:
        run_cocotb(runner, cfg, module, top, build_dir, env, test_dir)
    except SystemExit:
        pass                    # the runner exits on any failure; the results say which
    assert results.is_file(), f"{module}: no results file, the simulation did not run"
    root = ET.parse(results).getroot()
    failed = {case.get("name").split("/")[0] for case in root.iter("testcase")
              if case.find("failure") is not None or case.find("error") is not None}
    unexpected = sorted(failed - set(known))
    assert not unexpected, f"{module}: failed {unexpected}"
    if failed:
        pytest.xfail("; ".join(f"{case}: {known[case]}" for case in sorted(failed)))


def run_cocotb(runner, cfg, module, top, build_dir, env, test_dir):
    coverage_file = test_dir / "coverage.dat"
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{SIM_SEED}"]
    if COVERAGE:
        # Zero initial state: a random power-up value would count as a toggle.
        plusargs = ["+verilator+rand+reset+0", f"+verilator+coverage+file+{coverage_file}"]
    coverage_file.unlink(missing_ok=True)  # a stale file would be merged as this run's
    runner.test(
        test_module=module,
        hdl_toplevel=top,
        hdl_toplevel_lang="verilog",  # the runner knows it only after its own build()
        build_dir=build_dir,
        test_dir=test_dir,
        results_xml=str(test_dir / "results.xml"),
        plusargs=plusargs,
        extra_env={"FDM_CFG": cfg, **(env or {})},
        timescale=("1ns", "1ps"),
    )
    if COVERAGE:
        assert coverage_file.is_file(), f"no coverage data from {module}"


@pytest.mark.parametrize("cfg,module", CASES, ids=[f"{c}-{m}" for c, m in CASES])
def test_top(cfg, module, request):
    skip_unless_selected(cfg, module, MODULES)
    if module in KNOWN_ISSUES:
        request.applymarker(pytest.mark.xfail(reason=KNOWN_ISSUES[module], strict=False))
    run_module(build(cfg), BUILDS[cfg][0], module, "fdm_tb", top_build_dir(cfg),
               KNOWN_CASES.get(module))
