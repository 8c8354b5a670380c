"""Per-module coverage report of rtl/ from merged Verilator coverage files, one per
configuration, against the exclusion list; exits non-zero when a target is missed."""
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"
KINDS = ("line", "branch", "expr", "toggle", "user")
TARGETS = {"line": 100.0, "branch": 100.0, "toggle": 95.0, "user": 100.0}  # expr: reported
TOGGLE_EDGES = ("0->1", "1->0")


def parse_coverage(path):
    """{(kind, module, file, line, column, comment): count}; instances of a module merge."""
    points = defaultdict(int)
    text = Path(path).read_text(encoding="latin-1").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a Verilator coverage file")
    for number, raw in enumerate(text[1:], 2):
        if not raw.startswith("C '") or "' " not in raw:
            raise ValueError(f"{path}:{number}: unparsed line")
        body, count = raw[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if item)
        kind, _, module = fields["page"].partition("/")
        kind = kind.removeprefix("v_")
        module = module.split("__")[0]  # parameterized copies are one module
        if kind not in KINDS:
            raise ValueError(f"{path}:{number}: unknown coverage type {fields['page']}")
        source = Path(fields["f"])
        if source.parent != RTL:
            continue  # testbench files are not counted
        key = (kind, module, source.name, int(fields["l"]), int(fields.get("n", 0)),
               fields.get("o", ""))
        points[key] += int(count)
    return points


def toggle_bits(points):
    """Toggle points folded into bits: a bit counts once both edges were seen."""
    bits = defaultdict(dict)
    for key, count in points.items():
        if key[0] == "toggle":
            signal, _, edge = key[5].rpartition(":")
            if edge not in TOGGLE_EDGES:
                raise ValueError(f"toggle point without an edge: {key}")
            bits[key[:5] + (signal,)][edge] = count
    return {key: min(edges.get(e, 0) for e in TOGGLE_EDGES) for key, edges in bits.items()}


def group_bits(keys):
    """{(module, signal without its last index): "i,j,..."} for a compact listing."""
    groups = defaultdict(list)
    for key in keys:
        signal = key[5]
        base, bracket, index = signal.rpartition("[")
        if bracket and index.endswith("]") and index[:-1].isdigit():
            groups[(key[1], base)].append(int(index[:-1]))
        else:
            groups[(key[1], signal)].append(-1)
    return {key: ",".join(str(i) for i in sorted(v)) for key, v in groups.items()}


def parse_exclusions(path):
    """Lines `configs | kind | module | match | reason`; match is text on the source
    line (line, branch, expr; "text @ arm" takes one arm of it), a signal pattern
    (toggle, see toggle_match) or the cover's name."""
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in raw.split(" | ")]
        if len(fields) != 5 or fields[1] not in KINDS or not fields[4]:
            raise ValueError(f"{path}:{number}: expected configs | kind | module | match | reason")
        configs = set(fields[0].split(","))
        rules.append({"where": f"{Path(path).name}:{number}", "configs": configs,
                      "kind": fields[1], "module": fields[2], "match": fields[3],
                      "reason": fields[4], "used": set()})
    return rules


def toggle_match(pattern, signal):
    """pattern: a signal name where * stands for anything, optionally ending in [lo:hi],
    a range of the last index: gen_ch[*].pk_bytes[14:31]."""
    m = re.fullmatch(r"(.*)\[(\d+):(\d+)\]", pattern)
    base, bits = (m.group(1), (int(m.group(2)), int(m.group(3)))) if m else (pattern, None)
    regex = ".*".join(re.escape(part) for part in base.split("*"))
    if bits is None:
        return re.fullmatch(regex, signal) is not None
    m = re.fullmatch(r"(.*)\[(\d+)\]", signal)
    return bool(m) and bits[0] <= int(m.group(2)) <= bits[1] and \
        re.fullmatch(regex, m.group(1)) is not None


_source_lines = {}


def source_line(name, number):
    if name not in _source_lines:
        _source_lines[name] = (RTL / name).read_text().splitlines()
    lines = _source_lines[name]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def excluded_by(rules, cfg, key):
    kind, module, name, line, _, comment = key
    for rule in rules:
        if cfg not in rule["configs"] or rule["kind"] != kind or rule["module"] != module:
            continue
        if kind == "toggle":
            hit = toggle_match(rule["match"], comment)
        elif kind == "user":
            hit = comment == rule["match"]
        else:   # source text, and after " @ " the arm (if, else, cond_then, ...) alone
            text, _, arm = rule["match"].partition(" @ ")
            hit = text in source_line(name, line) and (not arm or arm == comment)
        if hit:
            rule["used"].add(cfg)
            return rule
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(cfg, path, rules):
    """Print one line per module and a summary; return the list of missed targets."""
    points = parse_coverage(path)
    found = {key[0] for key in points}
    missing = [k for k in KINDS if k not in found]
    if missing:
        return [f"{cfg}: no {', '.join(missing)} points in {path}"]
    counted = {key: count for key, count in points.items() if key[0] != "toggle"}
    counted.update({key: count for key, count in toggle_bits(points).items()})
    # per module and kind: [hit, total, excluded]
    table = defaultdict(lambda: {k: [0, 0, 0] for k in KINDS})
    unhit = []
    hit_excluded = []  # an excluded point that was hit: its reason does not hold
    for key, count in sorted(counted.items()):
        kind, module = key[0], key[1]
        cell = table[module][kind]
        rule = excluded_by(rules, cfg, key)
        if rule:
            cell[2] += 1
            if count and kind != "expr":
                hit_excluded.append((rule["where"], key))
            continue
        cell[1] += 1
        if count:
            cell[0] += 1
        elif kind != "expr":
            unhit.append(key)
    print(f"== {cfg}: {path}")
    print(f"{'module':16} " + " ".join(f"{k:>22}" for k in KINDS))
    totals = {k: [0, 0, 0] for k in KINDS}
    for module in sorted(table):
        cells = []
        for k in KINDS:
            hit, total, excl = table[module][k]
            for i, v in enumerate((hit, total, excl)):
                totals[k][i] += v
            cells.append(f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}% x{excl:<3}")
        print(f"{module:16} " + " ".join(cells))
    summary = " ".join(f"{k} {h}/{t} {percent(h, t):.1f}% (excluded {x})"
                       for k, (h, t, x) in totals.items())
    print(f"{cfg} summary: {summary}")
    for key in unhit:
        kind, module, name, line, column, comment = key
        if kind != "toggle":
            print(f"  not hit: {cfg} {kind} {module} {name}:{line}.{column} {comment}")
    for (module, signal), bits in sorted(group_bits(k for k in unhit if k[0] == "toggle").items()):
        print(f"  not toggled: {cfg} {module} {signal} {bits}")
    misses = [f"{where}: excluded but hit in {cfg}: {key[0]} {key[1]} {key[2]}:{key[3]} {key[5]}"
              for where, key in hit_excluded]
    for kind, target in TARGETS.items():
        hit, total, _ = totals[kind]
        if percent(hit, total) < target:
            misses.append(f"{cfg}: {kind} {percent(hit, total):.2f}% below {target:g}%")
    return misses


def main(argv):
    if len(argv) < 3:
        sys.exit("cov_report.py EXCLUSIONS CFG=FILE...")
    misses = []
    try:
        rules = parse_exclusions(argv[1])
        runs = [arg.split("=", 1) for arg in argv[2:]]
        for cfg, path in runs:
            misses += report(cfg, path, rules)
    except (OSError, ValueError, KeyError) as err:
        sys.exit(f"coverage report failed: {err!r}")
    for rule in rules:
        stale = {cfg for cfg, _ in runs} & rule["configs"] - rule["used"]
        if stale:
            misses.append(f"{rule['where']}: exclusion matches nothing in {','.join(sorted(stale))}")
    for miss in misses:
        print(f"MISSED {miss}")
    sys.exit(1 if misses else 0)


if __name__ == "__main__":
    main(sys.argv)
