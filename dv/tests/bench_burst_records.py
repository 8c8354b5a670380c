"""A point of `make bench`: nine records fall due behind one long data burst at the largest
MAX_BURST, with a memory that takes an AW only while fewer than 8 wait for their last W
beat. Figures go to FDM_BENCH_OUT (JSON). Not part of `make test`."""
import json
import os

import cocotb
from cocotb.triggers import Timer

from fdm_bench import FETCH_NS, send_all
from fdm_env import FdmEnv, test_seed

LONG_BYTES = 2048      # one burst of the largest MAX_BURST, page-aligned buffer
SHORT_BYTES = 16       # one beat: its record falls due about 120 cycles after its last beat
B_LATENCY = 100
AW_BACKLOG = 8
# Channels 1..7 send short packets, 1 and 2 two each: nine records. They start this many ns
# after channel 0's long packet, one round each: their records then fall due from about
# 4 to 64 cycles after the long burst's grant (its last stream beat at 2,560 ns), while
# its 128 beats of W are still owed.
SHORT_DELAYS_NS = (2330, 2350, 2370, 2400, 2450)
TWICE = (1, 2)


async def send_later(env, ch, delay_ns, packets):
    await Timer(delay_ns, unit="ns")
    await send_all(env, ch, packets)


@cocotb.test()
async def records_behind_long_burst(dut):
    """A measurement: only a lost or unmatched record, or a model mismatch, fails."""
    env = FdmEnv(dut, test_seed(7802), mem_args={"b_latency": (B_LATENCY, B_LATENCY),
                                                 "aw_backlog": AW_BACKLOG},
                 bus_log=True, max_cycles=20_000_000)
    await env.start()
    cfg, rng = env.cfg, env.rng
    largest = cfg.max_burst_limit
    rounds = len(SHORT_DELAYS_NS)
    count = {ch: (2 if ch in TWICE else 1) for ch in range(1, cfg.num_ch)}
    count[0] = 1
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=max(2, (2 * rounds - 1).bit_length()),
                                max_burst=largest)
        if ch == 0:
            await env.post_buffers(ch, [LONG_BYTES] * rounds, align=4096)
        else:
            await env.post_buffers(ch, [SHORT_BYTES] * (count[ch] * rounds))
    await Timer(FETCH_NS, unit="ns")
    for delay in SHORT_DELAYS_NS:
        tasks = [cocotb.start_soon(send_all(env, 0, [rng.randbytes(LONG_BYTES)]))]
        tasks += [cocotb.start_soon(send_later(env, ch, delay, [rng.randbytes(SHORT_BYTES)
                                                                for _ in range(count[ch])]))
                  for ch in range(1, cfg.num_ch)]
        for task in tasks:
            await task
        await env.streams_idle()
        await Timer(2000, unit="ns")
        while env.mem.in_flight:
            await Timer(500, unit="ns")

    matched, _ = env.log.record_match(env)
    lat, errors = env.log.record_errors(env, 1, 1 << 30)
    per_round = []
    for k in range(rounds):
        mine = [m for m in matched if m[0] != 0 and m[1] // count[m[0]] == k]
        worst = max(mine, key=lambda m: m[2]) if mine else None
        per_round.append({"delay_ns": SHORT_DELAYS_NS[k], "records": len(mine),
                          "max": worst[2] if worst else None,
                          "worst": f"ch{worst[0]}#{worst[1]}" if worst else None,
                          "latencies": sorted(m[2] for m in mine)})
    result = {"max_burst": largest, "long_bytes": LONG_BYTES, "short_bytes": SHORT_BYTES,
              "aw_backlog": AW_BACKLOG, "b_latency": B_LATENCY,
              "max_aw_backlog": env.mem.max_aw_backlog, "rounds": per_round,
              "max": max((r["max"] for r in per_round if r["max"] is not None), default=None)}
    with open(os.environ["FDM_BENCH_OUT"], "w") as out:
        json.dump(result, out)
    cocotb.log.info("records behind one %d-byte burst: %s", LONG_BYTES, per_round)
    assert not errors, f"{len(errors)} record problems, first: {errors[0]}"
    await env.check()
