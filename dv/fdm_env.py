"""Top-level cocotb environment for fdm_tb: clocks, resets, register bus, rings, streams,
memory, bus event log and the end-of-test check against the transaction model."""
import bisect
import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Lock, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource
from cocotbext.wishbone.driver import WBOp, WishboneMaster

import fdm_cfg
from fdm_cfg import CFGS, CTRL_ENABLE, CTRL_STALL, CTRL_WEIGHT_LSB, ch_reg
from fdm_badsrc import BadStreamSource
from fdm_mem import FdmMemory
from fdm_model import FdmModel, counter_matches
from fdm_monitor import StreamMonitor

ACLK_NS = 2.0
S_CLK_NS = 5.0
WB_CLK_NS = 10.0

# fdm_tb names the data ports dat_w/dat_r; the driver's own names are datwr/datrd
WB_SIGNALS = {"cyc": "cyc", "stb": "stb", "we": "we", "adr": "adr",
              "datwr": "dat_w", "datrd": "dat_r", "ack": "ack"}

RING_REGION = 0x0001_0000     # rings, 64 KiB per channel
RING_STRIDE = 0x0001_0000
BUF_REGION = 0x0010_0000      # packet buffers, bump-allocated with guard bands
GUARD_BYTES = 64
GUARD_VALUE = 0xA5
FAR_BYTES = 0x10_0000         # expected bytes this far past the buffers are checked run by run


def cfg_from_env():
    return CFGS[os.environ.get("FDM_CFG", "main")]


def test_seed(default):
    """Fixed seed per test; FDM_SEED overrides it for a reproduction run."""
    seed = int(os.environ.get("FDM_SEED", default))
    cocotb.log.info("seed=%d", seed)
    return seed


def to_int(value):
    """Bus value as int, or None when it holds X or Z."""
    try:
        return int(value)
    except ValueError:
        return None


class RegBus:
    """Wishbone B4 pipelined master with STALL; one operation per bus cycle."""

    def __init__(self, dut, clock):
        self.master = WishboneMaster(dut, "wb", clock, width=32, timeout=2000,
                                     signals_dict=WB_SIGNALS)
        self.lock = Lock()

    async def read(self, addr):
        async with self.lock:
            res = await self.master.send_cycle([WBOp(adr=addr)])
        return to_int(res[0].datrd), res[0].ack == 2

    async def write(self, addr, value, sel=0xF):
        async with self.lock:
            res = await self.master.send_cycle([WBOp(adr=addr, dat=value, sel=sel)])
        return res[0].ack == 2


class BusLog:
    """Per-aclk sampler of the AXI write channels for the latency and utilisation figures."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.aw_rise = []      # (cycle AWVALID rose, id, addr, len)
        self.aw_hs = []        # (cycle, id, addr, len)
        self.w_hs = []         # (cycle, last)
        self.b_hs = []         # (cycle, id, resp)
        self._aw_pending = False

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.aclk)
            self.cycle += 1
            awvalid = dut.m_axi_awvalid.value == 1
            if awvalid:
                aw = (self.cycle, int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value),
                      int(dut.m_axi_awlen.value))
                if not self._aw_pending:
                    self.aw_rise.append(aw)
                self._aw_pending = True
                if dut.m_axi_awready.value == 1:
                    self.aw_hs.append(aw)
                    self._aw_pending = False
            if dut.m_axi_wvalid.value == 1 and dut.m_axi_wready.value == 1:
                self.w_hs.append((self.cycle, dut.m_axi_wlast.value == 1))
            if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1:
                self.b_hs.append((self.cycle, int(dut.m_axi_bid.value),
                                  int(dut.m_axi_bresp.value)))

    def max_in_flight(self):
        """Writes the master has started (AWVALID up) and not yet seen B for; a B retires
        its write before an AW of the same cycle counts."""
        events = [(c, 1) for c, *_ in self.aw_rise] + [(c, -1) for c, *_ in self.b_hs]
        level = peak = 0
        for _, step in sorted(events):
            level += step
            peak = max(peak, level)
        return peak

    def w_figures(self):
        """W utilisation from first to last beat, and idle cycles between bursts."""
        if not self.w_hs:
            return 0.0, [], 0, 0
        span = self.w_hs[-1][0] - self.w_hs[0][0] + 1
        gaps = []
        for (c0, last0), (c1, _) in zip(self.w_hs, self.w_hs[1:]):
            if last0:
                gaps.append(c1 - c0 - 1)
        bursts = sum(1 for _, last in self.w_hs if last)
        return len(self.w_hs) / span, gaps, span, bursts

    def record_latencies(self, env):
        """Per matched completion record: aclk cycles from its packet's last data B to the
        record's AWVALID."""
        return [lat for _, _, lat in self.record_match(env)[0]]

    def record_match(self, env):
        """Match every record AW to its packet: ([(ch, ring index, latency)], [problems]).
        Bursts of one ID return B in AW order; packets are told apart by buffer, records by
        ring slot and how often the slot was written. A record with no data write of its
        packet before it, or whose last data write has no B, is a problem, and so is a data
        AW in no posted buffer of its channel."""
        matched, problems = [], []
        beat = env.cfg.beat_bytes
        b_by_id = {}
        for cycle, bid, _ in self.b_hs:
            b_by_id.setdefault(bid, []).append(cycle)
        aw_by_id = {}
        for cycle, awid, addr, _ in self.aw_hs:
            aw_by_id.setdefault(awid, []).append((cycle, addr))
        rise_of = {}
        for cycle, awid, addr, _ in self.aw_rise:
            rise_of.setdefault((awid, addr), []).append(cycle)
        for ch, buffers in env.buffers.items():
            if ch not in env.ring_base:
                continue
            rec_lo, rec_hi = env.record_region(ch)
            size = 1 << env.ring_log2[ch]
            order = sorted(range(len(buffers)), key=lambda k: buffers[k][0])
            starts = [buffers[k][0] - buffers[k][0] % beat for k in order]
            aws = aw_by_id.get(ch, [])
            bs = b_by_id.get(ch, [])
            last_data = {}     # ring index -> position of its last data AW
            rec_pos = {}
            seen = {}
            for pos, (_, addr) in enumerate(aws):
                if rec_lo <= addr < rec_hi:
                    slot = (addr - rec_lo) // 16
                    index = slot + size * seen.get(slot, 0)
                    seen[slot] = seen.get(slot, 0) + 1
                    rec_pos[index] = pos
                    continue
                k = bisect.bisect_right(starts, addr) - 1
                if k < 0 or addr >= buffers[order[k]][0] + buffers[order[k]][1]:
                    problems.append(f"ch{ch} data AW 0x{addr:x} in no posted buffer")
                    continue
                last_data[order[k]] = pos
            for index, pos in sorted(rec_pos.items()):
                data_pos = last_data.get(index)
                if data_pos is None or data_pos > pos:
                    problems.append(f"ch{ch} record {index}: no data write of its packet before it")
                    continue
                if data_pos >= len(bs):
                    problems.append(f"ch{ch} record {index}: its packet's last data write has no B")
                    continue
                addr = aws[pos][1]
                rises = [c for c in rise_of.get((ch, addr), []) if c <= aws[pos][0]]
                rise = rises[-1] if rises else aws[pos][0]
                matched.append((ch, index, rise - bs[data_pos]))
        return matched, problems

    def record_errors(self, env, lo, hi):
        """Problems of record_match, records outside [lo, hi] cycles, and model records
        with no record write on the bus; returns (latencies, errors)."""
        matched, errors = self.record_match(env)
        for ch, index, lat in matched:
            if not lo <= lat <= hi:
                errors.append(f"ch{ch} record {index}: AWVALID {lat} cycles after its "
                              f"packet's last data B, allowed {lo}..{hi}")
        on_bus = {(ch, index) for ch, index, _ in matched}
        for ch in env.ring_base:
            for rec in env.model.records(ch):
                if (ch, rec["index"]) not in on_bus:
                    errors.append(f"ch{ch} record {rec['index']}: the model expects it, "
                                  f"no matched record write on the bus")
        return [lat for _, _, lat in matched], errors


class JitterClock:
    """Clock whose every half period is drawn from [lo/2, hi/2] ns (1 ps grid)."""

    def __init__(self, signal, lo_ns, hi_ns, seed):
        self.signal = signal
        self.lo_ps = int(lo_ns * 500)
        self.hi_ps = int(hi_ns * 500)
        self.rng = random.Random(seed)

    async def run(self):
        self.signal.value = 0
        while True:
            await Timer(self.rng.randint(self.lo_ps, self.hi_ps), unit="ps")
            self.signal.value = 1
            await Timer(self.rng.randint(self.lo_ps, self.hi_ps), unit="ps")
            self.signal.value = 0


class FdmEnv:
    """One DUT instance with its model. s_clk maps a channel to a period in ns, or to a
    (lo, hi) pair for a randomized period; bad_channels get a BadStreamSource. mem_args:
    b_latency, r_latency as (min, max) aclk cycles; aw_stall, w_stall, ar_stall as the
    probability READY is held low in a cycle; aw_backlog as the number of accepted AWs
    waiting for their last W beat at which AWREADY goes low (FdmMemory.set_aw_backlog)."""

    def __init__(self, dut, seed, s_clk=None, bad_channels=(), mem_args=None,
                 max_cycles=400_000, bus_log=False):
        self.dut = dut
        self.cfg = cfg_from_env()
        self.seed = seed
        self.rng = random.Random(seed)
        self.s_clk = {ch: S_CLK_NS for ch in range(self.cfg.num_ch)}
        self.s_clk.update(s_clk or {})
        self.bad_channels = set(bad_channels)
        self.mem_args = mem_args or {}
        self.max_cycles = max_cycles
        self.model = FdmModel(self.cfg)
        self.mem = None
        self.bus = None
        self.sources = {}
        self.monitors = {}
        self.log = BusLog(dut) if bus_log else None
        self.ring_base = {}
        self.ring_log2 = {}
        self.tail = {ch: 0 for ch in range(self.cfg.num_ch)}
        self.ctrl = {ch: 0 for ch in range(self.cfg.num_ch)}
        self.backdoor = {}     # addr -> byte the testbench wrote by backdoor
        self.guards = []       # (lo, hi) guard bands, filled with GUARD_VALUE
        self.buffers = {ch: [] for ch in range(self.cfg.num_ch)}
        self._next_buf = BUF_REGION
        self.addr_base = 0     # rings and buffers go at addr_base + the regions above
        self._regions = {}     # addr_base -> end of its buffers, for bases left behind
        self.packets_seen = {ch: 0 for ch in range(self.cfg.num_ch)}
        self.s_clocks = {}     # ch -> cocotb Clock of a fixed-period stream clock

    # ---------------------------------------------------------------- start-up

    def slowest_ns(self):
        periods = [ACLK_NS, WB_CLK_NS]
        for p in self.s_clk.values():
            periods.append(max(p) if isinstance(p, tuple) else p)
        return max(periods)

    async def start(self):
        dut = self.dut
        dut.aresetn.value = 0
        dut.wb_rstn.value = 0
        for ch in range(8):
            getattr(dut, f"s{ch}_rstn").value = 0
            getattr(dut, f"s{ch}_axis_tvalid").value = 0
        for ch in range(self.cfg.num_ch, 8):
            getattr(dut, f"s{ch}_clk").value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_arready.value = 0
        dut.m_axi_rvalid.value = 0

        # Resets settle before the first clock edge, so no assertion samples power-up state.
        await Timer(1, unit="ns")
        Clock(dut.aclk, ACLK_NS, unit="ns").start()
        Clock(dut.wb_clk, WB_CLK_NS, unit="ns").start()
        for ch in range(self.cfg.num_ch):
            period = self.s_clk[ch]
            clk = getattr(dut, f"s{ch}_clk")
            if isinstance(period, tuple):
                cocotb.start_soon(JitterClock(clk, period[0], period[1],
                                              self.seed * 31 + ch).run())
            else:
                self.s_clocks[ch] = Clock(clk, period, unit="ns")
                self.s_clocks[ch].start()
        cocotb.log.info("cfg=%s s_clk=%s", self.cfg.name, self.s_clk)

        self.mem = FdmMemory(dut, self.cfg, dut.aclk, dut.aresetn, self.seed)
        self.mem.hold_reset(True)   # until the release below
        args = self.mem_args
        self.mem.set_latency(b=args.get("b_latency"), r=args.get("r_latency"))
        self.mem.set_backpressure(aw=args.get("aw_stall", 0.0), w=args.get("w_stall", 0.0),
                                  ar=args.get("ar_stall", 0.0))
        self.mem.set_aw_backlog(args.get("aw_backlog"))
        self.mem.set_allowed(self.model.allowed_ranges)
        self.bus = RegBus(dut, dut.wb_clk)
        for ch in range(self.cfg.num_ch):
            clk = getattr(dut, f"s{ch}_clk")
            rst = getattr(dut, f"s{ch}_rstn")
            if ch in self.bad_channels:
                self.sources[ch] = BadStreamSource(dut, ch, clk, self.seed * 17 + ch)
            else:
                bus = AxiStreamBus.from_prefix(dut, f"s{ch}_axis")
                self.sources[ch] = AxiStreamSource(bus, clk, rst, reset_active_level=False)
                # it sees s_rstn only from its next edge: idle until the release, as TREADY
                # may be X while the synchronously asserted reset takes effect
                self.sources[ch].assert_reset(True)
                self.sources[ch].log.setLevel(logging.WARNING)   # one INFO line per frame otherwise
            self.monitors[ch] = StreamMonitor(
                dut, ch, clk, self._on_packet,
                idle_gap_getter=lambda ch=ch: self.model.reg_read(ch, "IDLE_GAP"))
        if self.log:
            cocotb.start_soon(self.log.run())
        cocotb.start_soon(self._watchdog())

        await Timer(int(self.slowest_ns() * 6), unit="ns")
        dut.aresetn.value = 1
        dut.wb_rstn.value = 1
        self.mem.hold_reset(False)
        for ch in range(self.cfg.num_ch):
            getattr(dut, f"s{ch}_rstn").value = 1
            if isinstance(self.sources[ch], AxiStreamSource):
                self.sources[ch].assert_reset(False)
        await Timer(int(self.slowest_ns() * 6), unit="ns")
        # Software waits for CTRL.soft_reset = 0 after a reset before TAIL and enable.
        for ch in range(self.cfg.num_ch):
            start = get_sim_time("ns")
            while (await self.ch_read(ch, "CTRL")) & fdm_cfg.CTRL_SOFT_RESET:
                assert get_sim_time("ns") - start < 10_000, f"ch{ch} soft reset pending after power-up"

    def _on_packet(self, ch, pkt):
        self.packets_seen[ch] += 1
        self.model.packet(ch, pkt)

    async def _watchdog(self):
        await ClockCycles(self.dut.aclk, self.max_cycles)
        raise AssertionError(f"watchdog: test still running after {self.max_cycles} aclk cycles")

    # ------------------------------------------------------------------ resets

    async def pulse_aresetn(self, ns=None):
        self.dut.aresetn.value = 0
        await Timer(int(ns or self.slowest_ns() * 4), unit="ns")
        self.dut.aresetn.value = 1
        for ch in range(self.cfg.num_ch):
            self.tail[ch] = 0  # the block reset clears TAIL; CTRL keeps all but enable

    async def pulse_wb_rstn(self, ns=None):
        open_now = [ch for ch, mon in self.monitors.items() if mon.open]  # framing is kept
        self.dut.wb_rstn.value = 0
        self.model.wb_reset(mid_packet=open_now)
        await Timer(int(ns or self.slowest_ns() * 4), unit="ns")
        self.dut.wb_rstn.value = 1
        for ch in range(self.cfg.num_ch):
            self.tail[ch] = 0
            self.ctrl[ch] = 0

    async def pulse_s_rstn(self, ch, ns=None):
        rst = getattr(self.dut, f"s{ch}_rstn")
        mid_packet = self.monitors[ch].open  # read before the reset clears the monitor
        rst.value = 0
        self.model.stream_reset(ch, mid_packet)
        await Timer(int(ns or self.slowest_ns() * 4), unit="ns")
        rst.value = 1
        self.tail[ch] = 0

    # --------------------------------------------------------------- registers

    async def reg_read(self, addr):
        """(value, err) of one Wishbone read."""
        return await self.bus.read(addr)

    async def reg_write(self, addr, value, sel=0xF):
        return await self.bus.write(addr, value, sel)

    async def ch_write(self, ch, name, value, check=True):
        """Channel register write to both DUT and model; ERR and read-back must agree."""
        err = await self.bus.write(ch_reg(ch, name), value)
        model_err, readback = self.model.reg_write(ch, name, value)
        assert err == bool(model_err), \
            f"ch{ch} {name} <= {value:#x}: ERR {err}, model expects {bool(model_err)}"
        if check and readback is not None:
            got, rerr = await self.bus.read(ch_reg(ch, name))
            assert not rerr, f"ch{ch} {name}: read got ERR"
            assert got == readback, \
                f"ch{ch} {name} <= {value:#x}: reads {got}, model expects {readback:#x}"
        return err

    async def check_counters(self, ch, where, timeout_ns=5000, poll_ns=400):
        """All seven counters over Wishbone against the model, which must know them exactly;
        they cross from the stream domain through a resampling synchronizer, so give them
        a moment to arrive."""
        bounds = self.model.counter_bounds(ch)
        waited = 0
        while True:
            got = {name: await self.ch_read(ch, "CNT_" + name) for name in bounds}
            bad = {name: (got[name], lo, hi) for name, (lo, hi) in bounds.items()
                   if not counter_matches(got[name], lo, hi)}
            if not bad:
                break
            assert waited < timeout_ns, f"{where}: ch{ch} counters (read, model lo, hi): {bad}"
            await Timer(poll_ns, unit="ns")
            waited += poll_ns
        for name, (lo, hi) in bounds.items():
            assert lo == hi, f"{where}: ch{ch} CNT_{name} model uncertain {lo}..{hi}"
        cocotb.log.info("%s: ch%d counters %s", where, ch, got)

    async def ch_read(self, ch, name):
        value, err = await self.bus.read(ch_reg(ch, name))
        assert not err, f"ch{ch} {name}: read got ERR"
        return value

    async def soft_reset_request(self, ch, mid_packet=None):
        """Write CTRL.soft_reset (stall and weight kept, enable cleared); mid_packet
        defaults to whether the channel's input monitor has a packet open at the ACK."""
        value = (self.ctrl[ch] & ~CTRL_ENABLE) | fdm_cfg.CTRL_SOFT_RESET
        err = await self.bus.write(ch_reg(ch, "CTRL"), value)
        assert not err, f"ch{ch} CTRL soft reset: ERR"
        if mid_packet is None:
            mid_packet = self.monitors[ch].open
        self.model.soft_reset_request(ch, mid_packet)
        self.ctrl[ch] &= ~CTRL_ENABLE

    async def soft_reset_wait(self, ch, timeout_ns=400_000):
        """Poll until CTRL.soft_reset reads 0, then the model's reset is done."""
        start = get_sim_time("ns")
        while (await self.ch_read(ch, "CTRL")) & fdm_cfg.CTRL_SOFT_RESET:
            assert get_sim_time("ns") - start < timeout_ns, \
                f"ch{ch} soft reset not done after {timeout_ns} ns"
        self.model.reset_done(ch)
        self.tail[ch] = 0

    # ------------------------------------------------------------------ memory

    def set_addr_base(self, base):
        """Rings and buffers set up from now on go at base + the usual regions. The RAM
        aliases modulo its size, so bases must keep the regions apart in it."""
        self._regions[self.addr_base] = self._next_buf
        self.addr_base = base
        self._next_buf = self._regions.pop(base, base + BUF_REGION)

    def backdoor_write(self, addr, data):
        self.mem.write(addr, bytes(data))
        for k, b in enumerate(data):
            self.backdoor[addr + k] = b

    def alloc(self, length, offset=0, align=16, at=None):
        """Buffer of length bytes starting offset bytes past an aligned address, with a
        guard band either side. at places the buffer start exactly."""
        if at is None:
            start = (self._next_buf + GUARD_BYTES + align - 1) // align * align + offset
        else:
            start = at
        lo, hi = start - GUARD_BYTES, start + length + GUARD_BYTES
        assert lo >= self.addr_base + BUF_REGION - GUARD_BYTES, "buffer below the buffer region"
        self.backdoor_write(lo, bytes([GUARD_VALUE]) * GUARD_BYTES)
        self.backdoor_write(start + length, bytes([GUARD_VALUE]) * GUARD_BYTES)
        self.guards.append((lo, start))
        self.guards.append((start + length, hi))
        self._next_buf = max(self._next_buf, hi)
        return start

    # ------------------------------------------------------------------- rings

    async def setup_channel(self, ch, ring_log2=6, stall=True, weight=None, runt_min=None,
                            idle_gap=None, max_burst=None, enable=True):
        """Program ring and channel registers, then enable; TAIL stays 0."""
        base = self.addr_base + RING_REGION + RING_STRIDE * ch
        self.ring_base[ch] = base
        self.ring_log2[ch] = ring_log2
        await self.ch_write(ch, "RING_BASE_LO", base & 0xFFFF_FFFF)
        await self.ch_write(ch, "RING_BASE_HI", base >> 32)
        await self.ch_write(ch, "RING_LOG2", ring_log2)
        if runt_min is not None:
            await self.ch_write(ch, "RUNT_MIN", runt_min)
        if idle_gap is not None:
            await self.ch_write(ch, "IDLE_GAP", idle_gap)
        if max_burst is not None:
            await self.ch_write(ch, "MAX_BURST", max_burst)
        ctrl = (CTRL_STALL if stall else 0) | ((weight or fdm_cfg.DEF_WEIGHT) << CTRL_WEIGHT_LSB)
        if enable:
            ctrl |= CTRL_ENABLE
        self.ctrl[ch] = ctrl
        await self.ch_write(ch, "CTRL", ctrl, check=False)

    def post(self, ch, addr, length, own=True):
        """Write the descriptor at ring index TAIL (memory and model); TAIL is not moved."""
        index = self.tail[ch]
        slot = index % (1 << self.ring_log2[ch])
        daddr = self.ring_base[ch] + 16 * slot
        slot_addr, data = self.model.desc_write(ch, index, addr, length, own)
        assert slot_addr == daddr, f"ch{ch} slot {slot}: model puts it at {slot_addr:#x}"
        self.backdoor_write(daddr, data)
        self.buffers[ch].append((addr, length))
        self.tail[ch] = (index + 1) & 0xFFFF

    async def write_tail(self, ch):
        await self.ch_write(ch, "TAIL", self.tail[ch])

    async def post_buffers(self, ch, lengths, offsets=(0,), align=16):
        """Allocate and post one buffer per length, then move TAIL once."""
        addrs = []
        for length in lengths:
            addr = self.alloc(length, self.rng.choice(offsets), align)
            self.post(ch, addr, length)
            addrs.append(addr)
        await self.write_tail(ch)
        return addrs

    # ----------------------------------------------------------------- streams

    def set_gaps(self, ch, probability):
        """TVALID gaps: the source pauses on a fraction of stream cycles."""
        rng = random.Random(self.seed * 7 + ch)

        def gen():
            while True:
                yield rng.random() < probability
        self.sources[ch].set_pause_generator(gen())

    async def send(self, ch, data, tkeep=None):
        frame = AxiStreamFrame(list(data) if data else [0, 0, 0, 0],
                               tkeep=tkeep if data else [0, 0, 0, 0])
        await self.sources[ch].send(frame)

    async def streams_idle(self):
        for src in self.sources.values():
            if hasattr(src, "wait"):
                await src.wait()

    # ------------------------------------------------------------------- check

    async def wait_settled(self, timeout_ns=200_000, poll_ns=400):
        """Wait until every channel's HEAD and state match the model and the memory has
        nothing outstanding, then a little longer."""
        await self.streams_idle()
        waited = 0
        while True:
            done = True
            for ch in range(self.cfg.num_ch):
                head = await self.ch_read(ch, "HEAD")
                status = await self.ch_read(ch, "STATUS")
                unsure = self.model.uncertain(ch)
                if "head" not in unsure:
                    self.model.observe_head(ch, head)
                if (head != self.model.head(ch) and "head" not in unsure) or \
                        ((status & 7) != int(self.model.state(ch)) and "state" not in unsure):
                    done = False
                    break
            if done and self._mem_idle():
                break
            assert waited < timeout_ns, \
                f"not settled after {timeout_ns} ns: ch{ch} HEAD {head} STATUS {status:#x}, " \
                f"model HEAD {self.model.head(ch)} state {self.model.state(ch)!r}"
            await Timer(poll_ns, unit="ns")
            waited += poll_ns
        await Timer(2000, unit="ns")
        self.model.settle()

    def _mem_idle(self):
        return self.mem.in_flight == 0

    async def check(self):
        """End-of-test comparison of memory, registers and bus rules with the model."""
        await self.wait_settled()
        errors = []
        self._check_memory(errors)
        await self._check_registers(errors)
        self._check_records(errors)
        for err in self._mem_errors():
            errors.append(f"memory: {err}")
        for line in errors[:40]:
            cocotb.log.error("%s", line)
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
        cocotb.log.info("check passed: %s", {ch: self.model.head(ch) for ch in range(self.cfg.num_ch)})

    def _mem_errors(self):
        errors = list(self.mem.violations) + self.mem.w_unmatched()
        if self.mem.outside:
            errors.append(f"{self.mem.outside} bytes written outside allowed ranges: "
                          f"{self.mem.outside_log[:5]}")
        return errors

    def _check_memory(self, errors):
        """Every byte in the rings and buffers span: the model's expected bytes, else what
        the testbench put there (guard bands, descriptors) or zero; unknown ranges skipped."""
        runs = self.model.expected_runs()
        regions = dict(self._regions)
        regions[self.addr_base] = self._next_buf
        bases = sorted(regions)
        for base, top in zip(bases, bases[1:] + [None]):   # a base's span ends at the next
            mine = [(lo, d) for lo, d in runs if base <= lo and (top is None or lo < top)]
            self._check_span(errors, base + RING_REGION, regions[base], mine)

    def _check_span(self, errors, span_lo, next_buf, runs):
        unknown = self.model.unknown_ranges()
        allowed = self.model.allowed_ranges()
        far_lo = next_buf + FAR_BYTES
        far = [(lo, d) for lo, d in runs if lo >= far_lo]   # rings placed high up
        runs = [(lo, d) for lo, d in runs if lo < far_lo]
        span_hi = max([next_buf] + [lo + len(d) for lo, d in runs]) + 0x1000
        want = bytearray(span_hi - span_lo)
        for addr, b in self.backdoor.items():
            if span_lo <= addr < span_hi:
                want[addr - span_lo] = b
        for lo, data in far:
            actual = self.mem.read(lo, len(data))
            bad = [lo + k for k in range(len(data)) if data[k] != actual[k]]
            if bad:
                errors.append(f"{len(bad)} wrong bytes in [{lo:#x}, {lo + len(data):#x}), "
                              f"first {bad[0]:#x}: {actual[bad[0] - lo]:#04x}, expected "
                              f"{data[bad[0] - lo]:#04x}")
        for lo, data in runs:
            assert span_lo <= lo and lo + len(data) <= span_hi, f"expected bytes at {lo:#x}"
            want[lo - span_lo:lo - span_lo + len(data)] = data
        actual = self.mem.read(span_lo, span_hi - span_lo)
        for lo, hi in unknown:
            lo, hi = max(lo, span_lo), min(hi, span_hi)
            if lo < hi:
                want[lo - span_lo:hi - span_lo] = actual[lo - span_lo:hi - span_lo]
        if bytes(want) != bytes(actual):
            bad = [span_lo + k for k in range(len(want)) if want[k] != actual[k]]
            for addr in bad[:20]:
                where = "inside" if any(lo <= addr < hi for lo, hi in allowed) else "OUTSIDE"
                errors.append(f"byte {addr:#x}: {actual[addr - span_lo]:#04x}, expected "
                              f"{want[addr - span_lo]:#04x} ({where} the allowed ranges)")
            errors.append(f"{len(bad)} wrong bytes in [{span_lo:#x}, {span_hi:#x})")
        for lo, hi in self.guards:
            if not span_lo <= lo < span_hi:
                continue
            data = actual[lo - span_lo:hi - span_lo]
            hit = [lo + k for k, b in enumerate(data) if b != GUARD_VALUE]
            if hit:
                errors.append(f"guard [{lo:#x},{hi:#x}) overwritten at {hit[0]:#x} ({len(hit)} bytes)")

    async def _check_registers(self, errors):
        for ch in range(self.cfg.num_ch):
            model = self.model
            unsure = model.uncertain(ch)
            status = await self.ch_read(ch, "STATUS")
            head = await self.ch_read(ch, "HEAD")
            state, cause = status & 7, (status >> 8) & 0xF
            if "state" not in unsure and state != int(model.state(ch)):
                errors.append(f"ch{ch} state {state}, model {model.state(ch)!r}")
            if "cause" not in unsure and cause != int(model.cause(ch)):
                errors.append(f"ch{ch} cause {cause}, model {model.cause(ch)!r}")
            elif cause not in {int(c) for c in model.causes(ch)}:
                errors.append(f"ch{ch} cause {cause}, model allows {model.causes(ch)}")
            head_lo, head_hi = model.head_bounds(ch)
            if not ((head - head_lo) & 0xFFFF) <= ((head_hi - head_lo) & 0xFFFF):
                errors.append(f"ch{ch} HEAD {head}, model {head_lo}..{head_hi}")
            if int(model.cause(ch)) != 0 and "err_index" not in unsure:
                err_index = await self.ch_read(ch, "ERR_INDEX")
                if err_index != model.err_index(ch):
                    errors.append(f"ch{ch} ERR_INDEX {err_index}, model {model.err_index(ch)}")
            for name, (lo, hi) in model.counter_bounds(ch).items():
                got = await self.ch_read(ch, "CNT_" + name)
                if not counter_matches(got, lo, hi):
                    errors.append(f"ch{ch} CNT_{name} {got}, model {lo}..{hi}")

    def _check_records(self, errors):
        """Latest record in each ring slot, decoded, against the model's record list."""
        for ch, base in self.ring_base.items():
            size = 1 << self.ring_log2[ch]
            latest = {}
            for rec in self.model.records(ch):
                if not rec.get("overwritten"):
                    latest[rec["index"] % size] = rec
            for rec in self.model.maybe_records(ch):
                latest.pop(rec["index"] % size, None)
            for slot, rec in sorted(latest.items()):
                raw = self.mem.read(base + 16 * slot, 16)
                ts = int.from_bytes(raw[0:8], "little")
                nbytes = int.from_bytes(raw[8:12], "little")
                word = int.from_bytes(raw[12:16], "little")
                want_word = (1 << 30) | rec["flags"]
                if (ts, nbytes, word) != (rec["ts"], rec["bytes"], want_word):
                    errors.append(
                        f"ch{ch} record {rec['index']}: ts {ts:#x} bytes {nbytes} word {word:#x}, "
                        f"model ts {rec['ts']:#x} bytes {rec['bytes']} word {want_word:#x}")

    # --------------------------------------------------------------- figures

    def record_region(self, ch):
        base = self.ring_base[ch]
        return base, base + 16 * (1 << self.ring_log2[ch])


# ------------------------------------------------------------------ test helpers

def slot_addr(env, ch, index):
    return env.ring_base[ch] + 16 * (index % (1 << env.ring_log2[ch]))


def assert_no_record(env, ch, indices):
    """Slots still hold the descriptor software wrote: no record written over it."""
    for index in indices:
        addr = slot_addr(env, ch, index)
        want = bytes(env.backdoor[a] for a in range(addr, addr + 16))
        got = env.mem.read(addr, 16)
        assert got == want, f"ch{ch} ring index {index}: slot {got.hex()}, descriptor " \
            f"{want.hex()} expected (no record)"


async def status(env, ch):
    """(state, cause) from STATUS."""
    value = await env.ch_read(ch, "STATUS")
    return fdm_cfg.State(value & 7), fdm_cfg.Cause((value >> 8) & 0xF)
