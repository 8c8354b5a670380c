"""Simulation runs outside `make test` (pytest collects only test_*.py there): `make contain`,
the containment run over many seeds, and `make bench`, the limit sweeps of bench_limits.py.
Each prints one BENCH line per configuration and writes it to build/<run>_<cfg>.txt."""
import json
import os
import sys

import pytest

from test_sim import DV, ROOT, build, cfgs, run_module

sys.path.insert(0, str(DV))
from fdm_cfg import CFGS, DEF_MAX_BURST
from fdm_env import ACLK_NS, S_CLK_NS

CONTAIN_CHUNK = 5          # seeds per simulation: memory and ring space start fresh
FULL_BYTES = 1500
FULL_PACKETS = 50
B_LATENCY = 100
SMALL_STEP = 16            # packet length resolution, bytes
B_STEP = 10                # B latency resolution, cycles
B_LATENCY_TOP = 4000
SAT_SHORT_B = 16           # B latency short enough that write slots do not limit W
UNALIGNED_BUFFER = 2048    # buffer bytes, at random 4-byte-aligned addresses
AW_BACKLOG = 8             # accepted AWs waiting for their last W at which AWREADY goes low
LATENCY_TARGET = 64


def seed_list(text):
    if "-" in text:
        lo, hi = (int(v) for v in text.split("-"))
        return list(range(lo, hi + 1))
    return [int(v) for v in text.split(",") if v]


def report(name, cfg, line):
    print(line)
    (ROOT / "build" / f"{name}_{cfg}.txt").write_text(line + "\n")


@pytest.mark.parametrize("cfg", ["main", "min"])
def test_contain(cfg):
    if cfg not in cfgs():
        pytest.skip(f"configuration {cfg} not selected by FDM_CFGS")
    runner = build(cfg)
    build_dir = ROOT / "build" / f"sim_{cfg}"
    seeds = seed_list(os.environ.get("CONTAIN_SEEDS", "9201-9250"))
    totals, failed = {}, []
    for k in range(0, len(seeds), CONTAIN_CHUNK):
        chunk = seeds[k:k + CONTAIN_CHUNK]
        test_dir = build_dir / f"contain_{chunk[0]}"
        test_dir.mkdir(parents=True, exist_ok=True)
        out = test_dir / "summary.json"
        out.unlink(missing_ok=True)
        try:
            run_module(runner, cfg, "top_contain", "fdm_tb", build_dir, test_dir=test_dir,
                       env={"FDM_CONTAIN_SEEDS": ",".join(map(str, chunk)),
                            "FDM_CONTAIN_OUT": str(out)})
        except SystemExit:
            failed.append(chunk[0])
        if not out.is_file():   # no summary: the run died before its end checks
            if chunk[0] not in failed:
                failed.append(chunk[0])
            continue
        for key, value in json.loads(out.read_text()).items():
            if isinstance(value, int):
                totals[key] = totals.get(key, 0) + value
    fields = " ".join(f"{k}={v}" for k, v in sorted(totals.items()))
    report("contain", cfg, f"BENCH contain cfg={cfg} {fields} failed_chunks={failed}")
    assert not failed, f"containment chunks starting at seeds {failed} failed"
    assert totals.get("seeds", 0) == len(seeds), "not every seed ran"


class Bench:
    """Runs bench_limits points one simulation each and keeps their results."""

    def __init__(self, cfg, folder="bench_limits"):
        self.cfg = cfg
        self.runner = build(cfg)
        self.build_dir = ROOT / "build" / f"sim_{cfg}"
        self.test_dir = self.build_dir / folder
        self.test_dir.mkdir(parents=True, exist_ok=True)
        self.points = []
        self.failed = []

    def run(self, **args):
        out = self.test_dir / f"point_{len(self.points)}.json"
        out.unlink(missing_ok=True)
        try:
            run_module(self.runner, self.cfg, "bench_limits", "fdm_tb", self.build_dir,
                       test_dir=self.test_dir,
                       env={"FDM_BENCH_POINT": json.dumps(args), "FDM_BENCH_OUT": str(out)})
        except SystemExit:
            self.failed.append(args)   # a model mismatch or hang is a bug, not a limit
        result = json.loads(out.read_text()) if out.is_file() else None
        self.points.append({"args": args, "result": result})
        return result

    def lossless(self, **args):
        result = self.run(**args)
        return result is not None and not (result["stall_cycles"] or result["dropped"]
                                           or result["truncated"])


def stream_bytes_per_cycle(cfg):
    return cfg.num_ch * 4 * ACLK_NS / S_CLK_NS


def packets_for(length):
    return max(FULL_PACKETS, 40_000 // length)   # about 40 KB per channel


def first_lossless(bench, lo, hi):
    """Shortest multiple of SMALL_STEP in (lo, hi] with no loss, hi known lossless; within
    one burst count the load falls as the length grows."""
    while hi - lo > SMALL_STEP:
        mid = (lo + hi) // 2 // SMALL_STEP * SMALL_STEP
        if bench.lossless(length=mid, packets=packets_for(mid)):
            hi = mid
        else:
            lo = mid
    return hi


def smallest_lossless(bench, max_burst):
    """(shortest lossless length, length from which every longer one is lossless). Each
    MAX_BURST step adds a burst per packet, so the worst length of a burst count is just
    above a step: test those from the top, search inside the first one that loses."""
    every = SMALL_STEP
    for k in range(FULL_BYTES // max_burst, 0, -1):
        start = k * max_burst + SMALL_STEP
        if not bench.lossless(length=start, packets=packets_for(start)):
            every = first_lossless(bench, start, min(FULL_BYTES, (k + 1) * max_burst))
            break
    if bench.lossless(length=SMALL_STEP, packets=packets_for(SMALL_STEP)):
        return SMALL_STEP, every
    if not bench.lossless(length=max_burst, packets=packets_for(max_burst)):
        return every, every
    return first_lossless(bench, SMALL_STEP, max_burst), every


def slot_bound(cfg, slots, max_burst):
    """(shortest length, length from which every longer one) that the writes in flight
    allow: each packet holds a slot per burst and one for its record for the B latency."""
    rate = stream_bytes_per_cycle(cfg)
    fits = [n for n in range(4, FULL_BYTES + 1, 4)
            if rate * (-(-n // max_burst) + 1) * B_LATENCY / slots <= n]
    every = next(n for n in fits if all(m in fits for m in range(n, FULL_BYTES + 1, 4)))
    return fits[0], every


def longest_b_latency(bench, max_burst):
    """Longest B latency (B_STEP resolution) at which 1,500-byte packets lose nothing:
    doubled from 100 cycles until a loss, then halved in between (long runs are slow)."""
    def lossless(b_latency):
        return bench.lossless(length=FULL_BYTES, packets=FULL_PACKETS, b_latency=b_latency,
                              max_burst=max_burst)

    lo = B_LATENCY
    if not lossless(lo):
        return None
    hi = 2 * lo
    while lossless(hi):
        lo, hi = hi, 2 * hi
        if hi > B_LATENCY_TOP:
            return lo
    while hi - lo > B_STEP:
        mid = (lo + hi) // 2
        if lossless(mid):
            lo = mid
        else:
            hi = mid
    return lo


def latency_figures(result):
    lat = result["latencies"]
    if not lat:
        return "n/a"
    return f"{lat[len(lat) // 2]}/{lat[min(len(lat) - 1, len(lat) * 99 // 100)]}/{lat[-1]}"


@pytest.mark.parametrize("cfg", ["main", "min"])
def test_bench(cfg):
    if cfg not in cfgs():
        pytest.skip(f"configuration {cfg} not selected by FDM_CFGS")
    spec = CFGS[cfg]
    bench = Bench(cfg)
    rate = stream_bytes_per_cycle(spec)
    largest = spec.max_burst_limit
    usable = spec.wr_slots

    full = bench.run(length=FULL_BYTES, packets=FULL_PACKETS, b_latency=B_LATENCY)
    assert full is not None, "full-load run failed"

    # Saturation: stream clocks at 3/4 of the period that offers the W channel's raw rate.
    sat_clk = 0.75 * spec.num_ch * 4 * ACLK_NS / spec.beat_bytes
    offered_sat = spec.num_ch * 4 * ACLK_NS / sat_clk / spec.beat_bytes
    sat = {(b, mb): bench.run(length=FULL_BYTES, packets=FULL_PACKETS, b_latency=b,
                              max_burst=mb, s_clk_ns=sat_clk)
           for b in (SAT_SHORT_B, B_LATENCY) for mb in (DEF_MAX_BURST, largest)}

    shortest, every = smallest_lossless(bench, DEF_MAX_BURST)
    bound_all = slot_bound(spec, spec.wr_slots, DEF_MAX_BURST)
    bound_usable = slot_bound(spec, usable, DEF_MAX_BURST)

    tolerance, b_bound, at_full = {}, {}, {}
    for mb in (DEF_MAX_BURST, largest):
        tolerance[mb] = longest_b_latency(bench, mb)
        first = full if mb == DEF_MAX_BURST else next(
            (p["result"] for p in bench.points if p["result"] and p["args"].get("max_burst") == mb
             and p["args"].get("b_latency") == B_LATENCY and "s_clk_ns" not in p["args"]), None)
        if first:   # slots / (packets per cycle x writes per packet), bursts as measured
            bursts = first["data_bursts"] / first["packets"]
            b_bound[mb] = f"{spec.wr_slots * FULL_BYTES / (rate * (bursts + 1)):.0f}"
            at_full[mb] = latency_figures(first)
        else:
            b_bound[mb] = at_full[mb] = "n/a"

    sat_text = ",".join(f"{sat[key]['w_util']:.3f}@B{key[0]}/{key[1]}B" if sat[key] else
                        f"n/a@B{key[0]}/{key[1]}B" for key in sat)
    sat_lat = ",".join(f"{latency_figures(sat[key])}@B{key[0]}/{key[1]}B" for key in sat
                       if sat[key])
    line = (
        f"BENCH limits cfg={cfg} "
        f"saturation_w_util={sat_text} offered={offered_sat:.2f}x_raw bound=1.0 "
        f"smallest_full_rate_bytes={shortest} every_length_from={every} "
        f"slot_bound_bytes={bound_all[0]}/{bound_all[1]}@{spec.wr_slots}slots,"
        f"{bound_usable[0]}/{bound_usable[1]}@{usable}slots "
        f"b_latency_tolerance={tolerance[DEF_MAX_BURST]}@{DEF_MAX_BURST}B,"
        f"{tolerance[largest]}@{largest}B "
        f"slot_bound={b_bound[DEF_MAX_BURST]}@{DEF_MAX_BURST}B,{b_bound[largest]}@{largest}B "
        f"rec_latency_median/p99/max full_load={at_full[DEF_MAX_BURST]}@{DEF_MAX_BURST}B,"
        f"{at_full[largest]}@{largest}B "
        f"saturated={sat_lat} records={len(full['latencies'])} "
        f"full_load_w_util={full['w_util']:.3f} "
        f"full_load_lossless={not (full['stall_cycles'] or full['dropped'])}")
    (ROOT / "build" / f"bench_{cfg}.json").write_text(json.dumps(bench.points, indent=1))
    report("bench", cfg, line)
    assert not bench.failed, f"bench points failed (a bug, not a limit): {bench.failed}"


@pytest.mark.parametrize("cfg", ["main", "min"])
def test_bench_latency(cfg):
    """Record latency at the throughput load with unaligned buffers and a memory that stops
    AW at 8 waiting for W, at MAX_BURST reset, 1 KiB and largest: a measurement; it fails
    only on a run that dies, or records missing or unlike the model."""
    if cfg not in cfgs():
        pytest.skip(f"configuration {cfg} not selected by FDM_CFGS")
    spec = CFGS[cfg]
    bench = Bench(cfg, "bench_latency")
    bursts = sorted({mb for mb in (DEF_MAX_BURST, 1024, spec.max_burst_limit)
                     if mb <= spec.max_burst_limit})
    figures, missing = [], []
    for mb in bursts:
        result = bench.run(length=FULL_BYTES, packets=FULL_PACKETS, b_latency=B_LATENCY,
                           max_burst=mb, buffer_bytes=UNALIGNED_BUFFER, aw_backlog=AW_BACKLOG)
        if result is None:
            figures.append(f"{mb}B:n/a")
            continue
        lat = result["latencies"]
        if len(lat) != result["packets"]:
            missing.append(f"{mb}B: {len(lat)} of {result['packets']} records")
        over = sum(1 for v in lat if v > LATENCY_TARGET)
        figures.append(f"{mb}B:{lat[0] if lat else 'n/a'}/{latency_figures(result)},"
                       f"over_{LATENCY_TARGET}={over},stall_cycles={result['stall_cycles']},"
                       f"aw_backlog_max={result['max_aw_backlog']}")
    line = (f"BENCH rec_latency_unaligned cfg={cfg} buffer_bytes={UNALIGNED_BUFFER} "
            f"aw_backlog={AW_BACKLOG} packet_bytes={FULL_BYTES} packets={FULL_PACKETS}/ch "
            f"b_latency={B_LATENCY} min/median/p99/max by MAX_BURST: {' '.join(figures)}")
    (ROOT / "build" / f"bench_latency_{cfg}.json").write_text(json.dumps(bench.points, indent=1))
    report("bench_latency", cfg, line)
    assert not bench.failed, f"bench points failed: {bench.failed}"
    assert not missing, f"records missing: {missing}"


def test_bench_records_behind_burst():
    """Nine records falling due behind one burst of the largest MAX_BURST, robot-main only
    (robot-min's 4 writes in flight never fill the memory's 8 AWs): a measurement; it
    fails only on a run that dies, or records missing or unlike the model."""
    cfg = "main"
    if cfg not in cfgs():
        pytest.skip(f"configuration {cfg} not selected by FDM_CFGS")
    runner = build(cfg)
    build_dir = ROOT / "build" / f"sim_{cfg}"
    test_dir = build_dir / "bench_burst_records"
    test_dir.mkdir(parents=True, exist_ok=True)
    out = test_dir / "result.json"
    out.unlink(missing_ok=True)
    died = False
    try:
        run_module(runner, cfg, "bench_burst_records", "fdm_tb", build_dir, test_dir=test_dir,
                   env={"FDM_BENCH_OUT": str(out)})
    except SystemExit:
        died = True
    assert out.is_file(), "no figures: the simulation did not get to the end of its rounds"
    result = json.loads(out.read_text())
    rounds = " ".join(f"{r['delay_ns']}ns:{r['records']}rec,max={r['max']}({r['worst']})"
                      for r in result["rounds"])
    line = (f"BENCH rec_latency_behind_burst cfg={cfg} max_burst={result['max_burst']} "
            f"long_packet_bytes={result['long_bytes']} short_packet_bytes={result['short_bytes']} "
            f"aw_backlog={result['aw_backlog']} b_latency={result['b_latency']} "
            f"aw_backlog_max={result['max_aw_backlog']} max={result['max']} by short-packet "
            f"delay: {rounds}")
    report("bench_burst_records", cfg, line)
    assert not died, "records missing or unlike the model (see the simulation log)"
