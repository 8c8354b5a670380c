"""Interrupt coalescing: count threshold, time threshold once completions stop, both
together, the error bit on HALTED, W1C and the irq level. Expected set times come from
the coalescing model, with completions taken at each record's B handshake on the bus."""
import cocotb
from cocotb.triggers import Event, RisingEdge, Timer
from cocotb.utils import get_sim_time

import fdm_cfg
from fdm_cfg import Cause, State
from fdm_env import WB_CLK_NS, FdmEnv, test_seed
from fdm_irq_model import CROSSING_CYCLES, ERR_LSB, IrqModel

# Tolerance: a status bit may follow its cause on the bus by up to CROSSING_CYCLES wb_clk
# cycles (HEAD or state through the handshake synchronizer, coalescer, status flop), plus
# one cycle for the irq flop and one for sampling it here.
TOLERANCE = CROSSING_CYCLES + 2


def now_cycles():
    return get_sim_time("ns") / WB_CLK_NS


class RecordWatch:
    """Time (wb_clk cycles) of every OKAY B that answers a completion record of ch: each
    one is a HEAD step. AW and B are paired in order per ID."""

    def __init__(self, env, ch):
        self.env = env
        self.ch = ch
        self.times = []
        self.event = Event()
        self._aws = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.aclk)
            if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1 \
                    and int(dut.m_axi_awid.value) == self.ch:
                self._aws.append(int(dut.m_axi_awaddr.value))
            if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1 \
                    and int(dut.m_axi_bid.value) == self.ch:
                addr = self._aws.pop(0)
                lo, hi = self.env.record_region(self.ch)
                if lo <= addr < hi and int(dut.m_axi_bresp.value) == 0:
                    self.times.append(now_cycles())
                    self.event.set()

    async def wait_count(self, n, timeout_ns=200_000):
        start = get_sim_time("ns")
        while len(self.times) < n:
            self.event.clear()
            await self.event.wait()
            assert get_sim_time("ns") - start < timeout_ns, f"only {len(self.times)} records"


class IrqWatch:
    """Rising edges of irq, in wb_clk cycles; with clear set, each one is answered by a
    read of IRQ_STATUS and a W1C of what it holds, the way an interrupt handler does."""

    def __init__(self, env, clear=True):
        self.env = env
        self.clear = clear
        self.rises = []
        self.status = []    # IRQ_STATUS read by the handler at each rise
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        was = False
        while True:
            await RisingEdge(dut.wb_clk)
            level = dut.irq.value == 1
            if level and not was:
                self.rises.append(now_cycles())
                if self.clear:
                    cocotb.start_soon(self._handle())
            was = level

    async def _handle(self):
        env = self.env
        status, err = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
        assert not err
        self.status.append(status)
        assert not await env.reg_write(fdm_cfg.REG_IRQ_STATUS, status)


def expected_rises(irq, ch, completions, end):
    """Replay completions (wb_clk cycles, in order) through the coalescing model: a list
    of (earliest, latest) windows for the completion bit, and the number fed."""
    windows = []
    head = 0
    pending_time = list(completions)
    while True:
        window = irq.time_window(ch)
        nxt = pending_time[0] if pending_time else None
        if window is not None and (nxt is None or window[0] <= nxt):
            lo, hi = window[0], window[1] + TOLERANCE
            assert nxt is None or hi < nxt, \
                f"stimulus: a completion at {nxt} falls inside the time window {window}"
            if lo > end:
                break
            windows.append((lo, hi, "time"))
            irq.fired(ch)
            continue
        if nxt is None:
            break
        pending_time.pop(0)
        head += 1
        if irq.head_seen(ch, head, nxt):
            windows.append((nxt, nxt + TOLERANCE, "count"))
    return windows


def match(windows, rises, label):
    cocotb.log.info("%s: expected %s", label,
                    [(round(lo), round(hi), kind) for lo, hi, kind in windows])
    cocotb.log.info("%s: irq rose at %s", label, [round(t) for t in rises])
    assert len(rises) == len(windows), \
        f"{label}: {len(rises)} interrupts, model expects {len(windows)}"
    for (lo, hi, kind), t in zip(windows, rises):
        assert lo <= t <= hi, f"{label}: {kind} interrupt at {t:.0f}, window [{lo:.0f}, {hi:.0f}]"


async def setup(env, ch, count, time, time_pre, n_buffers):
    cfg = env.cfg
    await env.setup_channel(ch, ring_log2=6)
    await env.ch_write(ch, "IRQ_COUNT", count)
    await env.ch_write(ch, "IRQ_TIME", time)
    assert not await env.reg_write(fdm_cfg.REG_TIME_PRE, time_pre)
    env.model.irq.write_time_pre(time_pre)
    assert not await env.reg_write(fdm_cfg.REG_IRQ_ENABLE, 1 << ch)
    env.model.irq.write_enable(1 << ch)
    await env.post_buffers(ch, [256] * n_buffers, range(0, cfg.beat_bytes, 4))


async def run_schedule(env, ch, records, gaps_ns):
    """One short packet after each gap, each waited for until its record's B."""
    for k, gap in enumerate(gaps_ns):
        await Timer(gap, unit="ns")
        await env.send(ch, env.rng.randbytes(env.rng.randint(8, 200)))
        await records.wait_count(k + 1)


async def coalescing_case(dut, seed, ch_of, count, time, time_pre, gaps_ns, tail_ns, label):
    env = FdmEnv(dut, test_seed(seed))
    await env.start()
    ch = ch_of(env.cfg)
    await setup(env, ch, count, time, time_pre, len(gaps_ns))
    records = RecordWatch(env, ch)
    irq = IrqWatch(env)
    await run_schedule(env, ch, records, gaps_ns)
    await Timer(tail_ns, unit="ns")
    windows = expected_rises(env.model.irq, ch, records.times, now_cycles())
    match(windows, irq.rises, label)
    assert all(s == 1 << ch for s in irq.status), \
        f"IRQ_STATUS at the interrupts: {[hex(s) for s in irq.status]}"
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert status == 0 and dut.irq.value == 0, f"after W1C: IRQ_STATUS {status:#x} irq {dut.irq.value}"
    await env.check()


@cocotb.test()
async def count_threshold(dut):
    """IRQ_COUNT = 3, time off: every third completion, none between."""
    gaps = [1500] * 10
    await coalescing_case(dut, 8101, lambda cfg: cfg.num_ch - 1, 3, 0, 0, gaps, 3000, "count")


@cocotb.test()
async def time_threshold_when_completions_stop(dut):
    """IRQ_COUNT = 8 never reached; IRQ_TIME = 4 ticks of 100 cycles after the oldest."""
    gaps = [500, 300, 300, 8000, 300, 8000]
    await coalescing_case(dut, 8102, lambda cfg: 0, 8, 4, 99, gaps, 8000, "time")


@cocotb.test()
async def count_and_time_together(dut):
    """IRQ_COUNT = 4 and IRQ_TIME = 6 ticks of 100 cycles: a quick burst of four fires by
    count, a straggler by time, four spread over most of the time window by count, and
    a last pair by time."""
    gaps = [200, 200, 200, 200, 3000, 9000, 800, 800, 800, 300, 300]
    await coalescing_case(dut, 8103, lambda cfg: min(1, cfg.num_ch - 1), 4, 6, 99, gaps, 9000,
                          "count+time")


@cocotb.test()
async def error_bit_w1c_and_level(dut):
    """HALTED sets the error bit; irq is the OR of enabled status bits, held until W1C;
    W1C clears only the selected bytes' ones; a soft reset afterwards sets nothing."""
    env = FdmEnv(dut, test_seed(8104))
    await env.start()
    cfg = env.cfg
    ch = cfg.num_ch - 1
    cpl, err_bit = 1 << ch, 1 << (ERR_LSB + ch)
    await env.setup_channel(ch, ring_log2=3)
    await env.ch_write(ch, "IRQ_COUNT", 1)
    env.post(ch, env.alloc(128), 128)
    env.post(ch, env.alloc(128), 128, own=False)   # HEAD reaches it after one packet
    await env.write_tail(ch)
    irq = IrqWatch(env, clear=False)
    await env.send(ch, env.rng.randbytes(100))
    await env.wait_settled()
    assert env.model.state(ch) == State.HALTED and env.model.cause(ch) == Cause.DESC_UNOWNED
    await Timer(500, unit="ns")
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert status == cpl | err_bit, f"IRQ_STATUS {status:#x}, expected {cpl | err_bit:#x}"
    assert dut.irq.value == 0 and not irq.rises, "irq high with IRQ_ENABLE = 0"

    for enable in (err_bit, cpl, cpl | err_bit):
        assert not await env.reg_write(fdm_cfg.REG_IRQ_ENABLE, enable)
        await Timer(100, unit="ns")
        assert dut.irq.value == 1, f"irq low with IRQ_ENABLE {enable:#x}, status {status:#x}"
    await Timer(2000, unit="ns")
    assert dut.irq.value == 1, "irq is a level: it must hold until cleared"
    assert len(irq.rises) == 1

    # W1C with SEL: byte 2 holds the error bits, byte 0 the completion bits.
    assert not await env.reg_write(fdm_cfg.REG_IRQ_STATUS, 0xFFFF_FFFF, sel=0x4)
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert status == cpl, f"after W1C of byte 2: IRQ_STATUS {status:#x}, expected {cpl:#x}"
    assert dut.irq.value == 1
    assert not await env.reg_write(fdm_cfg.REG_IRQ_STATUS, 0)   # W1C of zeros clears nothing
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert status == cpl, f"after W1C of 0: IRQ_STATUS {status:#x}"
    assert not await env.reg_write(fdm_cfg.REG_IRQ_STATUS, cpl, sel=0x1)
    await Timer(50, unit="ns")
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert status == 0 and dut.irq.value == 0, f"after W1C: IRQ_STATUS {status:#x} irq {dut.irq.value}"
    await Timer(2000, unit="ns")
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert status == 0, f"error bit set again while still HALTED: {status:#x}"

    # Soft reset of the halted channel, re-arm from index 0: one completion, one interrupt.
    await env.soft_reset_request(ch)
    await env.soft_reset_wait(ch)
    await Timer(1000, unit="ns")
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert status == 0, f"IRQ_STATUS {status:#x} after the soft reset"
    env.ctrl[ch] |= fdm_cfg.CTRL_ENABLE
    await env.ch_write(ch, "CTRL", env.ctrl[ch], check=False)
    await env.post_buffers(ch, [128])
    await env.send(ch, env.rng.randbytes(60))
    await env.wait_settled()
    await Timer(500, unit="ns")
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert status == cpl, f"IRQ_STATUS {status:#x} after one completion, expected {cpl:#x}"
    assert len(irq.rises) == 2
    await env.check()


@cocotb.test()
async def error_bit_on_short_halt(dut):
    """A halt that a stream reset drains a few cycles later still sets the error bit: the
    control domain samples status, so it must see the entry to HALTED, not the state."""
    env = FdmEnv(dut, test_seed(8105))
    await env.start()
    ch = 0
    err_bit = 1 << (ERR_LSB + ch)
    await env.setup_channel(ch, ring_log2=3)
    buf = env.alloc(256)
    env.post(ch, buf, 256)
    env.model.error_range(buf, buf + 256, "DECERR", "write")
    env.mem.error_range(buf, buf + 256, "DECERR", "write")
    await env.write_tail(ch)
    await Timer(1000, unit="ns")
    cocotb.start_soon(env.send(ch, env.rng.randbytes(100)))
    # Pulse s_rstn on the cycle the DECERR B is taken: HALTED then lasts only the few
    # cycles the core needs to see the stream reset.
    while True:
        await RisingEdge(dut.aclk)
        if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1 and \
                int(dut.m_axi_bresp.value) == 3:
            break
    await env.pulse_s_rstn(ch)
    await Timer(3000, unit="ns")
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert status & err_bit, f"IRQ_STATUS {status:#x}: no error bit for a short halt"
    sts = await env.ch_read(ch, "STATUS")
    assert sts & 0x7 == State.DISABLED and (sts >> 8) & 0xF == Cause.DATA_DECERR, \
        f"STATUS {sts:#x}: expected DISABLED with cause DATA_DECERR kept"


# ------------------------------------------------------------------ limits changed mid-count

def replay(irq, ch, events, end):
    """Completion-bit windows (lo, hi, cause) from events in time order: (t0, t1, kind,
    value), kind "cpl" (value HEAD), "count" or "time" (a register write between t0 and
    its ACK at t1). A write that makes the bit due sets it at once, and a time threshold
    already passed at a write falls due at that write."""
    windows = []
    events = list(events)
    since = 0
    while True:
        window = irq.time_window(ch)
        nxt = events[0][0] if events else None
        if window is not None:
            lo, hi = max(window[0], since), max(window[1], since) + TOLERANCE
            if nxt is None or lo <= nxt:
                assert nxt is None or hi < nxt, \
                    f"stimulus: an event at {nxt} falls inside the time window ({lo}, {hi})"
                if lo > end:
                    break
                windows.append((lo, hi, "time"))
                irq.fired(ch)
                continue
        if nxt is None:
            break
        t0, t1, kind, value = events.pop(0)
        since = t0
        if kind == "cpl":
            if irq.head_seen(ch, value, t0):
                windows.append((t0, t1 + TOLERANCE, "count"))
        elif kind == "count":
            pending = irq.chans[ch].pending
            irq.write_count(ch, value)
            if pending and irq.chans[ch].pending == 0:
                windows.append((t0, t1 + TOLERANCE, "count write"))
        else:
            irq.write_time(ch, value)
    return windows


class LimitCase:
    """One channel with a coalescer; packets one at a time, IRQ_COUNT and IRQ_TIME
    rewritten between them, every event logged for the replay."""

    def __init__(self, env, ch, records):
        self.env = env
        self.ch = ch
        self.records = records
        self.writes = []
        self.sent = 0

    async def packet(self, gap_ns=0):
        await Timer(gap_ns + 1, unit="ns")
        await self.env.send(self.ch, self.env.rng.randbytes(self.env.rng.randint(8, 120)))
        self.sent += 1
        await self.records.wait_count(self.sent)

    async def write(self, name, value, wait_ns=0):
        await Timer(wait_ns + 1, unit="ns")
        t0 = now_cycles()
        await self.env.ch_write(self.ch, name, value, check=False)
        self.writes.append((t0, now_cycles(), "count" if name == "IRQ_COUNT" else "time", value))

    def events(self):
        cpl = [(t, t, "cpl", k + 1) for k, t in enumerate(self.records.times)]
        return sorted(cpl + self.writes)


async def limit_case(dut, seed, count, time, time_pre, steps, label):
    env = FdmEnv(dut, test_seed(seed))
    await env.start()
    ch = env.cfg.num_ch - 1
    await setup(env, ch, count, time, time_pre, 20)
    records = RecordWatch(env, ch)
    irq = IrqWatch(env)
    case = LimitCase(env, ch, records)
    await steps(case)
    await Timer(3000, unit="ns")
    replay_irq = IrqModel(env.cfg.num_ch)
    replay_irq.write_time_pre(time_pre)
    replay_irq.write_count(ch, count)
    replay_irq.write_time(ch, time)
    windows = replay(replay_irq, ch, case.events(), now_cycles())
    match(windows, irq.rises, label)
    await env.check()
    return windows


@cocotb.test()
async def count_changed_mid_count(dut):
    """IRQ_COUNT 8 with five completions pending: lowered to 6 nothing, to 5 fires at the
    write; raised from 4 to 10 with three pending, the tenth fires; 0 stops counting."""
    async def steps(case):
        for _ in range(5):
            await case.packet(1500)
        await case.write("IRQ_COUNT", 6, 1000)
        await case.write("IRQ_COUNT", 5, 2000)
        await case.write("IRQ_COUNT", 4, 2000)
        for _ in range(3):
            await case.packet(1500)
        await case.write("IRQ_COUNT", 10, 1000)
        for _ in range(7):
            await case.packet(1200)
        await case.write("IRQ_COUNT", 0, 1000)
        for _ in range(2):
            await case.packet(1200)

    windows = await limit_case(dut, 8106, 8, 0, 0, steps, "count changed")
    assert [kind for *_, kind in windows] == ["count write", "count"], windows


@cocotb.test()
async def time_changed_mid_count(dut):
    """Ticks of 10 cycles. IRQ_TIME 200 lowered to 20 after about 30 ticks of waiting
    fires at the write; raised from 20 to 60 after 5 ticks, fires at 60; set to 0 while
    waiting, then to 5, fires at the write."""
    async def steps(case):
        await case.packet(500)
        await case.write("IRQ_TIME", 20, 3000)
        await Timer(2000, unit="ns")
        await case.packet(500)
        await case.write("IRQ_TIME", 60, 500)
        await Timer(9000, unit="ns")
        await case.packet(500)
        await case.write("IRQ_TIME", 0, 300)
        await case.write("IRQ_TIME", 5, 3000)

    windows = await limit_case(dut, 8107, 0, 200, 9, steps, "time changed")
    assert len(windows) == 3, windows
