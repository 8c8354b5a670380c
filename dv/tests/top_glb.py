"""Stray B and R responses (GLB_ERR, nothing else disturbed, no slot lost), also while another
channel drains a soft reset or while its own write waits for AWREADY, and R beats of two IDs
interleaved inside their bursts, at the top level against the model."""
import cocotb
from cocotb.triggers import RisingEdge, Timer, with_timeout

from fdm_cfg import CTRL_SOFT_RESET, REG_GLB_ERR, Cause, State
from fdm_env import (BUF_REGION, FdmEnv, assert_no_record, cfg_from_env, status, test_seed,
                     to_int)
from fdm_model import FdmModel


MAX_CYCLES = 150_000
SETTLE_NS = 1000          # the stall policy reaches the stream side through a snapshot
GLB_UNEXP_B = 1 << 0
GLB_UNEXP_R = 1 << 1
BOGUS_BUF = BUF_REGION + 0x80_0000   # never allocated: a write there is outside every buffer


class ReadTrack:
    """AR and R handshakes per aclk: beats owed per ID, every R beat in order, and beats
    on an ID that owed none (with what the other IDs owed at that moment)."""

    def __init__(self, dut):
        self.dut = dut
        self.owed = {}
        self.beats = []    # (id, last)
        self.stray = []    # (id, {other id: beats owed})
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.aclk)
        while True:
            await edge
            if to_int(dut.aresetn.value) != 1:
                self.owed.clear()
                continue
            # R before AR: a beat can never answer an AR taken in the same cycle
            if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1:
                rid = int(dut.m_axi_rid.value)
                self.beats.append((rid, int(dut.m_axi_rlast.value)))
                if self.owed.get(rid, 0):
                    self.owed[rid] -= 1
                else:
                    self.stray.append((rid, {i: n for i, n in self.owed.items() if n}))
            if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1:
                arid = int(dut.m_axi_arid.value)
                self.owed[arid] = self.owed.get(arid, 0) + int(dut.m_axi_arlen.value) + 1

    def interleaved(self):
        """Two-beat bursts of two IDs sent as a0 b0 a1 b1."""
        count = 0
        for k in range(len(self.beats) - 3):
            (a0, l0), (b0, l1), (a1, l2), (b1, l3) = self.beats[k:k + 4]
            if a0 == a1 != b0 == b1 and (l0, l1, l2, l3) == (0, 0, 1, 1):
                count += 1
        return count


async def glb_err(env):
    value, err = await env.reg_read(REG_GLB_ERR)
    assert not err, "GLB_ERR read got ERR"
    return value


async def wait_glb_err(env, want, timeout_ns=5000):
    """GLB_ERR crosses from the core by a resampled handshake: poll until it reads want."""
    waited = 0
    while (value := await glb_err(env)) != want:
        assert waited < timeout_ns, f"GLB_ERR {value:#x} after {timeout_ns} ns, {want:#x} expected"
        await Timer(200, unit="ns")
        waited += 200


async def wait_for(dut, condition, what, timeout_cycles=20_000):
    for _ in range(timeout_cycles):
        if condition():
            return
        await RisingEdge(dut.aclk)
    raise AssertionError(f"stimulus: {what} not seen in {timeout_cycles} aclk cycles")


async def send_all(env, ch, packets, timeout_ns=200_000):
    for data in packets:
        await env.send(ch, data)
    await with_timeout(env.sources[ch].wait(), timeout_ns, "ns")


async def post_packets(env, ch, count, max_len=1200, full_rate=False):
    """Post count buffers on a channel that is set up; returns the packets for them."""
    cfg, rng = env.cfg, env.rng
    if full_rate:
        lengths = [rng.randint(1000, 1600) for _ in range(count)]
    else:
        lengths = [rng.choice([rng.randint(1, 64), rng.randint(64, max_len)])
                   for _ in range(count)]
    env.set_gaps(ch, 0.0 if full_rate else rng.choice([0.0, 0.2]))
    await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
    return [rng.randbytes(n) for n in lengths]


async def traffic(env, channels, count, max_len=1200, delay_ns=0, full_rate=False):
    """Post count buffers on each channel and start its packets; returns the sender tasks."""
    plans = {ch: await post_packets(env, ch, count, max_len, full_rate) for ch in channels}
    if delay_ns:
        await Timer(delay_ns, unit="ns")
    return [cocotb.start_soon(send_all(env, ch, packets)) for ch, packets in plans.items()]


async def post_and_prefetch(env, ch, count, reads):
    """Post count (<= the prefetch depth) buffers and wait until their reads are all back."""
    ars = sum(1 for a in env.mem.ar_log if a["id"] == ch)
    packets = await post_packets(env, ch, count)
    await wait_for(env.dut, lambda: sum(1 for a in env.mem.ar_log if a["id"] == ch) == ars + count
                   and not reads.owed.get(ch), f"ch{ch} descriptor reads")
    return packets


def stray_bs(env):
    return [(b["id"], b["resp"]) for b in env.mem.b_log if b["aw"] is None]


def bogus_desc_beat(cfg):
    """First beat of a valid-looking descriptor into an unposted buffer."""
    return int.from_bytes(FdmModel.desc_bytes(BOGUS_BUF, 256)[:cfg.beat_bytes], "little")


async def block_reset_clears(env):
    env.model.block_reset()
    await env.pulse_aresetn()
    await wait_glb_err(env, 0)


# ------------------------------------------------------------------------ tests

@cocotb.test()
async def stray_b_response(dut):
    """A B on the ID of an enabled channel with nothing posted, while the others stream,
    then a DECERR B on a channel whose writes have all returned and whose descriptors are
    prefetched: GLB_ERR[0] only, sticky; no channel halts or loses data; both channels
    then run; a full-rate phase with long B latency still fills every data slot and
    completes; aresetn clears the bit."""
    env = FdmEnv(dut, test_seed(9701), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (10, 60), "r_latency": (2, 30), "aw_stall": 0.2})
    await env.start()
    cfg = env.cfg
    reads = ReadTrack(dut)
    idle = cfg.num_ch - 1
    busy = list(range(cfg.num_ch - 1))
    assert await glb_err(env) == 0, "GLB_ERR set before any stray response"
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=5)
    tasks = await traffic(env, busy, 6 if cfg.num_ch > 2 else 16, delay_ns=SETTLE_NS)

    # writes of the busy channels in flight when the stray B goes out
    await wait_for(dut, lambda: env.mem.in_flight >= 2, "two writes in flight")
    env.mem.stray_b(idle)
    await wait_for(dut, lambda: stray_bs(env), "stray B handshake")
    assert stray_bs(env) == [(idle, 0)], f"unanswered Bs {stray_bs(env)}"
    assert not all(task.done() for task in tasks), "stimulus: traffic over before the stray B"
    await wait_glb_err(env, GLB_UNEXP_B)
    for task in tasks:
        await task
    await env.check()

    # channel 0: every write back, four descriptors prefetched and no packet yet; the
    # idle channel runs
    packets = await post_and_prefetch(env, 0, cfg.prefetch, reads)
    tasks = await traffic(env, [idle] + busy[1:], 4 if cfg.num_ch > 2 else 10)
    await wait_for(dut, lambda: env.mem.in_flight >= 1, "a write in flight")
    env.mem.stray_b(0, "DECERR")
    await wait_for(dut, lambda: len(stray_bs(env)) == 2, "second stray B handshake")
    assert stray_bs(env) == [(idle, 0), (0, 3)], f"unanswered Bs {stray_bs(env)}"
    tasks.append(cocotb.start_soon(send_all(env, 0, packets)))
    for task in tasks:
        await task
    await env.check()
    assert env.packets_seen[idle] == (4 if cfg.num_ch > 2 else 10)
    assert await glb_err(env) == GLB_UNEXP_B, "GLB_ERR not sticky"

    # full rate with B latency past the slot cover: every data slot must still be usable,
    # and never more than the slots
    env.mem.set_latency(b=(300, 400))
    env.mem.max_in_flight = env.mem.in_flight
    tasks = await traffic(env, range(cfg.num_ch), 6 if cfg.num_ch > 2 else 12, full_rate=True)
    for task in tasks:
        await task
    await env.check()
    data_slots = cfg.wr_slots   # records take no slot of their own
    cocotb.log.info("full rate: writes in flight peaked at %d of %d slots",
                    env.mem.max_in_flight, cfg.wr_slots)
    assert data_slots <= env.mem.max_in_flight <= cfg.wr_slots, \
        f"writes in flight peaked at {env.mem.max_in_flight}, {data_slots}..{cfg.wr_slots} expected"
    assert stray_bs(env) == [(idle, 0), (0, 3)], f"unanswered Bs {stray_bs(env)}"
    assert await glb_err(env) == GLB_UNEXP_B, "GLB_ERR not sticky"
    await block_reset_clears(env)


@cocotb.test()
async def stray_r_response(dut):
    """An R beat on the ID of an enabled channel with nothing posted, among the others'
    descriptor reads, then an SLVERR beat on a channel with four descriptors prefetched
    and every read back; both carry a valid-looking descriptor into an unposted buffer:
    GLB_ERR[1] only, sticky; descriptors decode, nothing halts, nothing is written outside
    posted buffers."""
    env = FdmEnv(dut, test_seed(9702), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (2, 40), "r_latency": (20, 60), "ar_stall": 0.2})
    await env.start()
    cfg = env.cfg
    reads = ReadTrack(dut)
    idle = cfg.num_ch - 1
    busy = list(range(cfg.num_ch - 1))
    beat = bogus_desc_beat(cfg)
    assert await glb_err(env) == 0, "GLB_ERR set before any stray response"
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=5)
    tasks = await traffic(env, busy, 6 if cfg.num_ch > 2 else 16, delay_ns=SETTLE_NS)

    # the first descriptor reads are outstanding; the stray beat lands among their beats
    await wait_for(dut, lambda: any(reads.owed.values()), "a descriptor read outstanding")
    env.mem.stray_r(idle, beat)
    await wait_for(dut, lambda: reads.stray, "stray R handshake")
    (rid, others), = reads.stray
    assert rid == idle, f"unanswered R beat on ID {rid}"
    assert others, "stimulus: no other read outstanding when the stray R went out"
    await wait_glb_err(env, GLB_UNEXP_R)
    for task in tasks:
        await task
    await env.check()

    # channel 0: four descriptors prefetched, every read back, no packet yet; the idle
    # channel fetches and runs
    packets = await post_and_prefetch(env, 0, cfg.prefetch, reads)
    tasks = await traffic(env, [idle] + busy[1:], 4 if cfg.num_ch > 2 else 10)
    await wait_for(dut, lambda: any(reads.owed.values()), "a descriptor read outstanding")
    assert not reads.owed.get(0), "stimulus: channel 0 has a read outstanding"
    env.mem.stray_r(0, beat, "SLVERR")
    await wait_for(dut, lambda: len(reads.stray) == 2, "second stray R handshake")
    assert reads.stray[1][0] == 0, f"unanswered R beats {reads.stray}"
    tasks.append(cocotb.start_soon(send_all(env, 0, packets)))
    for task in tasks:
        await task
    await env.check()
    assert await glb_err(env) == GLB_UNEXP_R, "GLB_ERR not sticky"

    # every channel again: later reads, channel 0's included, still decode
    tasks = await traffic(env, range(cfg.num_ch), 6 if cfg.num_ch > 2 else 12)
    for task in tasks:
        await task
    await env.check()
    assert len(reads.stray) == 2, f"unanswered R beats {reads.stray}"
    assert await glb_err(env) == GLB_UNEXP_R, "GLB_ERR not sticky"
    await block_reset_clears(env)


@cocotb.test(skip=cfg_from_env().beat_bytes >= 16)
async def r_interleaved_beats(dut):
    """robot-min reads a descriptor in two beats: the memory holds whole read bursts and
    sends the beats of the two channels' bursts alternately. Every descriptor decodes and
    everything completes as the model says; no beat counts as unexpected."""
    env = FdmEnv(dut, test_seed(9703), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (2, 40), "r_latency": (2, 40)})
    await env.start()
    cfg = env.cfg
    stage = env.mem.interleave_r(hold=150)
    reads = ReadTrack(dut)
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=4)
    for _ in range(2):   # two rounds, so later fetches pair up too, not only the first four
        tasks = await traffic(env, range(cfg.num_ch), 14, max_len=600, delay_ns=SETTLE_NS)
        for task in tasks:
            await task
        await env.check()
    total = 2 * 14 * cfg.num_ch
    assert sum(env.model.head(ch) for ch in range(cfg.num_ch)) == total
    assert not reads.stray, f"R beats on an ID owing none: {reads.stray}"
    seen = reads.interleaved()
    assert stage.pairs >= 8 and seen >= stage.pairs, \
        f"stimulus: {stage.pairs} burst pairs interleaved by the memory, {seen} seen on the bus"
    cocotb.log.info("interleaved pairs %d, bursts alone %d", stage.pairs, stage.alone)
    assert await glb_err(env) == 0, "GLB_ERR set by interleaved beats"


# ------------------------------------------------------- stray responses in a drain

DRAIN_CH = 0
DRAIN_B_LATENCY = (500, 700)   # channel 0's writes outlive its request by a good margin


class BusTrack:
    """AW, B, AR and R handshakes per aclk, with this sampler's own cycle count."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.aw = []    # (cycle, id)
        self.b = []     # (cycle, id)
        self.ar = []    # (cycle, id, addr)
        self.r = []     # (cycle, id, last)
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.aclk)
        while True:
            await edge
            self.cycle += 1
            if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1:
                self.aw.append((self.cycle, int(dut.m_axi_awid.value)))
            if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1:
                self.b.append((self.cycle, int(dut.m_axi_bid.value)))
            if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1:
                self.ar.append((self.cycle, int(dut.m_axi_arid.value),
                                int(dut.m_axi_araddr.value)))
            if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1:
                self.r.append((self.cycle, int(dut.m_axi_rid.value), int(dut.m_axi_rlast.value)))

    def writes_open(self, ch, cycle):
        """Writes of ch accepted by the end of cycle and not yet answered."""
        aws = sum(1 for c, i in self.aw if i == ch and c <= cycle)
        bs = sum(1 for c, i in self.b if i == ch and c <= cycle)
        return aws - bs

    def b_cycles(self, ch):
        return [c for c, i in self.b if i == ch]

    def r_cycles(self, ch):
        return [c for c, i, _ in self.r if i == ch]


class StrayBesideB:
    """Sits in front of the memory's B source. When a B of real_id is queued with both the
    B and the R source empty, it queues the stray B behind it ("after") or ahead of it
    ("before") and the stray R so that RVALID comes up with the real BVALID. One B channel
    carries one response a cycle, so the stray B is the adjacent cycle."""

    def __init__(self, env, real_id, stray_id, beat):
        self.env = env
        self.real_id = real_id
        self.stray_id = stray_id
        self.beat = beat
        self.plan = []         # orders still to place; empty until armed
        self.placed = []       # the orders used, as they happened
        self.out = env.mem._b.out
        env.mem._b.out = self  # stray_b() queues through here too and passes straight on

    def __getattr__(self, name):
        return getattr(self.out, name)

    def send_nowait(self, item):
        r_out = self.env.mem._r.out
        if not (self.plan and int(item.bid) == self.real_id and self.out.empty()
                and r_out.empty()):
            self.out.send_nowait(item)
            return
        order = self.plan.pop(0)
        self.placed.append(order)
        if order == "after":
            self.out.send_nowait(item)
            self.env.mem.stray_b(self.stray_id)
            self.env.mem.stray_r(self.stray_id, self.beat)
        else:
            self.env.mem.stray_b(self.stray_id)
            self.out.send_nowait(item)
            cocotb.start_soon(self._r_next_cycle())

    async def _r_next_cycle(self):
        await RisingEdge(self.env.dut.aclk)
        self.env.mem.stray_r(self.stray_id, self.beat)


async def ch_state(env, ch):
    return (await env.ch_read(ch, "STATUS")) & 7


async def wait_draining(env, ch, timeout_ns=2000):
    waited = 0
    while await ch_state(env, ch) != State.DRAINING:
        assert waited < timeout_ns, f"ch{ch} not DRAINING {timeout_ns} ns after the request"
        await Timer(20, unit="ns")
        waited += 20


async def soft_reset_done(env, ch, track, where):
    """Wait for CTRL.soft_reset = 0, then DISABLED with HEAD = TAIL = 0; returns the
    sampler cycle at which it read 0."""
    await env.soft_reset_wait(ch, timeout_ns=50_000)
    done = track.cycle
    regs = {name: await env.ch_read(ch, name) for name in ("CTRL", "STATUS", "HEAD", "TAIL")}
    assert not regs["CTRL"] & CTRL_SOFT_RESET, f"{where}: ch{ch} soft_reset reads 1 again"
    assert (regs["STATUS"] & 7, regs["HEAD"], regs["TAIL"]) == (State.DISABLED, 0, 0), \
        f"{where}: ch{ch} STATUS {regs['STATUS']:#x} HEAD {regs['HEAD']} TAIL {regs['TAIL']}, " \
        "DISABLED, 0, 0 expected"
    return done


async def drain_with_strays(dut, seed, beside_real_b):
    """Channel A (0) is soft reset with writes in flight; a stray B and a stray R (RLAST)
    on the ID of an idle channel with nothing outstanding arrive while A drains. On
    robot-main channel 1 streams meanwhile and one more channel sits idle. Then every
    channel runs, A after re-arming, and the target channel is itself soft reset, which
    finishes only if the strays left its write and read accounting at zero."""
    env = FdmEnv(dut, test_seed(seed), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": DRAIN_B_LATENCY, "r_latency": (2, 30), "aw_stall": 0.1})
    await env.start()
    cfg, rng = env.cfg, env.rng
    track = BusTrack(dut)
    reads = ReadTrack(dut)
    a_ch, b_ch = DRAIN_CH, cfg.num_ch - 1
    busy = [1] if cfg.num_ch > 2 else []
    spare = [cfg.num_ch - 2] if cfg.num_ch > 2 else []   # idle, never a stray's target
    # the target is disabled in one test and enabled with nothing posted in the other
    b_enabled = beside_real_b
    beat = bogus_desc_beat(cfg)
    assert await glb_err(env) == 0, "GLB_ERR set before any stray response"

    await env.setup_channel(b_ch, ring_log2=4, enable=b_enabled)
    for ch in spare:
        await env.setup_channel(ch, ring_log2=4, enable=not b_enabled)
    for ch in [a_ch] + busy:
        await env.setup_channel(ch, ring_log2=4)
    count = 3 if cfg.num_ch == 2 else 4
    a_plan = [rng.randint(200, 320) if cfg.num_ch == 2 else rng.randint(600, 900)
              for _ in range(count)]
    await env.post_buffers(a_ch, [(n + 3) & ~3 for n in a_plan], range(0, cfg.beat_bytes, 4))
    busy_tasks = await traffic(env, busy, 6)
    await Timer(SETTLE_NS, unit="ns")
    await send_all(env, a_ch, [rng.randbytes(n) for n in a_plan])
    hook = StrayBesideB(env, a_ch, b_ch, beat) if beside_real_b else None

    # ---- the request, with A's writes in flight
    await env.soft_reset_request(a_ch)
    await wait_draining(env, a_ch)
    drain_seen = track.cycle
    open_at_drain = track.writes_open(a_ch, drain_seen)
    assert open_at_drain >= 3, f"stimulus: {open_at_drain} writes of ch{a_ch} open in its drain"
    assert not track.writes_open(b_ch, drain_seen) and not reads.owed.get(b_ch), \
        f"stimulus: ch{b_ch} has a write or read outstanding"
    if hook:
        hook.plan = ["after", "before"]
        await wait_for(dut, lambda: len(hook.placed) == 2 and len(stray_bs(env)) == 2
                       and len(reads.stray) == 2, "both placements beside a B of ch0")
    else:
        env.mem.stray_b(b_ch)
        env.mem.stray_r(b_ch, beat)
        await wait_for(dut, lambda: stray_bs(env) and reads.stray, "stray B and R handshakes")
    env.mem.max_in_flight = env.mem.in_flight   # stray_b() counts its B until the handshake
    assert (await env.ch_read(a_ch, "CTRL")) & CTRL_SOFT_RESET, \
        "stimulus: the drain ended before the stray responses were checked"
    strays_b = track.b_cycles(b_ch)
    strays_r = track.r_cycles(b_ch)
    assert stray_bs(env) == [(b_ch, 0)] * len(strays_b), f"unanswered Bs {stray_bs(env)}"
    assert [rid for rid, _ in reads.stray] == [b_ch] * len(strays_r), \
        f"unanswered R beats {reads.stray}"
    for cycle in strays_b + strays_r:   # the one beside ch0's last B may see it answered
        assert track.writes_open(a_ch, cycle - 1) >= 1, \
            f"stimulus: no write of ch{a_ch} open when the stray response came in cycle {cycle}"
    if hook:
        a_bs = track.b_cycles(a_ch)
        for order, b_cycle, r_cycle in zip(hook.placed, strays_b, strays_r):
            real = b_cycle - 1 if order == "after" else b_cycle + 1
            assert real in a_bs and r_cycle == real, \
                f"stimulus: stray B at {b_cycle} ({order}), stray R at {r_cycle}, " \
                f"ch{a_ch} Bs at {[c for c in a_bs if abs(c - b_cycle) < 8]}"
        cocotb.log.info("strays beside ch%d Bs: B at %s, R at %s (%s)", a_ch, strays_b,
                        strays_r, hook.placed)
    await wait_glb_err(env, GLB_UNEXP_B | GLB_UNEXP_R)

    # ---- A's drain completes: every write answered, nothing new issued
    done = await soft_reset_done(env, a_ch, track, "A's drain")
    a_aws = [c for c, i in track.aw if i == a_ch]
    assert track.writes_open(a_ch, done) == 0, \
        f"ch{a_ch}: {track.writes_open(a_ch, done)} writes without B when the reset read done"
    late = [c for c in a_aws if c > drain_seen] + \
        [c for c, i, _ in track.ar if i == a_ch and c > drain_seen]
    assert not late, f"ch{a_ch} AW or AR in cycles {late}, after DRAINING was seen at {drain_seen}"
    cocotb.log.info("ch%d drain: %d writes open at DRAINING, done by cycle %d; strays B %s "
                    "R %s; busy channels' writes open then %s", a_ch, open_at_drain, done,
                    strays_b, strays_r, [track.writes_open(ch, strays_b[0]) for ch in busy])

    # ---- every channel runs; A re-armed from slot 0, the target's descriptors its own
    rearm = track.cycle
    await env.setup_channel(a_ch, ring_log2=4)
    for ch in spare if b_enabled else [b_ch]:   # the one still disabled
        await env.setup_channel(ch, ring_log2=4)
    env.mem.set_latency(b=(2, 60))
    n_after = 4
    tasks = await traffic(env, [a_ch, b_ch] + spare, n_after)
    for task in busy_tasks + tasks:
        await task
    await env.check()
    for ch in (a_ch, b_ch):
        first = [addr for c, i, addr in track.ar if i == ch and c > rearm]
        assert first and first[0] == env.ring_base[ch], \
            f"ch{ch}: first descriptor read after the strays at {first[:1]}, slot 0 expected"
        assert env.model.head(ch) == n_after, \
            f"stimulus: ch{ch} model HEAD {env.model.head(ch)}, {n_after} packets sent"
    assert env.packets_seen[b_ch] == n_after, f"ch{b_ch}: {env.packets_seen[b_ch]} packets seen"
    assert env.mem.max_in_flight <= cfg.wr_slots, \
        f"{env.mem.max_in_flight} writes in flight, {cfg.wr_slots} slots"

    # ---- the target drains too: the strays freed nothing and left no count below zero
    await env.soft_reset_request(b_ch)
    await soft_reset_done(env, b_ch, track, "target's drain")
    assert await glb_err(env) == GLB_UNEXP_B | GLB_UNEXP_R, "GLB_ERR not sticky"
    assert len(stray_bs(env)) == len(strays_b) and len(reads.stray) == len(strays_r), \
        f"unanswered responses past the injected ones: Bs {stray_bs(env)}, Rs {reads.stray}"
    await env.check()
    await block_reset_clears(env)


@cocotb.test()
async def stray_b_r_during_drain(dut):
    """A stray B and a stray R on a disabled channel's ID while channel 0 drains its
    writes: GLB_ERR[1:0], the drain ends normally, every channel runs as the model says."""
    await drain_with_strays(dut, 9704, beside_real_b=False)


@cocotb.test()
async def stray_b_r_beside_drain_b(dut):
    """The same on an enabled, idle channel's ID, placed at channel 0's Bs in its drain:
    the stray R in the cycle of a real B, the stray B in the cycle after one real B and in
    the cycle before the next."""
    await drain_with_strays(dut, 9705, beside_real_b=True)


# --------------------------------------------------- stray B while the write's AW is held

AW_HOLD_CYCLES = 50


def aw_valid_of(dut, ch):
    return dut.m_axi_awvalid.value == 1 and to_int(dut.m_axi_awid.value) == ch


async def aw_held_with_strays(dut, seed, strays, data_resp=None):
    """Channel 0's write is granted while AWREADY is held low; `strays` OKAY Bs on its ID
    arrive before any AW of it has handshaken. They answer no write: GLB_ERR[0], and
    nothing else changes. data_resp: the error the data's own B carries. One stray: one
    one-burst packet; four: one-beat bursts, so that more bursts than slots are ready."""
    env = FdmEnv(dut, test_seed(seed), max_cycles=MAX_CYCLES, mem_args={"b_latency": (10, 30)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    ch = 0
    many = strays > 1
    length = (64 if cfg.num_ch > 2 else 32) * cfg.beat_bytes if many else 64
    await env.setup_channel(ch, ring_log2=3, max_burst=cfg.beat_bytes if many else None)
    addr, = await env.post_buffers(ch, [length])
    if data_resp:
        env.model.error_range(addr, addr + length, data_resp)
        env.mem.error_range(addr, addr + length, data_resp)
    await Timer(SETTLE_NS, unit="ns")
    assert await glb_err(env) == 0, "GLB_ERR set before any stray response"

    env.mem.hold_awready()
    await env.send(ch, rng.randbytes(length))
    await wait_for(dut, lambda: aw_valid_of(dut, ch), f"AWVALID of ch{ch}")
    held_from = env.mem.cycle
    if many:
        await env.sources[ch].wait()            # the whole packet is in the FIFO
        await wait_for(dut, lambda: env.mem.cycle - held_from > 200, "bursts granted")
    for _ in range(strays):
        env.mem.stray_b(ch)
    await wait_for(dut, lambda: len(stray_bs(env)) == strays, f"{strays} stray B handshakes")
    assert not env.mem.aw_log, f"stimulus: an AW handshook before the strays: {env.mem.aw_log[:1]}"
    strays_in = env.mem.cycle
    await wait_for(dut, lambda: env.mem.cycle - held_from >= AW_HOLD_CYCLES
                   and env.mem.cycle - strays_in >= (100 if many else 0),
                   "end of the AWREADY hold")    # time for grants the strays might free
    env.mem.release_awready()
    await wait_glb_err(env, GLB_UNEXP_B)
    await env.check()

    lo, hi = env.record_region(ch)
    data_aws = [k for k, aw in enumerate(env.mem.aw_log) if aw["id"] == ch and not lo <= aw["addr"] < hi]
    rec_aws = [aw for aw in env.mem.aw_log if aw["id"] == ch and lo <= aw["addr"] < hi]
    own_bs = {b["aw"]: b for b in env.mem.b_log if b["aw"] is not None}
    last_b = max(own_bs[k]["cycle"] for k in data_aws)
    assert stray_bs(env) == [(ch, 0)] * strays, f"unanswered Bs {stray_bs(env)}"
    if data_resp:
        assert own_bs[data_aws[0]]["resp"] == 3, "stimulus: the data B was not DECERR"
        state, cause = await status(env, ch)
        assert (state, cause) == (State.HALTED, Cause.DATA_DECERR), \
            f"ch{ch}: {state.name} {cause.name}, HALTED DATA_DECERR expected"
        assert not rec_aws, f"ch{ch}: record written after a data DECERR: {rec_aws}"
        assert_no_record(env, ch, [0])
        return env
    assert len(rec_aws) == 1, f"ch{ch}: {len(rec_aws)} record writes for one packet"
    assert rec_aws[0]["cycle_valid"] > last_b, \
        f"ch{ch}: record AW offered at aclk {rec_aws[0]['cycle_valid']}, before the data's " \
        f"own last B at {last_b}"

    # the channel goes on with its slots intact
    lengths = [rng.randint(16, 600) for _ in range(6)]
    await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
    await send_all(env, ch, [rng.randbytes(n) for n in lengths])
    await env.check()
    assert env.model.head(ch) == 7, f"stimulus: model HEAD {env.model.head(ch)}"
    assert await glb_err(env) == GLB_UNEXP_B, "GLB_ERR not sticky"
    return env


@cocotb.test()
async def stray_b_while_aw_held(dut):
    """A one-burst packet is granted, AWREADY held low for 50 cycles, and an OKAY B on the
    channel's ID comes in that time: GLB_ERR[0]; the record waits for the data's own B;
    memory, records, HEAD and cause as the model says."""
    await aw_held_with_strays(dut, 9706, strays=1)


@cocotb.test()
async def stray_b_while_aw_held_data_decerr(dut):
    """The same, and the data's own B is DECERR: the channel halts with DATA_DECERR at
    index 0 and writes no DONE record."""
    await aw_held_with_strays(dut, 9707, strays=1, data_resp="DECERR")


@cocotb.test()
async def four_stray_bs_while_aw_held(dut):
    """Four stray OKAY Bs in a row while every write slot holds a granted burst behind a
    low AWREADY: they free no slot, so nothing overflows and nothing lands outside the
    buffer (the memory wrapper's containment check)."""
    await aw_held_with_strays(dut, 9708, strays=4)
