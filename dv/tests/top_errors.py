"""Error containment at the top level: data, record and descriptor-read errors, rejected
descriptors, ring overrun, and errors during a soft-reset drain (design review R6, R7,
R11-R14). Expected memory, records, HEAD, cause and ERR_INDEX come from the model."""
import cocotb
from cocotb.triggers import Timer, with_timeout

from fdm_cfg import CTRL_ENABLE, CTRL_SOFT_RESET, REG_GLB_ERR, Cause, State
from fdm_env import FdmEnv, assert_no_record, cfg_from_env, slot_addr, status, test_seed



MAX_CYCLES = 150_000   # a hang fails in well under the module's time budget
SETTLE_NS = 1000       # control snapshots reach the stream side well within this


# ---------------------------------------------------------------------- helpers

def inject(env, lo, hi, resp, kind="write", rlast_mode="missing"):
    """The same error on the memory and in the model."""
    env.model.error_range(lo, hi, resp, kind)
    if resp == "RLAST":
        env.mem.corrupt_rlast(lo, hi, rlast_mode)
    else:
        env.mem.error_range(lo, hi, resp, kind)


async def wait_state(env, ch, state, timeout_ns=100_000):
    waited = 0
    while (await status(env, ch))[0] != state:
        assert waited < timeout_ns, f"ch{ch}: not {state.name} after {timeout_ns} ns"
        await Timer(200, unit="ns")
        waited += 200


async def request_soft_reset(env, ch):
    ctrl = (env.ctrl[ch] & ~CTRL_ENABLE) | CTRL_SOFT_RESET
    await env.ch_write(ch, "CTRL", ctrl, check=False)


async def wait_soft_reset(env, ch, timeout_ns=100_000):
    """Poll CTRL.soft_reset until the core's echo matches, then tell the model."""
    waited = 0
    while await env.ch_read(ch, "CTRL") & CTRL_SOFT_RESET:
        assert waited < timeout_ns, f"ch{ch}: soft reset not done after {timeout_ns} ns"
        await Timer(200, unit="ns")
        waited += 200
    env.model.reset_done(ch)
    env.tail[ch] = 0
    env.ctrl[ch] &= ~CTRL_ENABLE


async def soft_reset(env, ch):
    await request_soft_reset(env, ch)
    await wait_soft_reset(env, ch)


async def expect_halt(env, ch, cause, err_index):
    state, got = await status(env, ch)
    assert state == State.HALTED, f"ch{ch}: state {state.name}, expected HALTED"
    assert got == cause, f"ch{ch}: cause {got.name}, expected {cause.name}"
    index = await env.ch_read(ch, "ERR_INDEX")
    assert index == err_index, f"ch{ch}: ERR_INDEX {index}, expected {err_index}"
    assert env.model.cause(ch) == cause and env.model.err_index(ch) == err_index, \
        f"ch{ch}: model gives {env.model.cause(ch)!r} at {env.model.err_index(ch)}"


async def send_all(env, ch, packets, timeout_ns=150_000):
    """Queue the packets and wait until the last has left the source."""
    for data in packets:
        await env.send(ch, data)
    await with_timeout(env.sources[ch].wait(), timeout_ns, "ns")


async def setup_at(env, ch, base, ring_log2, **kwargs):
    """setup_channel with the ring at base instead of the channel's default place."""
    await env.setup_channel(ch, ring_log2=ring_log2, enable=False, **kwargs)
    env.ring_base[ch] = base
    await env.ch_write(ch, "RING_BASE_LO", base & 0xFFFF_FFFF)
    await env.ch_write(ch, "RING_BASE_HI", base >> 32)
    env.ctrl[ch] |= CTRL_ENABLE
    await env.ch_write(ch, "CTRL", env.ctrl[ch], check=False)


async def send_after(env, ch, delay_ns, packets):
    if delay_ns:
        await Timer(delay_ns, unit="ns")
    await send_all(env, ch, packets)


async def stream_others(env, skip, count, ring_log2=5):
    """Clean traffic on every channel not in skip; returns the sender tasks."""
    cfg, rng = env.cfg, env.rng
    tasks = []
    for ch in range(cfg.num_ch):
        if ch in skip:
            continue
        lengths = [rng.choice([rng.randint(1, 64), rng.randint(64, 1200)]) for _ in range(count)]
        await env.setup_channel(ch, ring_log2=ring_log2)
        await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
        # the policy reaches the stream side through a snapshot: give it time before sending
        tasks.append(cocotb.start_soon(send_after(env, ch, SETTLE_NS,
                                                  [rng.randbytes(n) for n in lengths])))
    return tasks


async def drops_after_halt(env, ch, count, length=64):
    """Packets sent once HALTED is visible are dropped and counted, one each (drop policy)."""
    await Timer(2000, unit="ns")   # the halt reaches the stream side through its snapshot
    before = await env.ch_read(ch, "CNT_DROP_NODESC")
    await send_all(env, ch, [env.rng.randbytes(length) for _ in range(count)])
    await Timer(2000, unit="ns")
    after = await env.ch_read(ch, "CNT_DROP_NODESC")
    assert after - before == count, \
        f"ch{ch}: DROP_NODESC rose by {after - before} for {count} packets sent while HALTED"


# ------------------------------------------------------------------------ tests

@cocotb.test()
async def decerr_middle_burst_while_streaming(dut):
    """DECERR on the second burst of packet 2 of channel 0 while the others stream: the
    others exact; channel 0 halts at index 2 with no record for it or later packets."""
    env = FdmEnv(dut, test_seed(8801), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (2, 40), "aw_stall": 0.2})
    await env.start()
    cfg, rng = env.cfg, env.rng
    bad, length, bad_index = 0, 1024, 2
    await env.setup_channel(bad, ring_log2=4, stall=False)   # drop: the halted channel never blocks
    addrs = await env.post_buffers(bad, [length] * 6)
    # bytes 256..271 sit in the second 256-byte burst (default MAX_BURST)
    inject(env, addrs[bad_index] + 256, addrs[bad_index] + 272, "DECERR")
    others = await stream_others(env, {bad}, 10 if cfg.num_ch > 2 else 24)
    await Timer(2000, unit="ns")   # descriptors prefetched before the drop-policy stream starts
    await send_all(env, bad, [rng.randbytes(length) for _ in range(6)])
    for task in others:
        await task
    await env.check()
    assert env.mem.faults.get("b_decerr"), "stimulus: the DECERR range was never written"
    await expect_halt(env, bad, Cause.DATA_DECERR, bad_index)
    assert await env.ch_read(bad, "HEAD") == bad_index
    assert_no_record(env, bad, range(bad_index, 6))
    assert [r["index"] for r in env.model.records(bad)] == list(range(bad_index))


@cocotb.test()
async def ring_wrap_onto_unowned(dut):
    """Ring of four, random memory latency: after a first lap software re-posts v slots and
    moves TAIL one further, onto a slot that still holds an old record (OWN = 0). The
    channel halts when HEAD reaches it, not when it is prefetched (R6)."""
    env = FdmEnv(dut, test_seed(8802), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (2, 80), "r_latency": (2, 150), "ar_stall": 0.3,
                           "aw_stall": 0.2, "w_stall": 0.2})
    await env.start()
    cfg, rng = env.cfg, env.rng
    valid_after = {ch: ch % 3 for ch in range(cfg.num_ch)}
    first_lap = {}
    for ch in range(cfg.num_ch):
        env.set_gaps(ch, rng.choice([0.0, 0.3]))
        await env.setup_channel(ch, ring_log2=2, stall=ch % 2 == 0)
        lengths = [rng.randint(40, 900) for _ in range(4)]
        await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
        first_lap[ch] = lengths
    await Timer(2000, unit="ns")
    firsts = [cocotb.start_soon(send_all(env, ch, [rng.randbytes(n) for n in first_lap[ch][:3]]))
              for ch in range(cfg.num_ch)]
    for task in firsts:
        await task
    await env.wait_settled()
    # second lap: index 3 is still posted; re-post indices 4 .. 4+v-1, poison at 4+v
    tasks = []
    for ch in range(cfg.num_ch):
        v = valid_after[ch]
        lengths = [first_lap[ch][3]] + [rng.randint(40, 900) for _ in range(v)]
        for n in lengths[1:]:
            env.post(ch, env.alloc((n + 3) & ~3, rng.choice(range(0, cfg.beat_bytes, 4))),
                     (n + 3) & ~3)
        env.tail[ch] = (env.tail[ch] + 1) & 0xFFFF   # slot of index 4+v not rewritten
        await env.write_tail(ch)
        # stall policy sends at once, so the poison slot is fetched mid-packet; drop policy
        # waits for the fetch and sends one packet more, which is dropped
        extra = [] if ch % 2 == 0 else [rng.randbytes(32)]
        tasks.append(cocotb.start_soon(send_after(
            env, ch, 0 if ch % 2 == 0 else 2000, [rng.randbytes(n) for n in lengths] + extra)))
    for task in tasks:
        await task
    await env.check()
    early = 0   # channels whose poison slot was read before the last good record was issued
    for ch in range(cfg.num_ch):
        poison = 4 + valid_after[ch]
        await expect_halt(env, ch, Cause.DESC_UNOWNED, poison)
        assert await env.ch_read(ch, "HEAD") == poison
        reads = [a["cycle"] for a in env.mem.ar_log if a["addr"] == slot_addr(env, ch, poison)]
        records = [a["cycle"] for a in env.mem.aw_log if a["addr"] == slot_addr(env, ch, poison - 1)]
        early += bool(reads and records and reads[-1] < records[-1])
    assert early, "stimulus: no poison slot was prefetched ahead of HEAD"


@cocotb.test()
async def record_error_freezes_head(dut):
    """SLVERR on the record write of ring index 3 (channel 0) and DECERR on the first
    record of channel 1: cause, HEAD frozen at that index, later records not trusted (R12)."""
    env = FdmEnv(dut, test_seed(8803), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (2, 60), "aw_stall": 0.3})
    await env.start()
    cfg, rng = env.cfg, env.rng
    plan = {0: (3, "SLVERR", Cause.REC_SLVERR), 1: (0, "DECERR", Cause.REC_DECERR)}
    for ch, (index, resp, _) in plan.items():
        await env.setup_channel(ch, ring_log2=4, stall=False)
        await env.post_buffers(ch, [rng.randint(1, 60) * 4 for _ in range(8)])
        inject(env, slot_addr(env, ch, index), slot_addr(env, ch, index) + 16, resp)
    others = await stream_others(env, set(plan), 8)
    await Timer(2000, unit="ns")
    tasks = [cocotb.start_soon(send_all(env, ch, [rng.randbytes(n) for _, n in env.buffers[ch]]))
             for ch in plan]
    for task in tasks + others:
        await task
    await env.check()
    for ch, (index, _, cause) in plan.items():
        await expect_halt(env, ch, cause, index)
        heads = [await env.ch_read(ch, "HEAD")]
        await send_all(env, ch, [rng.randbytes(32)])
        await Timer(3000, unit="ns")
        heads.append(await env.ch_read(ch, "HEAD"))
        assert heads == [index, index], f"ch{ch}: HEAD {heads}, frozen at {index} expected"


@cocotb.test()
async def rlast_wrong_beat(dut):
    """A descriptor read whose RLAST is on the wrong beat halts the channel with RD_LAST at
    that index; a soft reset then completes and the channel runs again (R13)."""
    env = FdmEnv(dut, test_seed(8804), max_cycles=MAX_CYCLES,
                 mem_args={"r_latency": (2, 30)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    # robot-min reads a descriptor in two beats, so RLAST can also come early
    plan = {0: (2, "missing"), 1: (0, "early" if cfg.beat_bytes < 16 else "missing")}
    for ch, (index, mode) in plan.items():
        await env.setup_channel(ch, ring_log2=3)
        for _ in range(4):
            env.post(ch, env.alloc(256), 256)
        inject(env, slot_addr(env, ch, index), slot_addr(env, ch, index) + 16, "RLAST", "read",
               rlast_mode=mode)
        await env.write_tail(ch)
    await Timer(2000, unit="ns")
    tasks = [cocotb.start_soon(send_all(env, ch, [rng.randbytes(200) for _ in range(index)]))
             for ch, (index, _) in plan.items()]
    for task in tasks:
        await task
    await env.check()
    assert env.mem.faults.get("r_last", 0) >= len(plan), f"RLAST faults {env.mem.faults}"
    for ch, (index, _) in plan.items():
        await expect_halt(env, ch, Cause.RD_LAST, index)
        await soft_reset(env, ch)
        state, cause = await status(env, ch)
        assert (state, cause) == (State.DISABLED, Cause.RD_LAST), \
            f"ch{ch} after soft reset: {state.name} {cause.name}"
        assert await env.ch_read(ch, "ERR_INDEX") == index
        assert await env.ch_read(ch, "HEAD") == 0
    # run again from index 0, clear of the corrupted slot: channel 0 posts only the slots
    # before it, channel 1 (corrupted slot 0) moves its ring
    await env.setup_channel(0, ring_log2=3)
    await setup_at(env, 1, env.ring_base[1] + 0x1000, 3)
    tasks = []
    for ch in plan:
        await env.post_buffers(ch, [256, 256])
        tasks.append(cocotb.start_soon(send_all(env, ch, [rng.randbytes(256) for _ in range(2)])))
    for task in tasks:
        await task
    await env.check()
    # the beats after an early RLAST still belong to a read outstanding by count
    glb, _ = await env.reg_read(REG_GLB_ERR)
    assert glb == 0, f"global error {glb:#x}: every R beat belonged to an outstanding read"


POISON_KINDS = ("rd_slverr", "rd_decerr", "unowned", "zero_len", "addr_align", "len_align",
                "range", "rlast")
POISON_CAUSE = {"rd_slverr": Cause.RD_SLVERR, "rd_decerr": Cause.RD_DECERR,
                "unowned": Cause.DESC_UNOWNED, "zero_len": Cause.DESC_ZERO_LEN,
                "addr_align": Cause.DESC_ALIGN, "len_align": Cause.DESC_ALIGN,
                "range": Cause.DESC_RANGE, "rlast": Cause.RD_LAST}


async def poison_group(dut, group):
    env = FdmEnv(dut, test_seed(8810 + group), max_cycles=MAX_CYCLES,
                 mem_args={"r_latency": (2, 100), "ar_stall": 0.3})
    await env.start()
    cfg, rng = env.cfg, env.rng
    kinds = POISON_KINDS[group * cfg.num_ch:(group + 1) * cfg.num_ch]
    plan = {}
    for ch, kind in enumerate(kinds):
        index = (ch + group) % 4          # valid descriptors before the poison slot
        stall = ch % 2 == 0
        await env.setup_channel(ch, ring_log2=3, stall=stall)
        for _ in range(index):
            env.post(ch, env.alloc(128), 128)
        buf = env.alloc(128)
        top = 1 << cfg.addr_bits
        desc = {"unowned": (buf, 128, False), "zero_len": (buf, 0, True),
                "addr_align": (buf + 2, 124, True), "len_align": (buf, 126, True),
                "range": (top - 64, 128, True)}.get(kind, (buf, 128, True))
        env.post(ch, *desc)
        env.post(ch, env.alloc(128), 128)   # valid, after the poison: never used
        if kind in ("rd_slverr", "rd_decerr"):
            inject(env, slot_addr(env, ch, index), slot_addr(env, ch, index) + 16,
                   kind[3:].upper(), "read")
        elif kind == "rlast":
            inject(env, slot_addr(env, ch, index), slot_addr(env, ch, index) + 16, "RLAST",
                   "read", rlast_mode="early" if cfg.beat_bytes < 16 and ch % 2 else "missing")
        await env.write_tail(ch)
        plan[ch] = (kind, index, stall)
    await Timer(2000, unit="ns")
    tasks = []
    for ch, (kind, index, stall) in plan.items():
        packets = [rng.randbytes(rng.randint(1, 128)) for _ in range(index)]
        if not stall:
            packets.append(rng.randbytes(40))   # after the halt point: dropped
        tasks.append(cocotb.start_soon(send_all(env, ch, packets)))
    for task in tasks:
        await task
    await env.check()
    for ch, (kind, index, _) in plan.items():
        await expect_halt(env, ch, POISON_CAUSE[kind], index)
        assert_no_record(env, ch, [index + 1])
        await soft_reset(env, ch)
    await env.check()


# robot-main covers every kind in one group of eight channels; robot-min needs four
_GROUPS = -(-len(POISON_KINDS) // cfg_from_env().num_ch)


@cocotb.test()
async def poison_slots_0(dut):
    """Descriptor read errors and every reject kind as poison slots behind valid ones."""
    await poison_group(dut, 0)


@cocotb.test(skip=_GROUPS < 2)
async def poison_slots_1(dut):
    await poison_group(dut, 1)


@cocotb.test(skip=_GROUPS < 3)
async def poison_slots_2(dut):
    await poison_group(dut, 2)


@cocotb.test(skip=_GROUPS < 4)
async def poison_slots_3(dut):
    await poison_group(dut, 3)


async def keep_ring_fed(env, ch, lengths, offsets):
    """Driver loop: post a descriptor whenever HEAD frees a slot, never past the ring size."""
    size = 1 << env.ring_log2[ch]
    posted = 0
    while True:
        head = await env.ch_read(ch, "HEAD")
        env.model.observe_head(ch, head)
        if head == len(lengths):
            return
        room = size - ((env.tail[ch] - head) & 0xFFFF)
        if room > 0 and posted < len(lengths):
            for n in lengths[posted:posted + room]:
                env.post(ch, env.alloc((n + 3) & ~3, env.rng.choice(offsets)), (n + 3) & ~3)
            posted = min(len(lengths), posted + room)
            await env.write_tail(ch)
        await Timer(300, unit="ns")


@cocotb.test()
async def tail_overrun_and_small_ring(dut):
    """Channel 0: TAIL - HEAD = 5 on a ring of four halts with RING_OVERRUN and writes
    nothing more (R7). The other channels wrap two- and four-entry rings many times."""
    env = FdmEnv(dut, test_seed(8805), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (2, 50), "r_latency": (2, 50)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    await env.setup_channel(0, ring_log2=2, stall=False)
    await env.post_buffers(0, [256] * 4)
    await Timer(2000, unit="ns")
    await send_all(env, 0, [rng.randbytes(200) for _ in range(2)])
    await env.wait_settled()
    env.tail[0] = 2 + 5
    await env.write_tail(0)
    await wait_state(env, 0, State.HALTED)
    state, cause = await status(env, 0)
    assert cause == Cause.RING_OVERRUN, f"ch0 cause {cause.name}, expected RING_OVERRUN"
    await drops_after_halt(env, 0, 2)
    assert_no_record(env, 0, [2, 3])
    offsets = range(0, cfg.beat_bytes, 4)
    count = 40 if cfg.num_ch > 2 else 60
    tasks = []
    for ch in range(1, min(cfg.num_ch, 4)):
        await env.setup_channel(ch, ring_log2=1 if ch % 2 else 2)
        lengths = [rng.randint(1, 400) for _ in range(count)]
        tasks.append(cocotb.start_soon(keep_ring_fed(env, ch, lengths, offsets)))
        tasks.append(cocotb.start_soon(send_after(env, ch, SETTLE_NS,
                                                  [rng.randbytes(n) for n in lengths])))
    for task in tasks:
        await task
    await env.check()
    for ch in range(1, min(cfg.num_ch, 4)):
        assert await env.ch_read(ch, "HEAD") == count


@cocotb.test()
async def long_packet_on_halted_channel(dut):
    """DECERR halts channel 0 (drop policy) while a packet three FIFOs long is open: the
    core discards its rows so it ends, later packets are dropped and counted, and the
    other channels are unaffected (R11)."""
    env = FdmEnv(dut, test_seed(8806), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (2, 30)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    long_len = 3 * cfg.fifo_bytes
    await env.setup_channel(0, ring_log2=3, stall=False)
    addrs = await env.post_buffers(0, [1024, long_len, 256, 256])
    inject(env, addrs[0] + 512, addrs[0] + 528, "DECERR")
    others = await stream_others(env, {0}, 8 if cfg.num_ch > 2 else 20)
    await Timer(2000, unit="ns")
    await send_all(env, 0, [rng.randbytes(1024), rng.randbytes(long_len)])
    await wait_state(env, 0, State.HALTED)
    await drops_after_halt(env, 0, 3)
    for task in others:
        await task
    await env.check()
    assert env.mem.faults.get("b_decerr"), "stimulus: the DECERR range was never written"
    await expect_halt(env, 0, Cause.DATA_DECERR, 0)
    assert_no_record(env, 0, range(4))


@cocotb.test()
async def error_while_draining(dut):
    """Long write responses. Channel 0: DECERR halts it, a soft reset starts while the next
    packet's SLVERR is still outstanding: the reset completes and DECERR stays the cause.
    Channel 1: the soft reset starts before the packet's DECERR returns: the drain records
    the cause and still completes (R14). Both channels run again afterwards."""
    latency = 1500
    env = FdmEnv(dut, test_seed(8807), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (latency, latency)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    await env.setup_channel(0, ring_log2=3, stall=False, max_burst=512)
    a0, a1 = await env.post_buffers(0, [512, 1024])
    inject(env, a0, a0 + 512, "DECERR")
    inject(env, a1, a1 + 1024, "SLVERR")
    await Timer(2000, unit="ns")
    await send_all(env, 0, [rng.randbytes(512), rng.randbytes(1024)])
    await wait_state(env, 0, State.HALTED)
    await request_soft_reset(env, 0)
    await wait_state(env, 0, State.DRAINING, timeout_ns=1000)   # writes still outstanding
    drain_cycle = env.mem.cycle
    await wait_soft_reset(env, 0)
    slverr = [b for b in env.mem.b_log if b["id"] == 0 and b["resp"] == 2]
    assert slverr and slverr[0]["cycle"] > drain_cycle, \
        f"stimulus: SLVERR B at {[b['cycle'] for b in slverr]}, drain seen at {drain_cycle}"
    state, cause = await status(env, 0)
    assert (state, cause) == (State.DISABLED, Cause.DATA_DECERR), \
        f"ch0 after reset: {state.name} {cause.name}, DISABLED DATA_DECERR expected"
    assert await env.ch_read(0, "ERR_INDEX") == 0

    if cfg.num_ch > 1:
        await env.setup_channel(1, ring_log2=3, stall=False, max_burst=256)
        (a2,) = await env.post_buffers(1, [1024])
        inject(env, a2, a2 + 1024, "DECERR")
        await Timer(2000, unit="ns")
        await send_all(env, 1, [rng.randbytes(1024)])
        state, _ = await status(env, 1)
        assert state == State.RUNNING, f"ch1 {state.name} before its first B returned"
        await request_soft_reset(env, 1)
        await wait_state(env, 1, State.DRAINING, timeout_ns=1000)
        drain_cycle = env.mem.cycle
        await wait_soft_reset(env, 1)
        decerr = [b for b in env.mem.b_log if b["id"] == 1 and b["resp"] == 3]
        assert decerr and decerr[0]["cycle"] > drain_cycle, \
            f"stimulus: DECERR B at {[b['cycle'] for b in decerr]}, reset asked at {drain_cycle}"
        state, cause = await status(env, 1)
        assert (state, cause) == (State.DISABLED, Cause.DATA_DECERR), \
            f"ch1 after reset: {state.name} {cause.name}, DISABLED DATA_DECERR expected"
        assert await env.ch_read(1, "ERR_INDEX") == 0

    env.mem.set_latency(b=(2, 20))
    tasks = []
    for ch in range(min(cfg.num_ch, 2)):
        await env.setup_channel(ch, ring_log2=3)
        await env.post_buffers(ch, [300, 300])
        tasks.append(cocotb.start_soon(send_all(env, ch, [rng.randbytes(300)] * 2)))
    for task in tasks:
        await task
    await env.check()


@cocotb.test()
async def ring_at_top_of_address_space(dut):
    """A ring that ends exactly at the top of the address space (32 bytes below it,
    RING_LOG2 = 1) is accepted and works over two laps. A ring 16 bytes below the top with
    RING_LOG2 = 1, whose slot 1 would wrap to address 0: the enable write gets ERR and
    changes nothing; the channel stays DISABLED with no AR and no AW."""
    env = FdmEnv(dut, test_seed(8810), max_cycles=MAX_CYCLES)
    await env.start()
    cfg, rng = env.cfg, env.rng
    top = 1 << cfg.addr_bits
    good, refused = 0, cfg.num_ch - 1

    await setup_at(env, good, top - 32, ring_log2=1)
    for lap in range(2):
        lengths = [rng.randint(16, 900) for _ in range(2)]
        await env.post_buffers(good, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
        await Timer(SETTLE_NS, unit="ns")
        await send_all(env, good, [rng.randbytes(n) for n in lengths])
        await env.wait_settled()
    await env.check()
    assert env.model.head(good) == 4, f"stimulus: model HEAD {env.model.head(good)}"
    rec_addrs = {aw["addr"] for aw in env.mem.aw_log if aw["id"] == good and aw["addr"] >= top - 32}
    ar_addrs = [ar["addr"] for ar in env.mem.ar_log if ar["id"] == good]
    assert rec_addrs == {top - 32, top - 16}, f"records at {sorted(map(hex, rec_addrs))}"
    assert set(ar_addrs) == {top - 32, top - 16}, f"descriptor reads at {sorted(map(hex, ar_addrs))}"

    # Refused rings. The first is the wrapping case itself; it posts no descriptor, as its
    # slot 0 is the good ring's slot 1. The second (64 bytes below the top, 8 slots) has a
    # descriptor and TAIL posted, so a wrongly accepted enable would also fetch.
    await env.setup_channel(refused, ring_log2=1, enable=False)
    for base, ring_log2, posted in ((top - 16, 1, False), (top - 64, 3, True)):
        env.ring_base[refused] = base
        env.ring_log2[refused] = ring_log2
        await env.ch_write(refused, "RING_BASE_LO", base & 0xFFFF_FFFF)
        await env.ch_write(refused, "RING_BASE_HI", base >> 32)
        await env.ch_write(refused, "RING_LOG2", ring_log2)
        if posted:
            env.post(refused, env.alloc(256), 256)
            await env.write_tail(refused)
        aws, ars = len(env.mem.aw_log), len(env.mem.ar_log)
        ctrl = env.ctrl[refused] | CTRL_ENABLE
        await env.ch_write(refused, "CTRL", ctrl, check=False)   # ERR as the model says, or fails
        await Timer(2000, unit="ns")
        assert not await env.ch_read(refused, "CTRL") & CTRL_ENABLE, \
            f"ring at {base:#x}: refused enable reads 1"
        assert (await status(env, refused))[0] == State.DISABLED
        started = [e for e in env.mem.aw_log[aws:] + env.mem.ar_log[ars:] if e["id"] == refused]
        assert not started, f"ch{refused}: AW or AR after a refused enable: {started[:2]}"
    await env.check()


@cocotb.test()
async def data_error_index_after_soft_reset(dut):
    """Three packets, a soft reset, then DECERR on the second packet after it: ERR_INDEX is
    that packet's ring index counted from 0 again, as HEAD restarts with the flush (R17)."""
    env = FdmEnv(dut, test_seed(8811), max_cycles=MAX_CYCLES, mem_args={"b_latency": (2, 20)})
    await env.start()
    rng = env.rng
    await env.setup_channel(0, ring_log2=3, stall=False)
    await env.post_buffers(0, [256] * 3)
    await Timer(2000, unit="ns")
    await send_all(env, 0, [rng.randbytes(256) for _ in range(3)])
    await env.wait_settled()
    await soft_reset(env, 0)
    await env.setup_channel(0, ring_log2=3, stall=False)
    addrs = await env.post_buffers(0, [256] * 3)
    inject(env, addrs[1], addrs[1] + 256, "DECERR")
    await Timer(2000, unit="ns")
    await send_all(env, 0, [rng.randbytes(256) for _ in range(3)])
    await wait_state(env, 0, State.HALTED)
    await env.check()
    assert env.mem.faults.get("b_decerr"), "stimulus: the DECERR range was never written"
    await expect_halt(env, 0, Cause.DATA_DECERR, 1)
