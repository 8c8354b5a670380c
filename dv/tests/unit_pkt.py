"""Unit tests of fdm_ingress with fdm_pktfifo (fdm_pkt_tb). The core side is emulated as the
interface contract describes it; expected rows, status and counters come from the packet
rules of the block specification ("Packet path"), applied to what the input monitor saw."""
import itertools
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from fdm_badsrc import BadStreamSource, Beat, clean_beats, idle_cycles
from fdm_cfg import Flag
from fdm_env import JitterClock, cfg_from_env, test_seed
from fdm_monitor import StreamMonitor


ACLK_NS = 2.0
SETTLE_CYCLES = 40  # a control change has crossed after this many cycles of both clocks
COUNTERS = ("PROTO", "KEEP", "TRUNC", "NO_TLAST", "DROP_NODESC", "DROP_RUNT")
FLAG_COUNTERS = ((Flag.PROTO, "PROTO"), (Flag.KEEP, "KEEP"), (Flag.NO_TLAST, "NO_TLAST"))


@dataclass
class Expected:
    seq: int
    data: bytes
    off: int
    flags: int
    ts: int
    rows: int


class PacketRules:
    """Reference for one channel: each packet the monitor reports, with what held at its
    first beat ("token": running with a token to come, "drop": drop policy with no token or
    not running, "discard": open at a flush), becomes an accepted packet, a runt or a drop."""

    def __init__(self, beat_bytes):
        self.beat_bytes = beat_bytes
        self.tokens = deque()    # (len, off) pushed and not yet taken by an accepted packet
        self.waiting = deque()   # packets waiting for a token
        self.expected = deque()  # accepted packets, in order, not yet delivered
        self.cnt = {name: [0, 0] for name in COUNTERS}  # [lo, hi]
        self.accepted = 0
        self.runts = 0
        self.runt_offsets = set()

    def count(self, name, certain=True):
        self.cnt[name][1] += 1
        if certain:
            self.cnt[name][0] += 1

    def packet(self, pkt, mode):
        if mode == "discard":
            cocotb.log.info("discarded packet expected: %d bytes, ts %#x", len(pkt.data), pkt.ts)
            for flag, name in FLAG_COUNTERS:
                if pkt.flags & flag:
                    self.count(name, False)
            self.unseen()
        elif mode == "drop":
            assert not self.waiting, "drop expected behind a stalled packet"
            self.count("DROP_NODESC")
            for flag, name in FLAG_COUNTERS:
                if pkt.flags & flag:
                    self.count(name, False)  # the specification leaves drops open here
        else:
            self.waiting.append(pkt)
            self.service()

    def unseen(self):
        """A packet cut by a flush or framing reset: it may count as any kind of drop."""
        for name in ("TRUNC", "DROP_NODESC", "DROP_RUNT"):
            self.count(name, False)

    def token(self, length, off):
        self.tokens.append((length, off))
        self.service()

    def service(self):
        while self.waiting and self.tokens:
            pkt = self.waiting.popleft()
            length, off = self.tokens[0]
            for flag, name in FLAG_COUNTERS:
                if pkt.flags & flag:
                    self.count(name)
            n = len(pkt.data)
            # Runt: fewer stream bytes than RUNT_MIN latched at the first beat, bytes cut by
            # truncation included; zero bytes never commit. Its flags still count.
            if n == 0 or n < pkt.runt_min:
                self.count("DROP_RUNT")
                if n > length:
                    self.count("TRUNC")
                self.runts += 1
                self.runt_offsets.add(off)
                continue  # keeps its token
            self.tokens.popleft()
            nbytes = min(n, length)
            flags = pkt.flags
            if n > length:
                flags |= Flag.TRUNC
                self.count("TRUNC")
            rows = -(-(off + nbytes) // self.beat_bytes)
            self.expected.append(Expected(self.accepted, pkt.data[:nbytes], off, flags, pkt.ts, rows))
            self.accepted += 1

    def flush(self):
        """Both FIFO halves reset: tokens and undelivered packets are gone."""
        self.tokens.clear()
        self.expected.clear()
        assert not self.waiting, "flush with a packet stalled for a token"


class PktMonitor(StreamMonitor):
    """StreamMonitor that also latches the bench's mode at each packet's first beat."""

    def __init__(self, dut, bench):
        self.bench = bench
        self.start_mode = "token"
        super().__init__(dut, 0, dut.s0_clk, bench.on_packet,
                         idle_gap_getter=lambda: bench.idle_gap,
                         runt_min_getter=lambda: bench.runt_min)

    def _beat(self, data, keep, last):
        if not self.open:
            modes = self.bench.modes
            self.start_mode = modes.popleft() if modes else self.bench.mode
        super()._beat(data, keep, last)


class CoreSide:
    """The core end of the packet FIFO: pushes tokens as a descriptor ring would, reads the
    published rows in order (data the cycle after rd_en), frees them, pops each status after
    its packet's last row was read, and checks every packet against the reference."""

    def __init__(self, bench, seed):
        self.bench = bench
        self.dut = bench.dut
        self.ref = bench.ref
        self.rng = random.Random(seed)
        cfg = bench.cfg
        self.beat_bytes = cfg.beat_bytes
        self.rows_max = cfg.rows
        self.ptr_mask = 2 * cfg.rows - 1
        self.prefetch = cfg.prefetch
        # back-pressure knobs
        self.read_prob = 1.0
        self.free_prob = 1.0
        self.push_prob = 1.0
        self.pop_delay = (0, 0)
        self.stall_prob = 0.0         # per cycle: start a read stall
        self.stall_len = (50, 500)
        self.tokens_on = True
        self.token_gen = None
        self.active = False
        self.cycle = 0
        self.stall_until = 0
        self.delivered = 0
        self.reset_state()

    def reset_state(self):
        self.rd_ptr = 0
        self.free_ptr = 0
        self.pkt_start = 0
        self.last_pub = 0
        self.pub_rows = 0            # rows published since pkt_start, unwrapped
        self.rows = deque()          # rows read since pkt_start
        self.inflight = deque()      # (cycle the data is sampled, pointer)
        self.unfreed = 0
        self.outstanding = 0         # tokens pushed and not yet retired by a status pop
        self.pop_at = None
        self.skip_status = 0
        self.pulses = []

    async def run(self):
        edge = RisingEdge(self.dut.aclk)
        while True:
            await edge
            self.cycle += 1
            for sig in self.pulses:
                sig.value = 0
            self.pulses = []
            if self.active:
                self.step()

    def pulse(self, sig):
        sig.value = 1
        self.pulses.append(sig)

    def step(self):
        d, fail, mask = self.dut, self.bench.fail, self.ptr_mask
        pub = int(d.pub_ptr.value)
        step = (pub - self.last_pub) & mask
        if step > self.rows_max:
            fail(f"pub_ptr moved backwards: {self.last_pub} -> {pub}")
        else:
            self.pub_rows += step
        if (pub - self.free_ptr) & mask > self.rows_max:
            fail(f"pub_ptr {pub} more than a FIFO ahead of the free pointer {self.free_ptr}")
        self.last_pub = pub

        while self.inflight and self.inflight[0][0] == self.cycle:
            self.inflight.popleft()
            self.rows.append(int(d.rd_data.value))
            self.unfreed += 1

        if self.skip_status:
            self.skip_status -= 1  # the pop of last cycle is not visible yet
        elif d.st_valid.value == 1:
            # Row count as the burst engine takes it, ceil((offset + bytes) / beat); st_end
            # alone cannot tell a packet of 2R rows from one of none.
            end = int(d.st_end.value)
            exp = self.ref.expected[0] if self.ref.expected else None
            if exp is not None:
                nrows = -(-(exp.off + int(d.st_bytes.value)) // self.beat_bytes)
            else:
                nrows = (end - self.pkt_start) & mask
            if self.pub_rows > nrows:
                fail(f"publish rule: {self.pub_rows} rows published from {self.pkt_start} while "
                     f"the oldest unpopped packet has {nrows}")
                self.pub_rows = nrows
            if len(self.rows) >= nrows:
                if self.pop_at is None:
                    self.pop_at = self.cycle + self.rng.randint(*self.pop_delay)
                if self.cycle >= self.pop_at:
                    self.pulse(d.st_pop)
                    self.deliver(end, nrows)
                    self.pkt_start = (self.pkt_start + nrows) & mask
                    self.pub_rows -= nrows
                    self.outstanding -= 1
                    self.skip_status = 1
                    self.pop_at = None

        if self.cycle >= self.stall_until and self.stall_prob and self.rng.random() < self.stall_prob:
            self.stall_until = self.cycle + self.rng.randint(*self.stall_len)
        if (self.rd_ptr != pub and self.cycle >= self.stall_until
                and (self.read_prob >= 1.0 or self.rng.random() < self.read_prob)):
            self.pulse(d.rd_en)
            d.rd_addr.value = self.rd_ptr & (self.rows_max - 1)
            self.inflight.append((self.cycle + 2, self.rd_ptr))
            self.rd_ptr = (self.rd_ptr + 1) & mask

        if self.unfreed and (self.free_prob >= 1.0 or self.rng.random() < self.free_prob):
            self.pulse(d.free_en)
            self.free_ptr = (self.free_ptr + 1) & mask
            self.unfreed -= 1

        if (self.tokens_on and self.outstanding < self.prefetch
                and (self.push_prob >= 1.0 or self.rng.random() < self.push_prob)):
            length, off = self.token_gen()
            self.pulse(d.tok_push)
            d.tok_push_len.value = length
            d.tok_push_off.value = off
            self.outstanding += 1
            self.ref.token(length, off)

    def deliver(self, end, nrows):
        d, fail = self.dut, self.bench.fail
        got_bytes = int(d.st_bytes.value)
        got_flags = int(d.st_flags.value)
        got_ts = int(d.st_ts.value)
        rows = [self.rows.popleft() for _ in range(nrows)]
        if not self.ref.expected:
            fail(f"status with no packet expected: end {end}, {nrows} rows, {got_bytes} bytes, "
                 f"flags {got_flags:#x}, ts {got_ts:#x}")
            return
        exp = self.ref.expected.popleft()
        self.delivered += 1
        tag = f"packet {exp.seq} ({len(exp.data)} bytes at offset {exp.off})"
        if nrows != exp.rows or end != (self.pkt_start + exp.rows) & self.ptr_mask:
            fail(f"{tag}: st_end {end} after the previous end {self.pkt_start}, "
                 f"expected {exp.rows} rows")
        if got_bytes != len(exp.data):
            fail(f"{tag}: st_bytes {got_bytes}")
        if got_flags != exp.flags:
            fail(f"{tag}: st_flags {got_flags:#x}, expected {exp.flags:#x}")
        if got_ts != exp.ts:
            fail(f"{tag}: st_ts {got_ts:#x}, expected {exp.ts:#x}")
        image = b"".join(r.to_bytes(self.beat_bytes, "little") for r in rows)
        got = image[exp.off:exp.off + len(exp.data)]
        if got != exp.data:
            pos = next((i for i, (a, b) in enumerate(zip(got, exp.data)) if a != b), len(got))
            fail(f"{tag}: data differs from byte {pos}: got {got[pos:pos + 8].hex()} "
                 f"expected {exp.data[pos:pos + 8].hex()}")

    async def flush(self, drain_cycles=8):
        """Soft reset as fdm_cpl runs it: stop, four-phase flush_req/flush_done, restart empty."""
        d, fail = self.dut, self.bench.fail
        d.ctl_run.value = 0
        self.active = False
        self.ref.flush()  # nothing unpopped survives
        await ClockCycles(d.aclk, drain_cycles)
        d.flush_req.value = 1
        if not await self.bench.wait_for(lambda: d.flush_done.value == 1, 4000):
            fail("flush_done never rose")
        elif int(d.pub_ptr.value) != 0 or d.st_valid.value != 0:
            fail(f"flush_done with pub_ptr {int(d.pub_ptr.value)}, st_valid {d.st_valid.value}")
        d.flush_req.value = 0
        if not await self.bench.wait_for(lambda: d.flush_done.value == 0, 4000):
            fail("flush_done never fell")
        self.reset_state()
        self.active = True


class PktBench:
    def __init__(self, dut, seed, s_period=5.0):
        self.dut = dut
        self.cfg = cfg_from_env()
        self.seed = seed
        self.rng = random.Random(seed)
        self.s_period = s_period
        self.offsets = list(range(0, self.cfg.beat_bytes, 4))
        self.ref = PacketRules(self.cfg.beat_bytes)
        self.errors = []
        self.mode = "token"
        self.modes = deque()  # modes of the next packet starts, ahead of self.mode
        self.runt_min = 1     # values in effect on the stream side
        self.idle_gap = 0
        self.core = CoreSide(self, seed * 7 + 1)
        self.core.token_gen = self.random_token

    def fail(self, msg):
        if len(self.errors) < 20:
            self.dut._log.error(msg)
        self.errors.append(msg)

    @property
    def slow_ns(self):
        period = self.s_period[1] if isinstance(self.s_period, tuple) else self.s_period
        return max(period, ACLK_NS)

    def random_token(self, small=0.15):
        off = self.rng.choice(self.offsets)
        if self.rng.random() < small:
            return 4 * self.rng.randint(1, 150), off
        return 4 * self.cfg.fifo_bytes, off

    async def start(self, run=True, stall=True, runt_min=1, idle_gap=0):
        dut = self.dut
        dut.aclk.value = 0
        dut.s0_clk.value = 0
        dut.aresetn.value = 0
        dut.s0_rstn.value = 0
        for name in ("tok_push", "st_pop", "rd_en", "free_en", "flush_req", "rd_addr",
                     "tok_push_len", "tok_push_off"):
            getattr(dut, name).value = 0
        self.set_ctl(run, stall, runt_min, idle_gap)
        self.source = BadStreamSource(dut, 0, dut.s0_clk, self.seed * 17)
        self.monitor = PktMonitor(dut, self)
        await Timer(1, unit="ns")
        Clock(dut.aclk, ACLK_NS, unit="ns").start()
        if isinstance(self.s_period, tuple):
            cocotb.start_soon(JitterClock(dut.s0_clk, *self.s_period, self.seed * 31).run())
        else:
            Clock(dut.s0_clk, self.s_period, unit="ns").start()
        dut._log.info("cfg=%s s_clk=%s ns", self.cfg.name, self.s_period)
        await Timer(int(self.slow_ns * 8), unit="ns")
        dut.aresetn.value = 1
        dut.s0_rstn.value = 1
        await Timer(int(self.slow_ns * 8), unit="ns")
        cocotb.start_soon(self.core.run())
        self.core.active = True
        self.runt_min, self.idle_gap = runt_min, idle_gap
        await self.settle()

    def set_ctl(self, run=None, stall=None, runt_min=None, idle_gap=None):
        dut = self.dut
        for sig, value in ((dut.ctl_run, run), (dut.ctl_stall, stall),
                           (dut.ctl_runt_min, runt_min), (dut.ctl_idle_gap, idle_gap)):
            if value is not None:
                sig.value = int(value)

    async def settle(self):
        await ClockCycles(self.dut.s0_clk, SETTLE_CYCLES)
        await ClockCycles(self.dut.aclk, SETTLE_CYCLES)

    def on_packet(self, ch, pkt):
        self.ref.packet(pkt, self.monitor.start_mode)

    async def wait_for(self, cond, max_cycles):
        edge = RisingEdge(self.dut.aclk)
        for _ in range(max_cycles):
            if cond():
                return True
            await edge
        return cond()

    def quiet(self):
        return (self.source.idle and not self.monitor.open and not self.ref.waiting
                and not self.ref.expected)

    async def drain(self, max_cycles=200_000):
        """Wait until every expected packet was delivered, then check nothing more shows."""
        if not await self.wait_for(self.quiet, max_cycles):
            self.fail(f"not drained: {len(self.ref.expected)} packets undelivered, "
                      f"{len(self.ref.waiting)} waiting for a token, source idle "
                      f"{self.source.idle}, monitor open {self.monitor.open}")
        await ClockCycles(self.dut.aclk, 300)
        core = self.core
        pub = int(self.dut.pub_ptr.value)
        if self.dut.st_valid.value == 1:
            self.fail(f"extra status visible: end {int(self.dut.st_end.value)} "
                      f"bytes {int(self.dut.st_bytes.value)}")
        if core.pub_rows or pub != core.pkt_start:
            self.fail(f"rows visible past the last delivered packet: pub_ptr {pub}, "
                      f"last end {core.pkt_start}")

    def check_counters(self):
        for name in COUNTERS:
            got = int(getattr(self.dut, f"cnt_{name.lower()}").value)
            lo, hi = self.ref.cnt[name]
            if not lo <= got <= hi:
                self.fail(f"counter {name} = {got}, expected {lo}" +
                          (f"..{hi}" if hi != lo else ""))

    async def finish(self):
        await self.drain()
        self.check_counters()
        src = self.source
        self.dut._log.info(
            "delivered %d, runts %d, counters %s, source: %d beats, %d stalled cycles, faults %s",
            self.core.delivered, self.ref.runts, self.ref.cnt, src.accepted, src.stalls, src.faults)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # packet helpers
    def rand_len(self, long_prob=0.05):
        r = self.rng.random()
        if r < long_prob:
            return self.rng.randint(self.cfg.fifo_bytes, 2 * self.cfg.fifo_bytes + 100)
        if r < 0.35:
            return self.rng.randint(1, 3 * self.cfg.beat_bytes)
        return self.rng.randint(1, 600)

    def fault_dense(self, data, prob=0.25):
        """Clean beats where many carry a stall fault (applied only if TREADY is low)."""
        beats = clean_beats(data)
        for b in beats:
            if self.rng.random() < prob:
                if self.rng.random() < 0.5:
                    b.withdraw = self.rng.randint(1, 3)
                else:
                    b.change = (b.data ^ self.rng.getrandbits(32), b.keep, b.last)
        return beats


def stall_faults_seen(bench):
    faults = bench.source.faults
    if not faults["withdraw"] or not faults["change"]:
        bench.fail(f"stall faults not exercised: {faults}")


# ---------------------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------------------

@cocotb.test(timeout_time=2, timeout_unit="ms")
@cocotb.parametrize(s_period=[1.3, 2.3, 5.0, 11.0, (1.2, 6.0)])
async def clean_traffic(dut, s_period):
    """Clean packets under independent clocks, random TVALID gaps and core back-pressure."""
    bench = PktBench(dut, test_seed(2101), s_period)
    runt_min = bench.rng.choice([1, 16, 64])
    await bench.start(stall=True, runt_min=runt_min)
    core = bench.core
    core.read_prob, core.free_prob, core.push_prob = 0.7, 0.8, 0.5
    core.pop_delay = (0, 6)
    core.stall_prob, core.stall_len = 0.002, (20, 400)
    count = 24 if isinstance(s_period, tuple) or s_period < 10 else 14
    for _ in range(count):
        data = bench.rng.randbytes(bench.rand_len())
        bench.source.send_nowait(bench.source.with_gaps(clean_beats(data), 0.2, 3))
    await bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def violating_traffic(dut):
    """BadStreamSource faults: stalls by FIFO back-pressure and by the stall policy without a
    token, bad TKEEP, runts at every offset, zero-byte and over-length packets, no TLAST."""
    gap = 8
    bench = PktBench(dut, test_seed(2201), 3.0)
    await bench.start(stall=True, runt_min=1, idle_gap=gap)
    core, src, rng = bench.core, bench.source, bench.rng

    # FIFO back-pressure: long read stalls fill the FIFO, TREADY falls under faulty beats.
    core.read_prob, core.pop_delay = 0.6, (0, 10)
    core.stall_prob, core.stall_len = 0.004, (200, 1500)
    for _ in range(30):
        data = rng.randbytes(bench.rand_len(long_prob=0.15))
        if rng.random() < 0.5:
            beats = bench.fault_dense(data, 0.5)
        else:
            beats = src.random_packet(data, p_fault=0.8, gap_prob=0.1, max_gap=3, idle_gap=gap)
        src.send_nowait(beats)
    await bench.drain()

    # Stall policy with no token: the first beat waits in the skid, TREADY falls.
    core.stall_prob = 0.0
    for _ in range(6):
        core.tokens_on = False
        for _ in range(len(bench.ref.tokens) + 2):  # the last ones find no token
            data = rng.randbytes(rng.randint(8, 120))
            src.send_nowait(bench.fault_dense(data, 0.6))
        await ClockCycles(dut.aclk, rng.randint(100, 400))
        core.tokens_on = True
        await bench.drain()

    # Runts and zero-byte packets at every start offset, RUNT_MIN 16 then 1.
    offsets = itertools.cycle(bench.offsets)
    core.token_gen = lambda: (4 * bench.cfg.fifo_bytes, next(offsets))
    for runt_min, sizes, closers in ((16, [0, 1, 2, 3, 4, 5, 7, 8, 11, 12, 15], [16, 17, 40]),
                                     (1, [0], [1])):
        bench.set_ctl(runt_min=runt_min)
        await bench.settle()
        bench.runt_min = runt_min
        for _ in range(len(bench.offsets) + 4):
            for n in rng.sample(sizes, min(4, len(sizes))):
                src.send_nowait(src.with_gaps(clean_beats(rng.randbytes(n)), 0.2, 3))
            # zero bytes made of empty non-final beats too (KEEP flag, still zero bytes)
            src.send_nowait([Beat(rng.getrandbits(32), 0, False), Beat(0, 0, True)])
            src.send_nowait(clean_beats(rng.randbytes(rng.choice(closers))))  # takes the token
        await bench.drain()
    if bench.ref.runt_offsets != set(bench.offsets):
        bench.fail(f"runts seen only at offsets {sorted(bench.ref.runt_offsets)}")

    # Over-length packets against short tokens, holed and empty TKEEP, missing TLAST.
    core.token_gen = lambda: bench.random_token(small=0.6)
    for _ in range(30):
        data = rng.randbytes(rng.randint(1, 300))
        src.send_nowait(src.random_packet(data, p_fault=0.7, gap_prob=0.1, max_gap=3, idle_gap=gap))
    src.send_nowait(src.no_tlast(rng.randbytes(37), gap + 3))
    stall_faults_seen(bench)
    await bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def runt_min_idle_gap_changes(dut):
    """RUNT_MIN and IDLE_GAP rewritten in the middle of packets: each packet keeps the values
    latched at its first beat (design review R18)."""
    bench = PktBench(dut, test_seed(2301), 5.0)
    await bench.start(stall=True, runt_min=33, idle_gap=6)
    core, src, rng = bench.core, bench.source, bench.rng
    core.read_prob, core.pop_delay = 0.8, (0, 4)
    core.token_gen = lambda: bench.random_token(small=0.1)
    runt_choices = [1, 8, 33, 100, 250]
    gap_choices = [0, 4, 7, 12]
    settle_beats = 2 * SETTLE_CYCLES + 10
    for _ in range(40):
        old_runt, old_gap = bench.runt_min, bench.idle_gap
        new_runt, new_gap = rng.choice(runt_choices), rng.choice(gap_choices)
        lo, hi = sorted((old_runt, new_runt))
        n = rng.randint(max(1, lo - 3), hi + 3) if rng.random() < 0.6 else rng.randint(1, 400)
        beats = clean_beats(rng.randbytes(n))
        # TVALID gaps that stay open under the latched IDLE_GAP, whatever the new one is
        small_gap = old_gap - 2 if old_gap else 8
        for b in beats[1:]:
            if rng.random() < 0.3:
                b.gap = rng.randint(1, max(1, small_gap))
        if old_gap and len(beats) > settle_beats + 4 and rng.random() < 0.5:
            # one gap past the latched IDLE_GAP, late enough that the rest starts under the new values
            beats[rng.randint(settle_beats, len(beats) - 1)].gap = old_gap + rng.randint(2, 5)
        if old_gap and rng.random() < 0.3:
            beats[-1].last = False
            beats.append(idle_cycles(old_gap + rng.randint(2, 5)))
        change_at = src.accepted + rng.randint(1, min(6, len(beats)))
        src.send_nowait(beats)
        await bench.wait_for(lambda: src.accepted >= change_at or src.idle, 20_000)
        bench.set_ctl(runt_min=new_runt, idle_gap=new_gap)
        await bench.settle()
        bench.runt_min, bench.idle_gap = new_runt, new_gap
        await src.wait()
        await bench.settle()
    await bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def flush_mid_packet(dut):
    """Soft-reset flush while a packet is half received: no rows or status for the fragment,
    the rest of the packet discarded even after the flush, the next packet clean (R15)."""
    bench = PktBench(dut, test_seed(2401), 5.0)
    await bench.start(stall=False, runt_min=16)
    core, src, rng = bench.core, bench.source, bench.rng
    core.read_prob, core.pop_delay = 0.7, (0, 8)
    for trial in range(10):
        for _ in range(rng.randint(0, 3)):
            src.send_nowait(src.with_gaps(clean_beats(rng.randbytes(rng.randint(1, 200))), 0.2, 3))
        n = rng.choice([rng.randint(25, 40), rng.randint(40, 600),
                        rng.randint(bench.cfg.fifo_bytes, 2 * bench.cfg.fifo_bytes)])
        beats = clean_beats(rng.randbytes(n))
        cut = rng.randint(6, len(beats) - 1)  # enough beats that earlier packets left the ingress
        if rng.random() < 0.3:
            core.stall_until = core.cycle + rng.randint(50, 400)  # some rows still unread
        await src.send(src.with_gaps(beats[:cut], 0.2, 3))
        await ClockCycles(dut.s0_clk, rng.randint(0, 20))
        assert bench.monitor.open
        bench.monitor.start_mode = "discard"
        bench.mode = "discard"
        rest_during = rng.random() < 0.5
        if rest_during:
            src.send_nowait(beats[cut:])
        await core.flush(drain_cycles=rng.randint(4, 30))
        bench.set_ctl(run=1)
        await bench.settle()
        if not rest_during:
            await src.send(beats[cut:])  # channel running with tokens: still discarded
        await src.wait()
        bench.mode = "token"
        cocotb.log.info("round %d: fragment of %d bytes cut at beat %d, rest %s the flush",
                        trial, n, cut, "during" if rest_during else "after")
    for _ in range(4):
        src.send_nowait(clean_beats(rng.randbytes(rng.randint(1, 300))))
    await bench.finish()


async def frame_reset_trials(dut, seed, rest_before_flush):
    """s_rstn pulsed after a few beats of a packet, with statuses queued behind a stalled core;
    the core keeps reading through the pulse, then soft-resets the channel."""
    bench = PktBench(dut, test_seed(seed), 5.0)
    await bench.start(stall=True, runt_min=1)
    core, src, rng = bench.core, bench.source, bench.rng
    for trial in range(6):
        core.stall_until = core.cycle + 1_000_000  # let statuses queue up
        queued = rng.randint(1, 3)
        for _ in range(queued):
            src.send_nowait(clean_beats(rng.randbytes(rng.randint(1, 3 * bench.cfg.beat_bytes))))
        beats = clean_beats(rng.randbytes(rng.randint(40, 400)))
        cut = rng.randint(4, len(beats) - 1)
        cocotb.log.info("trial %d: %d packets queued, s_rstn after %d of %d beats",
                        trial, queued, cut, len(beats))
        await src.send(beats[:cut])
        await ClockCycles(dut.s0_clk, 20)
        expected_before = len(bench.ref.expected)
        core.stall_until = core.cycle + rng.choice([0, 20, 200])
        dut.s0_rstn.value = 0
        bench.mode = "discard"
        bench.ref.unseen()  # the monitor drops the open packet without a report
        await ClockCycles(dut.s0_clk, rng.randint(3, 8))
        dut.s0_rstn.value = 1
        if rest_before_flush:
            src.send_nowait(beats[cut:])  # a new packet to the framing, before the flush
        if not await bench.wait_for(lambda: not bench.ref.expected and src.idle, 20_000):
            bench.fail(f"trial {trial}: {len(bench.ref.expected)} of {expected_before} queued "
                       "packets lost at the framing reset")
        await ClockCycles(dut.aclk, 200)  # a status for the rest would show by now
        await core.flush()
        bench.set_ctl(run=1)
        await bench.settle()
        bench.mode = "token"
        if not rest_before_flush:
            src.send_nowait(beats[cut:])  # a new packet to the framing, delivered
        for _ in range(rng.randint(1, 3)):
            src.send_nowait(clean_beats(rng.randbytes(rng.randint(1, 300))))
        await bench.drain()
    await bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def frame_reset_mid_traffic(dut):
    """s_rstn in the middle of a packet leaves the crossing state alone: queued packets come
    out intact, pub_ptr never steps back, the channel works after the flush (R3)."""
    await frame_reset_trials(dut, 2501, rest_before_flush=False)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def frame_reset_discards_until_flush(dut):
    """After s_rstn the stream side discards until the flush completes (block specification, reset
    table): the rest of the cut packet, framed as a new one, gets no rows or status."""
    await frame_reset_trials(dut, 2502, rest_before_flush=True)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def drop_and_stall(dut):
    """No token or not running: the drop policy accepts and counts DROP_NODESC, the stall
    policy holds the packet (TREADY low) until a token arrives and then delivers it."""
    bench = PktBench(dut, test_seed(2601), 5.0)
    bench.core.tokens_on = False
    await bench.start(run=True, stall=False, runt_min=1)
    core, src, rng, dut = bench.core, bench.source, bench.rng, bench.dut

    async def phase(mode, packets):
        bench.mode = mode
        for data in packets:
            src.send_nowait(bench.fault_dense(data, 0.3))
        await src.wait()

    # drop policy, running, no token
    await phase("drop", [rng.randbytes(rng.randint(1, 200)) for _ in range(4)])
    await bench.drain()
    # two tokens, three back-to-back packets: the third finds none
    core.tokens_on = True
    core.prefetch = 2
    await bench.wait_for(lambda: core.outstanding == 2, 100)
    core.tokens_on = False
    core.prefetch = bench.cfg.prefetch
    await bench.settle()
    bench.modes.extend(["token", "token", "drop"])
    for n in (64, 30, 50):
        src.send_nowait(clean_beats(rng.randbytes(n)))
    await src.wait()
    await bench.drain()
    # tokens present but not running: dropped
    core.tokens_on = True
    await bench.wait_for(lambda: core.outstanding == core.prefetch, 100)
    core.tokens_on = False
    bench.set_ctl(run=0)
    await bench.settle()
    await phase("drop", [rng.randbytes(rng.randint(1, 100)) for _ in range(3)])
    bench.set_ctl(run=1)
    await bench.settle()
    await phase("token", [rng.randbytes(rng.randint(1, 100)) for _ in range(2)])
    core.tokens_on = True
    await bench.drain()

    # stall policy, running, no token: held with TREADY low, faults applied while held
    bench.set_ctl(stall=1)
    core.tokens_on = False
    await bench.settle()
    for _ in range(4):
        for _ in range(len(bench.ref.tokens) + 1):  # the last one finds no token
            src.send_nowait(bench.fault_dense(rng.randbytes(rng.randint(20, 200)), 0.5))
        await bench.wait_for(lambda: not bench.ref.expected and not bench.ref.tokens, 20_000)
        await ClockCycles(dut.aclk, 300)
        if dut.s0_axis_tready.value != 0 or src.idle:
            bench.fail("stall policy without a token: TREADY not held low")
        if dut.st_valid.value == 1 or int(dut.pub_ptr.value) != core.pkt_start:
            bench.fail("stall policy without a token: rows or status appeared")
        core.tokens_on = True
        await bench.drain()
        core.tokens_on = False
    # stall policy, tokens present, not running: held until running
    core.tokens_on = True
    await ClockCycles(dut.aclk, 20)
    bench.set_ctl(run=0)
    await bench.settle()
    src.send_nowait(clean_beats(rng.randbytes(100)))
    await ClockCycles(dut.aclk, 300)
    if dut.s0_axis_tready.value != 0 or dut.st_valid.value == 1:
        bench.fail("stall policy while not running: packet not held")
    bench.set_ctl(run=1)
    stall_faults_seen(bench)
    await bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def full_rate(dut):
    """Back-to-back packets at one beat per 200 MHz stream cycle, core reading a row per
    cycle: TREADY never falls."""
    bench = PktBench(dut, test_seed(2701), 5.0)
    bench.core.token_gen = lambda: bench.random_token(small=0.0)
    await bench.start(stall=False, runt_min=64)
    rng, src = bench.rng, bench.source
    for _ in range(30):
        src.send_nowait(clean_beats(rng.randbytes(rng.randint(64, 1500))))
    await src.wait()
    if src.stalls:
        bench.fail(f"TREADY fell for {src.stalls} cycles at full rate")
    await bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def runt_end_with_status_fifo_full(dut):
    """Four packet statuses outstanding (status FIFO full, the core not popping): a runt
    below RUNT_MIN, a packet closed by IDLE_GAP before its commit point, and one more runt
    end without TREADY falling, as they push no status. Then the core pops and all drains."""
    gap = 8
    bench = PktBench(dut, test_seed(2801), 5.0)
    core = bench.core
    core.token_gen = lambda: bench.random_token(small=0.0)
    core.pop_delay = (10**9, 10**9)            # hold every status
    await bench.start(stall=True, runt_min=64, idle_gap=gap)
    rng, src, dut = bench.rng, bench.source, bench.dut
    for _ in range(4):
        src.send_nowait(clean_beats(rng.randbytes(rng.randint(100, 300))))
    await src.wait()
    await bench.wait_for(lambda: len(bench.ref.expected) == 4 and not core.inflight
                         and len(core.rows) == sum(e.rows for e in bench.ref.expected), 2000)
    await ClockCycles(dut.aclk, 50)
    if len(bench.ref.expected) != 4 or dut.st_valid.value != 1 or core.delivered:
        bench.fail(f"stimulus: {len(bench.ref.expected)} statuses held, st_valid "
                   f"{dut.st_valid.value}, {core.delivered} delivered")
    core.prefetch += 1                          # one token for the runts, which keep it
    await bench.wait_for(lambda: len(bench.ref.tokens) == 1, 200)
    await bench.settle()

    stalls = src.stalls
    src.send_nowait(clean_beats(rng.randbytes(20)))
    src.send_nowait(src.no_tlast(rng.randbytes(24), gap + 3))
    src.send_nowait(clean_beats(rng.randbytes(12)))
    if not await bench.wait_for(lambda: src.idle, 2000):
        bench.fail(f"runts not taken 2000 aclk cycles after they were offered, TREADY "
                   f"{dut.s0_axis_tready.value}")
        assert False, bench.errors[0]
    await ClockCycles(dut.s0_clk, 2 * gap)
    if src.stalls != stalls:
        bench.fail(f"TREADY low for {src.stalls - stalls} cycles while runts ended with the "
                   "status FIFO full")
    if bench.ref.runts != 3 or bench.monitor.open:
        bench.fail(f"stimulus: {bench.ref.runts} runts seen, monitor open {bench.monitor.open}")
    if len(bench.ref.expected) != 4 or core.delivered:
        bench.fail(f"statuses held changed: {len(bench.ref.expected)} expected, "
                   f"{core.delivered} delivered")
    core.pop_delay, core.pop_at = (0, 0), None
    core.prefetch -= 1
    await bench.finish()
