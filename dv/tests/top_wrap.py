"""Wrap-around of the 32-bit event counters and of the 64-bit time stamp. Neither wraps
by traffic in a simulation, so the testbench deposits a value just below the wrap and the
traffic that follows carries it over, checked against the model."""
import cocotb
from cocotb.triggers import Timer

from fdm_env import FdmEnv, cfg_from_env, test_seed
from fdm_model import COUNTERS
from top_ingress import (FETCH_NS, bad_channel_plan, change_from, clean_beats, wait_for,
                         wait_head, withdraw_from)

CNT_BITS = 32
NEAR_WRAP = (1 << CNT_BITS) - 2
# fdm_cnt_t, most significant field first
CNT_FIELDS = ("PROTO", "KEEP", "TRUNC", "NO_TLAST", "DROP_NODESC", "DROP_RUNT")


def deposit_counters(env, ch, value):
    """Backdoor: fdm_ingress.cnt_q is public for this (dv/tb/fdm_tb_backdoor.vlt)."""
    word = 0
    for name in CNT_FIELDS:
        word = word << CNT_BITS | value
    env.dut.u_dut.gen_ch[ch].u_ingress.cnt_q.value = word
    for name in CNT_FIELDS:
        env.model.counter_deposit(ch, name, value)


@cocotb.test()
async def counters_wrap(dut):
    """All six counters of every channel deposited at 2^32 - 2 while the channels are idle;
    one channel then gets two or more events of every kind (the ingress error plan, PROTO
    while stalled, drops without a descriptor) and its counters read past the wrap; the
    others read the deposit."""
    bad = cfg_from_env().num_ch - 1
    env = FdmEnv(dut, test_seed(9401), bad_channels=(bad,))
    await env.start()
    cfg, rng = env.cfg, env.rng
    assert set(CNT_FIELDS) == set(COUNTERS)
    idle_gap, runt_min = 24, 16
    src = env.sources[bad]
    offsets = range(0, cfg.beat_bytes, 4)
    await env.setup_channel(bad, ring_log2=5, stall=True, runt_min=runt_min, idle_gap=idle_gap)
    await Timer(1000, unit="ns")
    for ch in range(cfg.num_ch):
        deposit_counters(env, ch, NEAR_WRAP)
    for ch in range(cfg.num_ch):
        await env.check_counters(ch, "after the deposit")

    plan = bad_channel_plan(src, rng, idle_gap)
    for _, _, buf in plan:
        if buf is not None:
            env.post(bad, env.alloc(buf, rng.choice(offsets)), buf)
    await env.write_tail(bad)
    await Timer(FETCH_NS, unit="ns")
    for name, beats, _ in plan:
        if name.startswith("no_tlast"):
            await wait_head(env, bad)   # descriptor in hand, so only the idle gap closes it
        await src.send(beats)
        if name.startswith("no_tlast"):
            await Timer(200, unit="ns")
    await wait_head(env, bad)

    for fault, n in (("withdraw", 64), ("change", 40)):   # PROTO needs a stall
        beats = clean_beats(rng.randbytes(n))
        (withdraw_from if fault == "withdraw" else change_from)(beats, 0, 1)
        before = src.faults[fault]
        src.send_nowait(beats)
        await wait_for(f"{fault} while stalled", lambda: src.faults[fault] > before, 10_000)
        env.post(bad, env.alloc(n, rng.choice(offsets)), n)
        await env.write_tail(bad)
        await src.wait()
        await wait_head(env, bad)

    env.ctrl[bad] &= ~0x2   # drop policy, ring empty: drops without a descriptor
    await env.ch_write(bad, "CTRL", env.ctrl[bad], check=False)
    await Timer(1000, unit="ns")
    for _ in range(2):
        await src.send(clean_beats(rng.randbytes(40)))
    await Timer(1000, unit="ns")

    bounds = env.model.counter_bounds(bad)
    assert all(lo >= 1 << CNT_BITS for lo, _ in bounds.values()), \
        f"stimulus did not carry every counter past the wrap: {bounds}"
    await env.check()
    for ch in range(cfg.num_ch):
        await env.check_counters(ch, "end")


@cocotb.test()
async def time_stamp_wrap(dut):
    """Each channel's time base deposited about 60 stream cycles below 2^64; packets sent
    across the wrap carry time stamps on both sides of it into their records."""
    env = FdmEnv(dut, test_seed(9402))
    await env.start()
    cfg, rng = env.cfg, env.rng
    per_ch = 6
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=4)
        await env.post_buffers(ch, [128] * per_ch, range(0, cfg.beat_bytes, 4))
    await Timer(FETCH_NS, unit="ns")
    for ch in range(cfg.num_ch):
        dut._id(f"gen_ts[{ch}]", extended=False).ts_q.value = (1 << 64) - 60 - 7 * ch
    tasks = []
    for ch in range(cfg.num_ch):
        async def stream(ch=ch):
            for _ in range(per_ch):
                await env.send(ch, rng.randbytes(rng.randint(4, 128)))
                await Timer(rng.randint(100, 400), unit="ns")
        tasks.append(cocotb.start_soon(stream()))
    for task in tasks:
        await task
    await env.check()
    for ch in range(cfg.num_ch):
        stamps = [r["ts"] for r in env.model.records(ch)]
        assert min(stamps) < 1 << 20 and max(stamps) > (1 << 64) - (1 << 20), \
            f"ch{ch}: time stamps {[hex(t) for t in stamps]} do not straddle the wrap"
