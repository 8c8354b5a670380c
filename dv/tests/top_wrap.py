"""Wrap-around of the 32-bit event counters, the 64-bit time stamp and the 16-bit ring
index (HEAD). None wraps by traffic in a simulation, so the testbench deposits a value
just below the wrap and the traffic that follows carries it over, checked against the
model."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from fdm_cfg import CTRL_ENABLE, Cause, State
from fdm_env import FdmEnv, cfg_from_env, status, test_seed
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
    """Each channel's time base deposited about 60 stream cycles below 2^64. The first
    packet waits for its descriptor (stall policy), so beats with time stamps just below
    the wrap sit in the skid; the fourth waits again after the wrap. Records carry time
    stamps from both sides of it."""
    env = FdmEnv(dut, test_seed(9402))
    await env.start()
    cfg, rng = env.cfg, env.rng
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=4, stall=True)
    await Timer(FETCH_NS, unit="ns")
    for ch in range(cfg.num_ch):
        dut._id(f"gen_ts[{ch}]", extended=False).ts_q.value = (1 << 64) - 60 - 7 * ch
    tasks = []
    for ch in range(cfg.num_ch):
        async def stream(ch=ch):
            for k in range(6):
                await env.send(ch, rng.randbytes(rng.randint(16, 128)))
                if k % 3 == 0:   # held in the skid until its descriptors are posted
                    await Timer(300, unit="ns")
                    await env.post_buffers(ch, [128] * 3, range(0, cfg.beat_bytes, 4))
                await Timer(rng.randint(100, 400), unit="ns")
        tasks.append(cocotb.start_soon(stream()))
    for task in tasks:
        await task
    await env.check()
    for ch in range(cfg.num_ch):
        stamps = [r["ts"] for r in env.model.records(ch)]
        assert min(stamps) < 1 << 20 and max(stamps) > (1 << 64) - (1 << 20), \
            f"ch{ch}: time stamps {[hex(t) for t in stamps]} do not straddle the wrap"


def deposit_indices(env, ch, index):
    """Backdoor: the core's ring indices of channel ch (public in fdm_tb_backdoor.vlt)."""
    chctl = env.dut.u_dut.u_cpl.gen_ch[ch].u_chctl
    for name in ("head_q", "pkt_idx_q", "rec_idx_q"):
        getattr(chctl, name).value = index
    desc = env.dut.u_dut.u_desc
    desc.fetch_q[ch].value = index
    desc.fill_idx_q[ch].value = index
    env.model.index_deposit(ch, index)
    env.tail[ch] = index


@cocotb.test()
async def head_wrap(dut):
    """HEAD 0xFFFF -> 0 takes 65,536 completions by traffic. With every channel DISABLED
    and idle, the testbench deposits 0xFFFA into HEAD, the B-side packet and record
    indices and the fetch and fill indices, with the RTL assertions held off for those
    cycles; software posts eight descriptors from there, sets TAIL to 0x0002 and
    enables: HEAD, records and slots carry across the wrap. The last channel's third
    descriptor is unowned, so it halts with ERR_INDEX 0xFFFC. All are then soft reset
    and started again."""
    env = FdmEnv(dut, test_seed(9403))
    await env.start()
    cfg, rng = env.cfg, env.rng
    start = 0xFFFA
    dut.tb_assert_off.value = 1   # the deposit breaks "HEAD moves by one" (a_head_hold)
    await RisingEdge(dut.aclk)
    for ch in range(cfg.num_ch):
        deposit_indices(env, ch, start)
    await ClockCycles(dut.aclk, 4)
    dut.tb_assert_off.value = 0
    await Timer(500, unit="ns")
    halt_ch = cfg.num_ch - 1   # halts on an unowned descriptor at 0xFFFC: ERR_INDEX
    for ch in range(cfg.num_ch):
        assert await env.ch_read(ch, "HEAD") == start, "HEAD deposit did not reach HEAD"
        await env.setup_channel(ch, ring_log2=3, enable=False)
        for k in range(8):
            env.post(ch, env.alloc(128), 128, own=not (ch == halt_ch and k == 2))
        await env.write_tail(ch)
        env.ctrl[ch] |= CTRL_ENABLE
        await env.ch_write(ch, "CTRL", env.ctrl[ch], check=False)
    tasks = []
    for ch in range(cfg.num_ch):
        async def stream(ch=ch):
            for _ in range(2 if ch == halt_ch else 8):
                await env.send(ch, rng.randbytes(rng.randint(1, 128)))
        tasks.append(cocotb.start_soon(stream()))
    for task in tasks:
        await task
    await env.check()
    for ch in range(cfg.num_ch):
        want = 0xFFFC if ch == halt_ch else 2
        assert await env.ch_read(ch, "HEAD") == want
    assert await status(env, halt_ch) == (State.HALTED, Cause.DESC_UNOWNED)
    assert await env.ch_read(halt_ch, "ERR_INDEX") == 0xFFFC
    # Soft reset (the coalescer re-baselines from its saturated count) and start again.
    for ch in range(cfg.num_ch):
        await env.soft_reset_request(ch)
    for ch in range(cfg.num_ch):
        await env.soft_reset_wait(ch)
        env.buffers[ch] = []
        await env.setup_channel(ch, ring_log2=3)
        await env.post_buffers(ch, [64])
        await env.send(ch, rng.randbytes(40))
    await env.check()
