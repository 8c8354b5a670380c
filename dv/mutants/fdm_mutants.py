"""Mutation run: lists the units' logic lines, draws them with shuf, and runs the one-line
RTL faults of dv/mutants/mutants.tsv, each on its own copy of the repository in /tmp."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = Path("/tmp/fdm_mutants")
OUT = ROOT / "build" / "mutants"

UNITS = {  # unit -> its RTL files, in rtl/fdm.f order
    "ingress": ["fdm_ingress_mon", "fdm_ingress"],
    "pktfifo": ["fdm_pktfifo"],
    "desc": ["fdm_desc"],
    "burst": ["fdm_burst_size", "fdm_burst_arb", "fdm_burst_w", "fdm_burst"],
    "cpl": ["fdm_chctl", "fdm_cpl"],
    "wb": ["fdm_wb_irq", "fdm_wb_ch", "fdm_wb"],
}

# One draw over the whole candidate list; the key makes the shuffle reproducible.
DRAW_KEY = "fafnir-mutants"
DRAW_CMD = (f"shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:{DRAW_KEY} "
            "-nosalt </dev/zero 2>/dev/null) build/mutants/candidates.tsv")
DRAW_CONTROL = 30  # first control lines in shuffled order
DRAW_DATAPATH = 26  # first datapath lines in shuffled order

# Tests that cover each unit, cheap ones first; a mutant stops at the first that fails.
UNIT_TESTS = {
    "ingress": "unit_pkt,top_ingress,top_single,top_small,top_corners,top_policy,top_cases,"
               "top_errors,top_reset,top_resets,top_wrap,top_contain",
    "pktfifo": "unit_pkt,top_single,top_small,top_corners,top_policy,top_cases,top_clocks,"
               "top_bench,top_reset,top_resets,top_contain",
    "desc": "top_single,top_boundary,top_addr,top_errors,top_cases,top_policy,top_corners,"
            "top_reset,top_glb,top_multi,top_resets,top_wrap,top_contain",
    "burst": "top_single,top_small,top_boundary,top_addr,top_arb,top_cases,top_multi,"
             "top_inflight,top_bench,top_corners,top_errors,top_reset,top_reclat,"
             "top_contain",
    "cpl": "top_single,top_errors,top_cases,top_corners,top_reset,top_inflight,top_glb,"
           "top_bench,top_irq,top_resets,top_wrap,top_reclat,top_contain,top_pending2,"
           "top_pending",
    "wb": "top_single,top_regmap,top_regs,top_wb_pipe,top_irq,top_policy,top_glb,top_reset,"
          "top_resets,top_errors,top_clocks,top_wrap,top_pending2,top_pending",
}

COLUMNS = ["id", "unit", "file", "line", "class", "cfg", "tests", "old", "new", "result"]

DECL = re.compile(r"^(localparam|parameter|typedef|function|endfunction|import|module)\b")
ASSIGN = re.compile(r"^(assign\s+)?[\w.\[\]:+\-*' ]+?\s*(<=|=)(?!=)")
COND = re.compile(r"^(end\s+)?(else\s+)?(if|for|case|unique\s+case|priority\s+case)\s*\(")
RESET_IF = re.compile(r"^if \(!\w*rst\w*\) begin$")
LABEL = r"[\w']+(\[[^\]]*\])?"
CASE_ITEM = re.compile(rf"^{LABEL}(\s*,\s*{LABEL})*\s*:(?!:)")
# Name parts of handshakes, states, pointers and occupancy (the signals that decide
# when); a data part wins, so wait_data_q is datapath.
CONTROL_PARTS = {
    "valid", "ready", "pop", "push", "en", "we", "fire", "gnt", "grant", "req", "state",
    "busy", "done", "full", "empty", "ptr", "gray", "count", "used", "wait", "open", "pend",
    "run", "stall", "flush", "halt", "hit", "sel", "load", "ack", "stb", "cyc", "commit",
    "disc", "acc", "fwd", "proceed", "clr", "hold", "room", "fits", "ok", "last", "first",
    "idle", "up", "rst", "hs", "offer", "close", "left", "active", "start", "due", "drain",
    "head", "tail", "wr", "rd", "free", "pub", "age", "credit", "irq", "timer", "slot",
    "next", "ns", "nxt", "inflight", "out", "level", "toggle", "end", "err", "fresh",
    "reset", "pending", "differs", "echo", "sr", "unreq", "rebase", "seen", "evt", "tick",
    "stop", "elig", "overrun", "poison", "retire", "move", "space", "any", "keep", "land",
    "drop", "issue", "credit", "turn", "fill", "recent", "change", "disc", "step", "fits",
    "act", "unexp"}
DATA_PARTS = {
    "data", "wdata", "rdata", "addr", "strb", "ts", "bytes", "nbytes", "flags", "info",
    "cause", "cnt", "payload", "row", "byte", "lane", "len", "resp", "dat", "sts", "glb",
    "idx", "base"}


def name_class(target):
    """control or datapath from the assigned signal's name parts."""
    parts = set(re.findall(r"[a-z]+", target.lower()))
    if parts & DATA_PARTS:
        return "datapath"
    return "control" if parts & CONTROL_PARTS else "datapath"


def logic_lines(path):
    """(line number, text, class) of each logic line of a unit file: statements and
    conditions of the module body, before the assertions; not comments, declarations,
    connections or lines of begin/end alone."""
    lines = path.read_text().splitlines()
    body = False
    skip_to_semicolon = False
    depth = 0  # open parentheses carried from earlier lines
    stmt_class = None  # class of the statement a continuation line belongs to
    for number, raw in enumerate(lines, 1):
        text = re.sub(r"//.*", "", raw)
        text = re.sub(r"/\*.*?\*/", "", text).strip()
        if raw.startswith("`ifndef SYNTHESIS"):
            break
        if not body:
            body = raw.startswith(");")
            continue
        if not text:
            continue
        continued = depth > 0 or stmt_class is not None
        depth = max(0, depth + text.count("(") - text.count(")"))
        if skip_to_semicolon or DECL.match(text):
            skip_to_semicolon = not text.endswith(";") and not text.startswith("end")
            continue
        if text.startswith(".") or "genvar" in text or "begin : gen_" in text or \
                RESET_IF.match(text):
            continue  # instance connections, generate blocks, the flops' reset test
        if continued and stmt_class:
            kind = stmt_class
        elif ASSIGN.match(text) or COND.match(text) or CASE_ITEM.match(text) or \
                text.startswith("return "):
            decides = COND.match(text) or CASE_ITEM.match(text)
            target = re.split(r"<=|=", text, maxsplit=1)[0].replace("assign", "")
            kind = "control" if decides else name_class(target)
        else:
            stmt_class = None
            continue
        ends = text.endswith(";") or text.endswith("begin") or depth == 0 and COND.match(text)
        stmt_class = None if ends else kind
        yield number, raw.strip(), kind


def candidates(root):
    rows = []
    for unit, files in UNITS.items():
        for name in files:
            path = root / "rtl" / f"{name}.sv"
            for number, text, kind in logic_lines(path):
                rows.append((f"rtl/{name}.sv", number, unit, kind, text))
    return rows


def cmd_candidates(args):
    OUT.mkdir(parents=True, exist_ok=True)
    rows = candidates(ROOT)
    with open(OUT / "candidates.tsv", "w") as out:
        for row in rows:
            out.write("\t".join(str(x) for x in row) + "\n")
    counts = {}
    for _, _, unit, kind, _ in rows:
        counts[(unit, kind)] = counts.get((unit, kind), 0) + 1
    for (unit, kind), n in sorted(counts.items()):
        print(f"{unit:8} {kind:9} {n}")
    print(f"{len(rows)} candidate lines in {OUT / 'candidates.tsv'}")


def cmd_draw(args):
    cmd_candidates(args)
    shuffled = subprocess.run(["bash", "-c", DRAW_CMD], cwd=ROOT, check=True,
                              capture_output=True, text=True).stdout.splitlines()
    taken = {"control": 0, "datapath": 0}
    limit = {"control": DRAW_CONTROL, "datapath": DRAW_DATAPATH}
    drawn = []
    for line in shuffled:
        kind = line.split("\t")[3]
        if taken[kind] < limit[kind]:
            taken[kind] += 1
            drawn.append(line)
    # Draft table in draw order: the old text is the whole line until a fault is written.
    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, check=True,
                            capture_output=True, text=True).stdout.strip()
    header = [f"# Draw on the RTL of commit {commit}, candidates from fdm_mutants.py candidates:\n",
              f"# {DRAW_CMD}\n",
              f"# first {DRAW_CONTROL} control and {DRAW_DATAPATH} datapath lines in shuffled order\n"]
    rows = []
    for n, line in enumerate(drawn, 1):
        path, number, unit, kind, text = line.split("\t")
        rows.append({"id": f"m{n:02}", "unit": unit, "file": path, "line": number, "class": kind,
                     "cfg": "min", "tests": UNIT_TESTS[unit], "old": text, "new": "",
                     "result": ""})
    write_table(OUT / "draft.tsv", header, rows)
    print("\n".join(drawn))
    print(f"{len(drawn)} lines drawn into {OUT / 'draft.tsv'}")


def read_table(path):
    header, rows = [], []
    with open(path) as f:
        for line in f:
            if line.startswith("#"):
                header.append(line)
            elif line.strip():
                rows.append(line.rstrip("\n").split("\t"))
    assert rows[0] == COLUMNS, f"{path}: columns {rows[0]}, expected {COLUMNS}"
    return header, [dict(zip(COLUMNS, r)) for r in rows[1:]]


def write_table(path, header, mutants):
    with open(path, "w") as f:
        f.writelines(header)
        f.write("\t".join(COLUMNS) + "\n")
        for m in mutants:
            f.write("\t".join(m[c] for c in COLUMNS) + "\n")


def copy_repo(dest):
    """Tracked and untracked-not-ignored files of the worktree, as they are now."""
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    files = subprocess.run(["git", "ls-files", "-z", "--cached", "--others",
                            "--exclude-standard"], cwd=ROOT, check=True,
                           capture_output=True).stdout.split(b"\0")
    for name in filter(None, files):
        src = ROOT / name.decode()
        if src.is_file() and not src.is_symlink():
            target = dest / name.decode()
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(src, target)
    (dest / ".venv").symlink_to((ROOT / ".venv").resolve())


def apply_fault(copy, mutant):
    """Replace the old text on its line; the old text must be there exactly once."""
    path = copy / mutant["file"]
    lines = path.read_text().split("\n")
    number = int(mutant["line"])
    line = lines[number - 1]
    if line.count(mutant["old"]) != 1:
        raise LookupError(f"{mutant['id']}: old text {mutant['old']!r} is not on "
                          f"{mutant['file']}:{number} exactly once: {line.strip()!r}")
    lines[number - 1] = line.replace(mutant["old"], mutant["new"])
    path.write_text("\n".join(lines))


def node_id(cfg, test):
    if test.startswith("unit_"):
        return f"dv/tests/test_unit.py::test_unit[{cfg}-{test}]"
    return f"dv/tests/test_sim.py::test_top[{cfg}-{test}]"


def executable(copy, cfg, test):
    if test.startswith("unit_"):
        return copy / "build" / f"unit_{cfg}" / "fdm_pkt_tb" / "fdm_pkt_tb"
    return copy / "build" / f"sim_{cfg}" / "fdm_tb"


CPU_SETS = [{0, 1}, {2, 3}]  # per worker: test_sim runs make -j with the affinity's size
worker_slots = {}
slot_lock = threading.Lock()


def cpu_set():
    """The calling worker thread's two CPUs."""
    with slot_lock:
        name = threading.current_thread().name
        if name not in worker_slots:
            worker_slots[name] = CPU_SETS[len(worker_slots) % len(CPU_SETS)]
        return worker_slots[name]


START_GIB = 6.0  # start a test only with this much memory available (--start-gib)
ABORT_GIB = 2.0  # below this, our own test is stopped and rerun later


def available_gib():
    with open("/proc/meminfo") as f:
        return next(int(l.split()[1]) for l in f if l.startswith("MemAvailable")) / 2**20


def set_start_gib(gib):
    global START_GIB
    START_GIB = gib


def wait_for_memory():
    """A layout run may hold most of the memory: start nothing under START_GIB."""
    while available_gib() < START_GIB:
        time.sleep(30)


# A failing cocotb test or a fired assertion ends the item at once: the rest of the
# module's tests would only add time.
FIRST_FAILURE = re.compile(r"cocotb\.regression\s+(\S+) failed|Assertion failed|%Error")
BASELINE_FAILS = set()  # known-issue cases failing unmutated: (cfg, test, case)


def failed_cases(text):
    return set(re.findall(r"cocotb\.regression\s+(\S+) failed", text))


def first_failure(text, cfg, test):
    for match in FIRST_FAILURE.finditer(text):
        if match.group(1) is None or (cfg, test, match.group(1)) not in BASELINE_FAILS:
            return True
    return False


def run_test(copy, cfg, test, log, limit_s, run_id, stop_early=True):
    """One pytest item on a copy: (status, seconds, reason). The first item of a copy
    builds it; later ones find the stamp of the same run id and reuse the model."""
    env = dict(os.environ)
    env["PATH"] = f"{copy / '.venv' / 'bin'}:{env['PATH']}"
    env["PYTEST_XDIST_TESTRUNUID"] = run_id  # test_sim's build stamp: build once per copy
    env["PYTHONUNBUFFERED"] = "1"  # the log is read while the simulation runs
    argv = [str(copy / ".venv" / "bin" / "python"), "-m", "pytest", "-q", "-s", "-rA",
            "--runxfail", "-p", "no:cacheprovider", node_id(cfg, test)]
    exe = executable(copy, cfg, test)
    wait_for_memory()
    with open(log, "a") as out:
        out.write(f"\n=== {cfg} {test}\n")
        out.flush()
        offset = out.tell()
        start = time.monotonic()
        cpus = cpu_set()
        proc = subprocess.Popen(argv, cwd=copy, env=env, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True,
                                preexec_fn=lambda: os.sched_setaffinity(0, cpus))
        status = None
        try:
            while proc.poll() is None:
                time.sleep(1)
                if stop_early and exe.is_file():  # a build error is no kill
                    with open(log, errors="replace") as f:
                        f.seek(offset)
                        if first_failure(f.read(), cfg, test):
                            status = "failed"
                            break
                if time.monotonic() - start > limit_s:
                    status = "time-out"
                    break
                if available_gib() < ABORT_GIB:  # the layout run must not meet the OOM killer
                    status = "memory"
                    break
        finally:
            if proc.poll() is None:
                os.killpg(proc.pid, 9)
                proc.wait()
    seconds = time.monotonic() - start
    with open(log, errors="replace") as f:
        f.seek(offset)
        text = f.read()
    if status == "memory":
        pass
    elif not exe.is_file():
        status = "no build"
    elif status is None:
        if proc.returncode == 0:
            status = "passed"
        elif proc.returncode == 1:
            status = "failed"
        else:
            status = f"pytest exit {proc.returncode}"
    if status == "failed" and "Assertion failed" not in text and \
            failed_cases(text) and \
            all((cfg, test, case) in BASELINE_FAILS for case in failed_cases(text)):
        status = "passed"  # only the cases that fail unmutated too
    known = {case for c, t, case in BASELINE_FAILS if (c, t) == (cfg, test)}
    return status, seconds, failure_reason(text, known) if status == "failed" else ""


def failure_reason(log_text, known=()):
    """The first assertion, watchdog or failing cocotb test in a run's log, the cases that
    fail unmutated too aside."""
    log_text = "\n".join(l for l in log_text.splitlines()
                          if not any(re.search(rf"\b{re.escape(k)}\b", l) for k in known))
    match = re.search(r"Assertion failed in [\w.]*?(\w+\.\w+):", log_text) or \
        re.search(r"%Error: (\S+:\d+)", log_text)
    if match:
        return f"assertion {match.group(1)}"
    if re.search(r"watchdog: test still running", log_text):
        return "watchdog"
    match = re.search(r"cocotb\.regression\s+(\S+) failed", log_text)
    if match:
        return f"test {match.group(1)}"
    return "test failed"


def run_mutant(mutant, limits):
    copy = WORK / mutant["id"]
    log = OUT / f"{mutant['id']}.log"
    log.unlink(missing_ok=True)
    copy_repo(copy)
    apply_fault(copy, mutant)
    result = "survived"
    for test in mutant["tests"].split(","):
        status = "memory"
        while status == "memory":
            status, _, reason = run_test(copy, mutant["cfg"], test, log,
                                         limits[(mutant["cfg"], test)], f"mutant-{mutant['id']}")
        if status == "passed":
            continue
        if status == "failed":
            result = f"killed by {test} ({reason})"
        elif status == "no build":
            result = "no build"
        else:
            result = f"{status} in {test}"
        break
    shutil.rmtree(copy)
    return result


def baseline(pairs, jobs):
    """Every (configuration, test) the table names, on the unmutated copy: each must pass,
    and its time sets the mutants' wall-clock limit. Items of one configuration share
    the copy's model; test_sim's build lock makes the second wait for the first build."""
    copy = WORK / "baseline"
    copy_repo(copy)
    limits = {}

    def one(pair):
        cfg, test = pair
        log = OUT / f"baseline_{cfg}_{test}.log"
        log.unlink(missing_ok=True)
        status = "memory"
        while status == "memory":
            result = run_test(copy, cfg, test, log, 3600, "mutant-baseline", stop_early=False)
            status = result[0]
        return result

    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for (cfg, test), (status, seconds, _) in zip(sorted(pairs), pool.map(one, sorted(pairs))):
            text = (OUT / f"baseline_{cfg}_{test}.log").read_text(errors="replace")
            cases = failed_cases(text)
            print(f"baseline {cfg:4} {test:22} {status} {seconds:6.0f} s"
                  + (f" (failing unmutated: {', '.join(sorted(cases))})" if cases else ""),
                  flush=True)
            if status not in ("passed", "failed") or (status == "failed" and not cases) or \
                    "Assertion failed" in text:
                failed.append(f"{cfg} {test}: {status}")
                continue
            for case in cases:
                BASELINE_FAILS.add((cfg, test, case))  # these cases say nothing about a mutant
            limits[(cfg, test)] = 3 * seconds + 300  # the first item of a mutant also builds
    if failed:
        raise SystemExit(f"baseline failed ({'; '.join(failed)}); see {OUT}/baseline_*.log")
    shutil.rmtree(copy)
    return limits


def cmd_run(args):
    header, mutants = read_table(args.table)
    if args.ids:
        mutants = [m for m in mutants if m["id"] in args.ids.split(",")]
    OUT.mkdir(parents=True, exist_ok=True)
    WORK.mkdir(parents=True, exist_ok=True)
    for m in mutants:  # every old text is checked before anything runs
        probe = (ROOT / m["file"]).read_text().split("\n")
        if probe[int(m["line"]) - 1].count(m["old"]) != 1:
            raise SystemExit(f"{m['id']}: old text {m['old']!r} not on {m['file']}:{m['line']} "
                             f"exactly once: {probe[int(m['line']) - 1].strip()!r}")
    pairs = {(m["cfg"], t) for m in mutants for t in m["tests"].split(",")}
    limits = baseline(pairs, args.jobs)
    measured = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_mutant, m, limits): m for m in mutants}
        for future in concurrent.futures.as_completed(futures):
            m = futures[future]
            measured[m["id"]] = future.result()
            print(f"{m['id']:4} {m['unit']:8} {m['file']}:{m['line']:<4} {measured[m['id']]}",
                  flush=True)
    results = [dict(m, result=measured[m["id"]]) for m in mutants]
    write_table(OUT / "results.tsv", header, results)
    built = [r for r in results if r["result"] != "no build"]
    killed = [r for r in built if r["result"].startswith("killed")]
    print(f"killed {len(killed)} of {len(built)} mutants that built: "
          f"{100.0 * len(killed) / max(1, len(built)):.1f} %")
    for r in built:
        if not r["result"].startswith("killed"):
            print(f"  not killed: {r['id']} {r['file']}:{r['line']} {r['result']}")
    if args.update:
        write_table(args.table, header, [dict(m, result=measured.get(m["id"], m["result"]))
                                         for m in read_table(args.table)[1]])
        return
    differ = [m["id"] for m in mutants if m["result"] != measured[m["id"]]]
    if differ:
        raise SystemExit(f"results differ from {args.table.name}: {', '.join(differ)}")


EQY_SCRIPT = """[gold]
read_slang --keep-hierarchy -D SYNTHESIS -f {gold_f} --top {top}
hierarchy -top {unit}
rename -top mutant_unit
prep -top mutant_unit
flatten
memory_map

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -f {gate_f} --top {top}
hierarchy -top {unit}
rename -top mutant_unit
prep -top mutant_unit
flatten
memory_map

{match}[strategy sby]
use sby
depth {depth}
engine smtbmc bitwuzla
"""


def cmd_eqy(args):
    """Equivalence of a surviving mutant's unit instance (gold: the repository's RTL,
    gate: the mutated copy) with eqy, at that instance's ports."""
    mutant = next(m for m in read_table(args.table)[1] if m["id"] == args.id)
    work = OUT / f"eqy_{args.id}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    gate = work / "gate"
    shutil.copytree(ROOT / "rtl", gate / "rtl")
    apply_fault(gate, mutant)
    for name, root in (("gold.f", ROOT), ("gate.f", gate)):
        text = (ROOT / "rtl" / "fdm.f").read_text()
        text = text.replace("+incdir+rtl", f"+incdir+{root / 'rtl'}")
        text = re.sub(r"^rtl/", f"{root / 'rtl'}/", text, flags=re.M)
        (work / name).write_text(text)
    top = "fdm_top_min" if mutant["cfg"] == "min" else "fdm_top"
    unit = "\\" + args.instance.replace("fdm_top_min", top) + " "  # yosys escaped id
    # Nets the fault changes but no output sees: left unmatched, so that eqy proves the
    # partition that reads them.
    match = "".join(f"[match mutant_unit]\ngold-nomatch {n}\ngate-nomatch {n}\n\n"
                    for n in args.nomatch)
    if args.regs_only:  # cut only at flops (names *_q), so a big unit has few partitions
        match += "[match mutant_unit]\nnodefault\ngold-match *_q\n\n"
    (work / "mutant.eqy").write_text(EQY_SCRIPT.format(
        gold_f=work / "gold.f", gate_f=work / "gate.f", top=top, unit=unit, depth=args.depth,
        match=match))
    proc = subprocess.run(["eqy", "-j", str(args.eqy_jobs), "-f", "mutant.eqy"], cwd=work,
                          capture_output=True, text=True)
    (work / "eqy.log").write_text(proc.stdout + proc.stderr)
    proved = proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout
    print(f"{args.id}: {'proved equivalent' if proved else 'NOT proved'} ({work / 'eqy.log'})")
    if not proved:
        raise SystemExit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("candidates").set_defaults(func=cmd_candidates)
    sub.add_parser("draw").set_defaults(func=cmd_draw)
    run = sub.add_parser("run")
    run.add_argument("--table", type=Path, default=TABLE)
    run.add_argument("--ids", help="comma-separated mutant ids (default: all)")
    run.add_argument("--jobs", type=int, default=2, help="mutants at a time, at most 2")
    run.add_argument("--update", action="store_true", help="write the results into the table")
    run.add_argument("--start-gib", type=float, default=START_GIB,
                     help="memory available before a test starts")
    run.set_defaults(func=cmd_run)
    eqy = sub.add_parser("eqy")
    eqy.add_argument("id")
    eqy.add_argument("instance", help="unit instance module, e.g. "
                     "'fdm_chctl$fdm_top_min.u_top.u_cpl.gen_ch[0].u_chctl'")
    eqy.add_argument("--table", type=Path, default=TABLE)
    eqy.add_argument("--depth", type=int, default=8)
    eqy.add_argument("--nomatch", action="append", default=[], help="net left unmatched")
    eqy.add_argument("--regs-only", action="store_true", help="match flops and ports only")
    eqy.add_argument("--jobs", dest="eqy_jobs", type=int, default=1,
                     help="partitions proved at a time")
    eqy.set_defaults(func=cmd_eqy)
    args = parser.parse_args()
    if getattr(args, "jobs", 1) > 2:
        parser.error("at most two mutants at a time")
    set_start_gib(getattr(args, "start_gib", START_GIB))
    args.func(args)


if __name__ == "__main__":
    main()
