"""Stray B and R responses (GLB_ERR, nothing else disturbed, no slot lost) and R beats of two
IDs interleaved inside their bursts, at the top level against the model."""
import cocotb
from cocotb.triggers import RisingEdge, Timer, with_timeout

from fdm_cfg import REG_GLB_ERR
from fdm_env import BUF_REGION, FdmEnv, cfg_from_env, test_seed, to_int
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
    data_slots = cfg.wr_slots - cfg.cpl_reserve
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
