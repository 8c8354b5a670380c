"""Directed packet-path cases from design reviews: aresetn mid-packet, a good packet's record
beside the next packet's DECERR, record latency under slot pressure, and RUNT_MIN above the
buffer length. Expected memory, records, HEAD, state and counters come from the model."""
import cocotb
from cocotb.triggers import RisingEdge, Timer, with_timeout

from fdm_cfg import CTRL_ENABLE, CTRL_STALL, CTRL_WEIGHT_LSB, DEF_WEIGHT, Cause, Flag, State
from fdm_env import (RING_REGION, RING_STRIDE, FdmEnv, assert_no_record, slot_addr, status,
                     test_seed)

MAX_CYCLES = 150_000     # a hang fails well inside the time budget
FETCH_NS = 3000          # posted descriptors reach the prefetch slots well within this
SETTLE_NS = 1000         # control snapshots reach the stream side well within this
POLL_NS = 200
LATENCY_TARGET = 64      # record AW within 64 aclk cycles of the packet's last data B


# ---------------------------------------------------------------------- helpers

def inject(env, lo, hi, resp):
    """The same write error on the memory and in the model."""
    env.model.error_range(lo, hi, resp)
    env.mem.error_range(lo, hi, resp)


async def send_all(env, ch, packets, timeout_ns=150_000):
    """Queue the packets and wait until the last has left the source."""
    for data in packets:
        await env.send(ch, data)
    await with_timeout(env.sources[ch].wait(), timeout_ns, "ns")


async def wait_head(env, ch, timeout_ns=30_000):
    """Wait until HEAD reads the model's value: every packet fed so far completed. HEAD
    past the model fails at once."""
    waited = 0
    while True:
        head = await env.ch_read(ch, "HEAD")
        want = env.model.head(ch)
        if head == want:
            env.model.observe_head(ch, head)
            return
        assert not 0 < (head - want) & 0xFFFF < 0x8000, f"ch{ch} HEAD {head}, model {want}"
        assert waited < timeout_ns, f"ch{ch} HEAD {head}, model {want}"
        await Timer(POLL_NS * 2, unit="ns")
        waited += POLL_NS * 2


async def setup_ring_at(env, ch, base, ring_log2, stall):
    """Ring registers at base, then enable; TAIL restarts at 0."""
    env.ring_base[ch] = base
    env.ring_log2[ch] = ring_log2
    env.tail[ch] = 0
    env.buffers[ch] = []
    await env.ch_write(ch, "RING_BASE_LO", base & 0xFFFF_FFFF)
    await env.ch_write(ch, "RING_BASE_HI", base >> 32)
    await env.ch_write(ch, "RING_LOG2", ring_log2)
    env.ctrl[ch] = CTRL_ENABLE | (CTRL_STALL if stall else 0) | DEF_WEIGHT << CTRL_WEIGHT_LSB
    await env.ch_write(ch, "CTRL", env.ctrl[ch], check=False)


async def stream_others(env, skip, count, ring_log2=5):
    """Clean traffic on every channel not in skip; returns the sender tasks."""
    cfg, rng = env.cfg, env.rng
    tasks = []
    for ch in range(cfg.num_ch):
        if ch in skip:
            continue
        lengths = [rng.choice([rng.randint(1, 64), rng.randint(64, 900)]) for _ in range(count)]
        if ch not in env.ring_base:
            await env.setup_channel(ch, ring_log2=ring_log2)
        await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
        tasks.append(cocotb.start_soon(send_all(env, ch, [rng.randbytes(n) for n in lengths])))
    return tasks


# ------------------------------------------------------- 1: aresetn mid-packet

CUT_BYTES = 1500
CUT_AT = 700


async def block_reset_mid_packet(dut, seed, stall, pause_remainder):
    """A 1,500-byte packet is CUT_AT bytes in when aresetn pulses; s_rstn stays high and
    the source goes on. The block reset discards the rest of the packet (no memory write,
    no status, no descriptor, no count); software re-programs the ring and enables, and
    later packets land as the model says. pause_remainder: TVALID stays low from the cut
    until the channel is enabled again with buffers posted and fetched."""
    env = FdmEnv(dut, test_seed(seed), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (20, 60)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    ch = 0
    await env.setup_channel(ch, ring_log2=4, stall=stall)
    await env.post_buffers(ch, [256, 256, CUT_BYTES])
    await Timer(FETCH_NS, unit="ns")
    await send_all(env, ch, [rng.randbytes(100), rng.randbytes(256)])
    await env.wait_settled()
    cut_addr = env.buffers[ch][2][0]

    # The input monitor reports the cut packet at its TLAST; the model must not see it,
    # since the block reset discards it whole.
    monitor = env.monitors[ch]
    swallowed = []

    def swallow(_, pkt):
        swallowed.append(pkt)
        monitor.callback = env._on_packet

    monitor.callback = swallow
    src = env.sources[ch]
    await env.send(ch, rng.randbytes(CUT_BYTES))
    clk = getattr(dut, f"s{ch}_clk")
    while len(monitor.data) < CUT_AT:
        await RisingEdge(clk)
    if pause_remainder:
        src.pause = True
    cut_aws = sum(1 for aw in env.mem.aw_log if cut_addr - 16 <= aw["addr"] < cut_addr + CUT_BYTES)
    cocotb.log.info("aresetn at %d bytes of the packet, %d of its bursts issued",
                    len(monitor.data), cut_aws)
    env.model.block_reset()
    env.model.image.forget(cut_addr, cut_addr + CUT_BYTES)  # bursts before the reset: timing
    await env.pulse_aresetn()
    reset_cycle = env.mem.cycle
    await Timer(int(env.slowest_ns() * 6), unit="ns")

    # Reset values as the specification gives them: enable and TAIL cleared, stall kept.
    ctrl = await env.ch_read(ch, "CTRL")
    assert ctrl & CTRL_ENABLE == 0, f"CTRL {ctrl:#x}: enable survived aresetn"
    assert bool(ctrl & CTRL_STALL) == stall, f"CTRL {ctrl:#x}: stall {stall} not kept"
    for name in ("TAIL", "HEAD", "CNT_DROP_NODESC", "CNT_DROP_RUNT", "CNT_TRUNC"):
        value = await env.ch_read(ch, name)
        assert value == 0, f"{name} {value} after aresetn, expected 0"
    state, cause = await status(env, ch)
    assert state == State.DISABLED, f"state {state.name} ({cause.name}) after aresetn"

    # Re-program a new ring (the old one keeps its records and the cut packet's descriptor).
    await setup_ring_at(env, ch, RING_REGION + RING_STRIDE * ch + 0x1000, 4, stall)
    lengths = [rng.randint(16, 1200) for _ in range(6)]
    await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
    if pause_remainder:
        await Timer(FETCH_NS, unit="ns")
        assert monitor.open and not swallowed, "stimulus: the cut packet ended during the pause"
        src.pause = False
    await with_timeout(src.wait(), 50_000, "ns")
    assert len(swallowed) == 1 and len(swallowed[0].data) == CUT_BYTES, \
        f"stimulus: monitor reported {[len(p.data) for p in swallowed]} for the cut packet"
    await send_all(env, ch, [rng.randbytes(n) for n in lengths])
    await env.check()
    await env.check_counters(ch, "after the block reset")
    late = [aw for aw in env.mem.aw_log if aw["cycle"] > reset_cycle
            and cut_addr - cfg.beat_bytes < aw["addr"] < cut_addr + CUT_BYTES]
    assert not late, f"the cut packet's buffer was written after aresetn: {late[:3]}"
    old_slot = RING_REGION + RING_STRIDE * ch + 16 * 2
    want = bytes(env.backdoor[a] for a in range(old_slot, old_slot + 16))
    assert env.mem.read(old_slot, 16) == want, "the cut packet's ring slot got a record"
    assert await env.ch_read(ch, "HEAD") == len(lengths)


@cocotb.test()
async def block_reset_mid_packet_drop(dut):
    await block_reset_mid_packet(dut, 9601, stall=False, pause_remainder=False)


@cocotb.test()
async def block_reset_mid_packet_stall(dut):
    await block_reset_mid_packet(dut, 9602, stall=True, pause_remainder=False)


@cocotb.test()
async def block_reset_remainder_after_rearm_drop(dut):
    await block_reset_mid_packet(dut, 9603, stall=False, pause_remainder=True)


@cocotb.test()
async def block_reset_remainder_after_rearm_stall(dut):
    await block_reset_mid_packet(dut, 9604, stall=True, pause_remainder=True)


# ------------------------------------- 2: good record beside the next packet's DECERR

B_LATENCY = 40
B_GAP_MAX = 4            # "one to a few cycles"


async def expect_halt(env, ch, cause, err_index):
    state, got = await status(env, ch)
    assert state == State.HALTED, f"ch{ch}: state {state.name}, expected HALTED"
    assert got == cause, f"ch{ch}: cause {got.name}, expected {cause.name}"
    index = await env.ch_read(ch, "ERR_INDEX")
    assert index == err_index, f"ch{ch}: ERR_INDEX {index}, expected {err_index}"
    assert env.model.cause(ch) == cause and env.model.err_index(ch) == err_index, \
        f"ch{ch}: model gives {env.model.cause(ch)!r} at {env.model.err_index(ch)}"


def write_of(env, ch, lo, hi):
    """(AW entry, B entry) of the one write of ch whose address is in [lo, hi)."""
    b_of = {b["aw"]: b for b in env.mem.b_log if b["aw"] is not None}
    hits = [(aw, b_of.get(k)) for k, aw in enumerate(env.mem.aw_log)
            if aw["id"] == ch and lo <= aw["addr"] < hi]
    assert len(hits) == 1, f"ch{ch}: {len(hits)} writes to [{lo:#x}, {hi:#x})"
    return hits[0]


@cocotb.test()
async def good_record_beside_next_decerr(dut):
    """Packets n and n+1 of channel 0 are one beat each, in adjacent ring entries, n+1's
    buffer in a DECERR range. AWREADY is held until both bursts are granted, so with a
    fixed B latency n's OKAY and n+1's DECERR return a cycle or so apart, before n's record
    can have issued. n's record still issues and HEAD passes it; the channel halts with
    DATA_DECERR at n+1 and writes no record for n+1 or n+2. The other channels run on."""
    env = FdmEnv(dut, test_seed(9611), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (B_LATENCY, B_LATENCY)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    ch, n, length = 0, 2, cfg.beat_bytes
    count = 6 if cfg.num_ch > 2 else 16
    await env.setup_channel(ch, ring_log2=4, stall=True)
    addrs = await env.post_buffers(ch, [length] * (n + 3))
    inject(env, addrs[n + 1], addrs[n + 1] + length, "DECERR")
    first = await stream_others(env, {ch}, count)
    await Timer(FETCH_NS, unit="ns")
    await send_all(env, ch, [rng.randbytes(length) for _ in range(n)])
    for task in first:
        await task
    await env.wait_settled()       # the bus is quiet: nothing comes between n and n+1

    env.mem.set_backpressure(aw=1.0)
    await send_all(env, ch, [rng.randbytes(length) for _ in range(3)])   # n, n+1, n+2
    await Timer(SETTLE_NS, unit="ns")   # the three bursts granted behind the held AW
    second = await stream_others(env, {ch}, count)
    env.mem.set_backpressure(aw=0.0)
    for task in second:
        await task
    await env.check()

    _, b_good = write_of(env, ch, addrs[n], addrs[n] + length)
    _, b_bad = write_of(env, ch, addrs[n + 1], addrs[n + 1] + length)
    rec_aw = [aw for aw in env.mem.aw_log if aw["addr"] == slot_addr(env, ch, n)]
    cocotb.log.info("packet %d B at %d (resp %d), packet %d B at %d (resp %d), record %d "
                    "AWVALID at %s", n, b_good["cycle"], b_good["resp"], n + 1, b_bad["cycle"],
                    b_bad["resp"], n, [aw["cycle_valid"] for aw in rec_aw])
    assert b_good["resp"] == 0 and b_bad["resp"] == 3, "stimulus: responses not OKAY, DECERR"
    gap = b_bad["cycle"] - b_good["cycle"]
    assert 1 <= gap <= B_GAP_MAX, f"stimulus: the two Bs {gap} cycles apart"
    assert len(rec_aw) == 1, f"record of packet {n}: {len(rec_aw)} AWs"
    assert rec_aw[0]["cycle_valid"] >= b_bad["cycle"], \
        "stimulus: the record issued before the DECERR returned"
    await expect_halt(env, ch, Cause.DATA_DECERR, n + 1)
    head = await env.ch_read(ch, "HEAD")
    assert head == n + 1, f"HEAD {head}, expected {n + 1}"
    assert_no_record(env, ch, range(n + 1, n + 3))
    assert [r["index"] for r in env.model.records(ch)] == list(range(n + 1))


# --------------------------------------------- 3: record latency under slot pressure

def data_peak(env):
    """Most data writes (not records) on the bus at once: AW handshake to B."""
    rec = [env.record_region(ch) for ch in env.ring_base]
    is_data = [not any(lo <= aw["addr"] < hi for lo, hi in rec) for aw in env.mem.aw_log]
    events = [(aw["cycle"], 1) for k, aw in enumerate(env.mem.aw_log) if is_data[k]]
    events += [(b["cycle"], -1) for b in env.mem.b_log if b["aw"] is not None and is_data[b["aw"]]]
    level = peak = 0
    for _, step in sorted(events, key=lambda e: (e[0], e[1])):   # B before AW in one cycle
        level += step
        peak = max(peak, level)
    return peak


async def slot_pressure(dut, seed, b_latency, lengths_of, offsets_of, hold_ns):
    """Every channel streams short single-burst packets, stall policy, records due while
    data bursts wait for slots. hold_ns: AWREADY held that long at the start so every data
    slot is granted and more bursts wait on every channel; their Bs then return in
    successive cycles. Every record's AWVALID must follow its last data B within 64."""
    env = FdmEnv(dut, test_seed(seed), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": b_latency}, bus_log=True)
    await env.start()
    cfg, rng = env.cfg, env.rng
    count = 12 if cfg.num_ch > 2 else 32
    data_slots = cfg.wr_slots   # records take no slot of their own
    plans = {}
    for ch in range(cfg.num_ch):
        plans[ch] = lengths_of(env, count)
        await env.setup_channel(ch, ring_log2=6, stall=True)
        for n in plans[ch]:
            env.post(ch, env.alloc((n + 3) & ~3, offsets_of(env)), (n + 3) & ~3)
        await env.write_tail(ch)
    await Timer(FETCH_NS, unit="ns")
    if hold_ns:
        env.mem.set_backpressure(aw=1.0)
    tasks = [cocotb.start_soon(send_all(env, ch, [rng.randbytes(n) for n in plan]))
             for ch, plan in plans.items()]
    if hold_ns:
        await Timer(hold_ns, unit="ns")
        seen = dict(env.packets_seen)
        release = len(env.mem.aw_log)
        env.mem.set_backpressure(aw=0.0)
    for task in tasks:
        await task
    await env.wait_settled()
    lat = sorted(env.log.record_latencies(env))
    peak = data_peak(env)
    records = sum(len(plan) for plan in plans.values())
    cocotb.log.info("record latency under slot pressure cfg=%s records=%d measured=%d max=%s "
                    "median=%s over_target=%d data_in_flight_max=%d of %d target=%d",
                    cfg.name, records, len(lat), lat[-1] if lat else "n/a",
                    lat[len(lat) // 2] if lat else "n/a",
                    sum(1 for v in lat if v > LATENCY_TARGET), peak, data_slots, LATENCY_TARGET)
    await env.check()
    assert peak == data_slots, f"{peak} data writes in flight at most, {data_slots} data slots"
    if hold_ns:
        wave = env.mem.aw_log[release:release + data_slots]
        b_cycle = {b["aw"]: b["cycle"] for b in env.mem.b_log}
        wave_b = [b_cycle[k] for k in range(release, release + data_slots)]
        assert all(b - a == 1 for a, b in zip(wave_b, wave_b[1:])), \
            f"stimulus: the first wave's Bs at {wave_b}, not in successive cycles"
        for ch in plans:
            granted = sum(1 for aw in wave if aw["id"] == ch)
            assert seen[ch] > granted, \
                f"stimulus: ch{ch} had {seen[ch]} packets in, {granted} granted: none waiting"
    assert len(lat) == records, f"{len(lat)} record latencies measured of {records} records"
    assert lat[-1] <= LATENCY_TARGET, \
        f"record AW {lat[-1]} cycles after the last data B, target {LATENCY_TARGET}"


@cocotb.test()
async def record_latency_all_slots_taken(dut):
    """One-beat packets, fixed 100-cycle B latency."""
    await slot_pressure(dut, 9621, (100, 100),
                        lambda env, count: [env.cfg.beat_bytes] * count,
                        lambda env: 0, hold_ns=1000)


@cocotb.test()
async def record_latency_slot_pressure_random(dut):
    """Mixed short packets at random offsets, B latency 80-120, no READY back-pressure."""
    def lengths(env, count):
        beat = env.cfg.beat_bytes
        return [env.rng.choice([env.rng.randint(1, beat), env.rng.randint(beat, 4 * beat)])
                for _ in range(count)]

    await slot_pressure(dut, 9622, (80, 120), lengths,
                        lambda env: env.rng.choice(range(0, env.cfg.beat_bytes, 4)), hold_ns=0)


# ------------------------------------------- 4: RUNT_MIN above the buffer length

RUNT_MIN = 128
SHORT_BUF = 64


async def runt_step(env, ch, nbytes, want_head, want_drop_runt):
    """One packet, then HEAD, counters and the newest record against the model."""
    where = f"after the {nbytes}-byte packet"
    await send_all(env, ch, [env.rng.randbytes(nbytes)])
    assert env.model.head(ch) == want_head and \
        env.model.counters(ch)["DROP_RUNT"] == want_drop_runt, \
        f"{where}: model HEAD {env.model.head(ch)} counters {env.model.counters(ch)}"
    await Timer(SETTLE_NS, unit="ns")
    await wait_head(env, ch)
    await env.check_counters(ch, where)
    rec = env.model.records(ch)[-1]
    raw = env.mem.read(slot_addr(env, ch, rec["index"]), 16)
    want = env.model.record_bytes(rec["ts"], rec["bytes"], rec["flags"])
    assert raw == want, f"{where}: record {rec['index']} {raw.hex()}, model {want.hex()}"


async def runt_min_above_buffer(dut, seed, sizes):
    """RUNT_MIN 128, 64-byte buffers: RUNT_MIN is compared with every kept byte the packet
    brought, truncated ones included. At or above it the packet lands truncated with TRUNC;
    below it the packet is a runt that keeps its descriptor and still counts TRUNC. Then
    normal traffic: no hang, every packet lands."""
    env = FdmEnv(dut, test_seed(seed), max_cycles=MAX_CYCLES)
    await env.start()
    cfg, rng = env.cfg, env.rng
    ch = cfg.num_ch - 1
    offsets = range(0, cfg.beat_bytes, 4)
    await env.setup_channel(ch, ring_log2=5, stall=True, runt_min=RUNT_MIN)
    await env.post_buffers(ch, [SHORT_BUF] * 4, offsets)
    await Timer(FETCH_NS, unit="ns")
    head = runts = 0
    for nbytes in sizes:
        if nbytes >= RUNT_MIN:
            head += 1
        else:
            runts += 1
        await runt_step(env, ch, nbytes, head, runts)
    assert all(r["bytes"] == SHORT_BUF and r["flags"] == Flag.TRUNC
               for r in env.model.records(ch))

    buffers = [rng.choice([SHORT_BUF, 256, 1024]) for _ in range(10)]
    await env.post_buffers(ch, buffers, offsets)
    await Timer(FETCH_NS, unit="ns")
    packets = [rng.randint(RUNT_MIN, 900) for _ in buffers]
    for k, nbytes in ((2, 0), (5, 50), (7, RUNT_MIN - 1)):   # runts among them
        packets.insert(k, nbytes)
    await send_all(env, ch, [rng.randbytes(n) for n in packets])
    await env.check()
    await env.check_counters(ch, "end")
    assert await env.ch_read(ch, "HEAD") == head + len(buffers)


@cocotb.test()
async def runt_min_above_buffer_length(dut):
    """1,000 bytes lands (64, TRUNC); 100 is a runt and the 128-byte packet takes its
    buffer; 127 is a runt."""
    await runt_min_above_buffer(dut, 9631, (1000, 100, RUNT_MIN, RUNT_MIN - 1))


@cocotb.test()
async def runt_min_above_buffer_length_127(dut):
    """The same without the 100-byte runt, so the 127-byte case is seen on its own."""
    await runt_min_above_buffer(dut, 9632, (1000, RUNT_MIN, RUNT_MIN - 1))
