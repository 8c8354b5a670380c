"""Hardened ingress at the top level: TVALID withdrawn while stalled (FIFO full, and no
descriptor under the stall policy), and every ingress error kind on one channel while the
others stream clean traffic."""
import cocotb
from cocotb.triggers import Timer

from fdm_badsrc import Beat, clean_beats
from fdm_cfg import Flag
from fdm_env import FdmEnv, cfg_from_env, test_seed

FETCH_NS = 3000    # posted descriptors reach the prefetch slots well within this
POLL_NS = 200


async def wait_for(what, cond, timeout_ns):
    waited = 0
    while not cond():
        assert waited < timeout_ns, f"timed out after {timeout_ns} ns waiting for {what}"
        await Timer(POLL_NS, unit="ns")
        waited += POLL_NS


async def wait_head(env, ch, timeout_ns=100_000):
    """Wait until the channel's HEAD reaches the model's: every packet fed so far completed."""
    waited = 0
    while True:
        head = await env.ch_read(ch, "HEAD")
        if head == env.model.head(ch):
            env.model.observe_head(ch, head)
            return
        assert waited < timeout_ns, f"ch{ch} HEAD {head}, model {env.model.head(ch)}"
        await Timer(POLL_NS * 2, unit="ns")
        waited += POLL_NS * 2


def withdraw_from(beats, first, step, cycles=2):
    """Withdraw TVALID on every step-th beat from `first` on, wherever one is stalled."""
    for k in range(first, len(beats), step):
        beats[k].withdraw = cycles
    return beats


def change_from(beats, first, step):
    """Change TDATA on every step-th beat from `first` on, wherever one is stalled."""
    for k in range(first, len(beats), step):
        b = beats[k]
        b.change = (b.data ^ 0x5A5A_A5A5, b.keep, b.last)
    return beats


# ------------------------------------------------------------------ FIFO full

@cocotb.test()
async def withdraw_while_fifo_full(dut):
    """Long B latency and W/AW back-pressure fill the packet FIFO; beats stalled on it
    drop TVALID (in the second packet, change TDATA instead); both carry PROTO, data exact.
    The short third packet starts into the still-full FIFO and withdraws if stalled."""
    if cfg_from_env().name == "min":
        mem_args = {"b_latency": (1000, 1400), "aw_stall": 0.3, "w_stall": 0.5}
        lengths, max_burst = (3200, 2400, 64), None
    else:
        # 14 data slots of 64 bytes per ~2750-cycle B: well below the 0.8 B/ns offered
        mem_args = {"b_latency": (2500, 3000), "aw_stall": 0.3, "w_stall": 0.5}
        lengths, max_burst = (8000, 6000, 64), 64
    env = FdmEnv(dut, test_seed(8801), bad_channels=(0,), mem_args=mem_args)
    cfg = env.cfg
    await env.start()
    rng, src = env.rng, env.sources[0]
    await env.setup_channel(0, ring_log2=3, stall=False, max_burst=max_burst)
    await env.post_buffers(0, lengths, offsets=(4,))
    await Timer(FETCH_NS, unit="ns")

    half_fifo_beats = cfg.fifo_bytes // 8
    packets = [rng.randbytes(n) for n in lengths]
    plans = [withdraw_from(clean_beats(packets[0]), half_fifo_beats, 1),
             change_from(clean_beats(packets[1]), half_fifo_beats, 1),
             withdraw_from(clean_beats(packets[2]), 0, 1)]   # next packet, FIFO still full
    applied = []
    for beats in plans:
        before = dict(src.faults)
        await src.send(beats)
        applied.append({k: src.faults[k] - before[k] for k in before})
    cocotb.log.info("stall faults applied per packet: %s, stalled cycles %d",
                    applied, src.stalls)
    assert applied[0]["withdraw"] > 0, "FIFO never back-pressured the first packet"
    assert applied[1]["change"] > 0, "FIFO never back-pressured the second packet"
    records = env.model.records(0)
    assert len(records) == 3 and all(r["flags"] & Flag.PROTO for r in records[:2]), \
        f"the monitor did not see the violations: {records}"
    await env.check()
    await env.check_counters(0, "end")


# ------------------------------------------------------------------ no descriptor

@cocotb.test()
async def withdraw_while_waiting_for_descriptor(dut):
    """Stall policy, empty ring: the packet's beats back up behind the first one held in
    the skid; TVALID drops while stalled; once a descriptor is posted the packet lands whole
    with PROTO. The second packet stalls the same way and changes TDATA instead."""
    env = FdmEnv(dut, test_seed(8802), bad_channels=(0,))
    await env.start()
    rng, src = env.rng, env.sources[0]
    await env.setup_channel(0, ring_log2=3, stall=True)
    await Timer(1000, unit="ns")   # the policy reaches the stream domain through two snapshots
    for n, fault in ((80, "withdraw"), (52, "change"), (36, None)):
        data = rng.randbytes(n)
        beats = clean_beats(data)
        if fault == "withdraw":
            withdraw_from(beats, 0, 1, cycles=3)
        elif fault == "change":
            change_from(beats, 0, 1)
        before = dict(src.faults)
        src.send_nowait(beats)
        await Timer(2000, unit="ns")   # held: no token
        assert not src.idle, "packet accepted with no descriptor posted"
        assert await env.ch_read(0, "HEAD") == env.model.head(0)
        if fault:
            assert src.faults[fault] > before[fault], f"no {fault} applied while stalled"
        env.post(0, env.alloc((n + 3) & ~3, rng.choice(range(0, env.cfg.beat_bytes, 4))),
                 (n + 3) & ~3)
        await env.write_tail(0)
        await src.wait()
        await wait_head(env, 0)
        await env.check_counters(0, f"after the {fault or 'clean'} packet")
    flags = [r["flags"] for r in env.model.records(0)]
    assert flags == [Flag.PROTO, Flag.PROTO, 0], f"monitor saw flags {flags}"
    await env.check()


# ------------------------------------------------------------------ every error kind

def bad_channel_plan(src, rng, idle_gap):
    """(name, beats, buffer bytes or None for a runt that keeps its descriptor)."""
    plan = []

    def add(name, beats, buf):
        plan.append((name, beats, buf))

    add("clean", src.good(rng.randbytes(100)), 100)
    add("empty_keep_mid", src.empty_keep(rng.randbytes(60), at=3), 60)
    add("holed_keep_mid", src.holed_keep(rng.randbytes(41), at=2, keep=0b1011), 44)
    add("holed_keep_last", src.holed_keep(rng.randbytes(24), at=5, keep=0b1101), 24)
    beats = clean_beats(rng.randbytes(32))
    beats[2].keep = 0b0110                  # contiguous, not low-aligned: no error
    add("contiguous_keep_mid", beats, 32)
    beats = clean_beats(rng.randbytes(20), last=False) + [Beat(rng.getrandbits(32), 0, True)]
    add("empty_last_beat", beats, 20)       # an empty final beat just ends the packet
    add("runt", src.good(rng.randbytes(9)), None)
    add("runt_zero", [Beat(0, 0, True)], None)
    add("over_length", src.good(rng.randbytes(300)), 128)
    add("over_length_bad_keep_in_tail", src.empty_keep(rng.randbytes(200), at=40), 64)
    add("no_tlast", src.no_tlast(rng.randbytes(50), idle_gap + 6), 52)
    add("no_tlast_then_clean", src.no_tlast(rng.randbytes(72), idle_gap + 2), 72)
    add("clean_after_close", src.good(rng.randbytes(48)), 48)
    return plan


@cocotb.test()
async def error_kinds_one_channel(dut):
    """One channel gets every ingress error kind in turn; the others stream clean packets
    throughout, and their images and records must be exact."""
    bad = cfg_from_env().num_ch - 1
    env = FdmEnv(dut, test_seed(8803), bad_channels=(bad,))
    await env.start()
    cfg, rng = env.cfg, env.rng
    idle_gap, runt_min = 24, 16
    src = env.sources[bad]
    offsets = range(0, cfg.beat_bytes, 4)

    clean = [ch for ch in range(cfg.num_ch) if ch != bad]
    count = 24 if cfg.num_ch == 2 else 8
    tasks = []
    for ch in clean:
        lengths = [rng.choice([rng.randint(1, 64), rng.randint(64, 900)]) for _ in range(count)]
        await env.setup_channel(ch, ring_log2=5)
        await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], offsets)
        tasks.append(cocotb.start_soon(send_clean(env, ch, lengths)))

    await env.setup_channel(bad, ring_log2=5, stall=True, runt_min=runt_min, idle_gap=idle_gap)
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
    await env.check_counters(bad, "after the framing errors")

    # PROTO needs a stall: send into an empty ring, then post the descriptor
    for fault, n in (("withdraw", 64), ("change", 40)):
        data = rng.randbytes(n)
        beats = clean_beats(data)
        if fault == "withdraw":
            withdraw_from(beats, 0, 1)
        else:
            change_from(beats, 0, 1)
        before = src.faults[fault]
        src.send_nowait(beats)
        await wait_for(f"{fault} while stalled", lambda: src.faults[fault] > before, 10_000)
        env.post(bad, env.alloc(n, rng.choice(offsets)), n)
        await env.write_tail(bad)
        await src.wait()
        await wait_head(env, bad)

    for task in tasks:
        await task
    records = env.model.records(bad)
    flags = [r["flags"] for r in records]
    cocotb.log.info("bad channel: %d records, flags %s", len(records), flags)
    want = [0, Flag.KEEP, Flag.KEEP, Flag.KEEP, 0, 0, Flag.TRUNC, Flag.TRUNC | Flag.KEEP,
            Flag.NO_TLAST, Flag.NO_TLAST, 0, Flag.PROTO, Flag.PROTO]
    assert flags == want, f"stimulus did not produce the intended packets: {flags}"
    await env.check()
    for ch in range(cfg.num_ch):
        await env.check_counters(ch, "end")


async def send_clean(env, ch, lengths):
    for length in lengths:
        await env.send(ch, env.rng.randbytes(length))


@cocotb.test()
async def random_faults_under_backpressure(dut):
    """Random mix of clean and faulty packets on one channel, some truncated and some
    runts, with memory back-pressure filling the FIFO so stall faults land; the other
    channels stream clean packets."""
    bad = 0
    env = FdmEnv(dut, test_seed(8804), bad_channels=(bad,),
                 mem_args={"b_latency": (800, 1200), "aw_stall": 0.3, "w_stall": 0.6})
    await env.start()
    cfg, rng = env.cfg, env.rng
    max_burst = None if cfg.name == "min" else 64   # robot-main: 14 slots would keep up
    idle_gap = 20
    src = env.sources[bad]
    offsets = range(0, cfg.beat_bytes, 4)
    count = 40 if cfg.num_ch == 2 else 24
    clean = [ch for ch in range(cfg.num_ch) if ch != bad][:3]
    tasks = []
    for ch in clean:
        lengths = [rng.randint(1, 600) for _ in range(count // 2)]
        await env.setup_channel(ch, ring_log2=5, max_burst=max_burst)
        await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], offsets)
        tasks.append(cocotb.start_soon(send_clean(env, ch, lengths)))
    await env.setup_channel(bad, ring_log2=6, stall=True, runt_min=12, idle_gap=idle_gap,
                            max_burst=max_burst)
    lengths = [rng.choice([rng.randint(1, 16), rng.randint(16, 1500)]) for _ in range(count)]
    bufs = [max(16, (n // 2) & ~3) if rng.random() < 0.2 else (n + 7) & ~3 for n in lengths]
    await env.post_buffers(bad, bufs, offsets)
    await Timer(FETCH_NS, unit="ns")
    for n in lengths:
        beats = src.random_packet(rng.randbytes(n), p_fault=0.6, idle_gap=idle_gap)
        pick = rng.random()
        if pick < 0.3:      # stall faults on any beat the FIFO happens to stall
            withdraw_from(beats, 0, 1, cycles=rng.randint(1, 3))
        elif pick < 0.5:
            change_from(beats, 0, 1)
        await src.send(beats)
    for task in tasks:
        await task
    cocotb.log.info("bad channel: stall faults %s, stalled cycles %d, counters %s",
                    src.faults, src.stalls, env.model.counters(bad))
    await env.check()
    for ch in [bad] + clean:
        await env.check_counters(ch, "end")
