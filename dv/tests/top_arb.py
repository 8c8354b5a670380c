"""Arbitration share by weight with write slots the bottleneck, and W streaming granted
bursts back to back once WREADY is released."""
import cocotb
from cocotb.triggers import RisingEdge, Timer

from fdm_cfg import DEF_MAX_BURST
from fdm_env import ACLK_NS, S_CLK_NS, FdmEnv, test_seed

B_LATENCY = (20, 20)   # fixed, so B returns one per burst and slots free one at a time
STREAM_LOAD = 0.85     # heaviest channel's W share against its stream rate
STREAM_RATE = 4 / S_CLK_NS   # bytes per ns, one 32-bit beat per s_clk


def w_stall_for(cfg, weights):
    """WREADY low probability that gives the heaviest channel STREAM_LOAD of its stream
    rate: W stays the bottleneck and every FIFO stays full."""
    share = max(weights) / sum(weights)
    w_rate = cfg.beat_bytes / ACLK_NS
    return 1.0 - STREAM_LOAD * STREAM_RATE / (share * w_rate)


async def send_all(env, ch, packets):
    for data in packets:
        await env.send(ch, data)


async def share_run(dut, seed, weights, rounds, label):
    """Each channel streams one long packet sized to its weight into a 4 KiB-aligned buffer,
    so every burst is MAX_BURST beats and no packet end (where the publish rule leaves the
    owner without a request) falls inside the window. WREADY is held low until the FIFOs
    are full and the data slots taken; from then on a grant happens only when a B frees a
    slot, long after the owner's sizing pipeline has refilled, so no fill grant occurs.

    Window: data AWs after the release up to the first channel's last one; every channel
    has work throughout. In steady state the grants cycle through turns of w_i bursts, so
    in K consecutive grants channel i gets K w_i / S within w_i (a partial turn at either
    end of the window), S = sum of the weights. Shares of W beats are checked to that."""
    env = FdmEnv(dut, test_seed(seed), mem_args={"b_latency": B_LATENCY})
    await env.start()
    cfg, rng = env.cfg, env.rng
    weights = weights[cfg.name]
    total_weight = sum(weights)
    # A FIFO holds more bursts than the write slots, so a channel never has its whole FIFO
    # granted and runs out of requests while it owns the turn.
    burst_bytes = DEF_MAX_BURST
    while cfg.fifo_bytes // burst_bytes <= cfg.wr_slots:
        burst_bytes //= 2
    burst_beats = burst_bytes // cfg.beat_bytes
    w_stall = w_stall_for(cfg, weights)
    env.mem.set_backpressure(w=1.0)
    packets = {}
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=4, weight=weights[ch], max_burst=burst_bytes)
        length = (rounds * weights[ch] + 4) * burst_bytes
        env.post(ch, env.alloc(length, align=4096), length)
        await env.write_tail(ch)
        packets[ch] = [rng.randbytes(length)]
    await Timer(2000, unit="ns")   # descriptors fetched
    tasks = [cocotb.start_soon(send_all(env, ch, packets[ch])) for ch in range(cfg.num_ch)]
    await Timer(int(cfg.fifo_bytes / STREAM_RATE * 1.2) + 1000, unit="ns")   # FIFOs fill
    held = len(env.mem.aw_log)
    release = env.mem.cycle
    env.mem.set_backpressure(w=w_stall)
    for task in tasks:
        await task
    await env.check()

    data = []
    for aw in env.mem.aw_log:
        rec_lo, rec_hi = env.record_region(aw["id"])
        if aw["cycle"] > release and not rec_lo <= aw["addr"] < rec_hi:
            data.append(aw)
    last_pos = {}
    for pos, aw in enumerate(data):
        last_pos[aw["id"]] = pos
    assert sorted(last_pos) == list(range(cfg.num_ch)), f"channels seen: {sorted(last_pos)}"
    window = data[:min(last_pos.values()) + 1]
    short = [(aw["id"], aw["addr"], aw["len"] + 1) for aw in window
             if aw["len"] + 1 != burst_beats]
    grants = [sum(1 for aw in window if aw["id"] == ch) for ch in range(cfg.num_ch)]
    beats = [sum(aw["len"] + 1 for aw in window if aw["id"] == ch) for ch in range(cfg.num_ch)]
    total_beats = sum(beats)
    shares = [b / total_beats for b in beats]
    expect = [w / total_weight for w in weights]
    tolerance = [w * burst_beats / total_beats for w in weights]
    cocotb.log.info(
        "ARB share cfg=%s case=%s w_stall=%.3f held_aws=%d window_bursts=%d window_beats=%d "
        "weights=%s grants=%s shares=%s expected=%s tolerance=%s",
        cfg.name, label, w_stall, held, len(window), total_beats, weights, grants,
        [round(s, 4) for s in shares], [round(e, 4) for e in expect],
        [round(t, 4) for t in tolerance])
    assert len(window) >= 4 * total_weight, f"window of {len(window)} bursts is too short"
    assert not short, f"bursts not MAX_BURST long in the window: {short[:8]}"
    bad = [(ch, round(shares[ch], 4), round(expect[ch], 4))
           for ch in range(cfg.num_ch) if abs(shares[ch] - expect[ch]) > tolerance[ch]]
    assert not bad, f"W beat share outside weight/sum +- weight bursts: {bad} (ch, got, expected)"


@cocotb.test()
async def wrr_share_by_weight(dut):
    """Different weights on every channel, up to 8 on robot-main."""
    await share_run(dut, 8801, {"main": [1, 2, 3, 4, 5, 6, 7, 8], "min": [2, 5]}, 16,
                    "weighted")


@cocotb.test()
async def wrr_share_equal_weights(dut):
    """Weight 1 everywhere: plain round robin, equal shares."""
    await share_run(dut, 8802, {"main": [1] * 8, "min": [1, 1]}, 40, "equal")


W_AHEAD_BEATS = 16   # WAheadBeats on both configurations (Specification, Configurations)


class WDrain:
    """Per-aclk count of AW handshakes against WLAST handshakes. Armed at a WREADY release
    with the bursts then accepted on AW and not yet written, it counts cycles with WVALID
    low until their last WLAST (the window). Past the window, up to the first cycle nothing
    is owed and no AW is offered, such cycles are counted apart: those bursts were granted
    after the release, when their requests came."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.aw = 0
        self.wlast = 0
        self.armed = False
        self.window_end = 0     # WLAST count at the last held burst's WLAST
        self.window = None      # cycles from release to that WLAST
        self.drained = None
        self.start = 0
        self.idle = []          # (cycles since release, bursts owed), inside the window
        self.later_idle = []    # the same past the window
        self.wready_low = 0
        self.beats = 0
        self.bursts = 0

    def arm(self, held):
        self.armed = True
        self.start = self.cycle
        self.window_end = self.wlast + held
        self.window = 0 if held == 0 else None
        self.idle = []
        self.later_idle = []
        self.wready_low = self.beats = self.bursts = 0
        self.drained = None

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.aclk)
            self.cycle += 1
            owed = self.aw - self.wlast
            in_window = self.wlast < self.window_end
            awvalid = dut.m_axi_awvalid.value == 1
            wvalid = dut.m_axi_wvalid.value == 1
            wready = dut.m_axi_wready.value == 1
            if awvalid and dut.m_axi_awready.value == 1:
                self.aw += 1
            last = wvalid and wready and dut.m_axi_wlast.value == 1
            if last:
                self.wlast += 1
            if not self.armed:
                continue
            if owed > 0 and not wvalid:
                (self.idle if in_window else self.later_idle).append(
                    (self.cycle - self.start, owed))
            if in_window:
                if wvalid and not wready:
                    self.wready_low += 1
                if wvalid and wready:
                    self.beats += 1
                    self.bursts += last
                if self.wlast == self.window_end:
                    self.window = self.cycle - self.start
            if self.aw == self.wlast and not awvalid and not in_window:
                self.armed = False
                self.drained = self.cycle - self.start


ROUNDS = {
    # three packets per channel, a quarter FIFO at most each, so a round fits during the hold
    "aligned": lambda cfg, rng: [cfg.fifo_bytes // 4] * 3,
    "mixed": lambda cfg, rng: [rng.choice([rng.randint(1, 2 * cfg.beat_bytes),
                                           rng.randint(1, cfg.fifo_bytes // 4)])
                               for _ in range(3)],
}


def burst_sizes(cfg, addr, length, max_burst):
    """Beats of each data burst of a packet, by the sizing rule: MAX_BURST, the 4 KiB
    boundary and the packet end."""
    row, end = addr // cfg.beat_bytes, (addr + length - 1) // cfg.beat_bytes + 1
    page_rows = 4096 // cfg.beat_bytes
    sizes = []
    while row < end:
        n = min(max_burst // cfg.beat_bytes, page_rows - row % page_rows, end - row)
        sizes.append(n)
        row += n
    return sizes


@cocotb.test()
async def w_back_to_back(dut):
    """WREADY held low while every channel streams a round of packets that fits its FIFO,
    so whole bursts wait and data grants stop at the W backlog cap (or with the slots
    full); then WREADY is released for good. From then until the bursts accepted on AW are
    all written, W must never idle. Rounds of MAX_BURST bursts, and of unaligned packets
    down to one-beat bursts, records between."""
    env = FdmEnv(dut, test_seed(8803), mem_args={"b_latency": B_LATENCY})
    await env.start()
    cfg, rng = env.cfg, env.rng
    # AxiRam's AW queue would hold AWREADY low past 8 bursts and hide grants from the count
    env.mem.ram.write_if.aw_channel.queue_occupancy_limit = -1
    monitor = WDrain(dut)
    cocotb.start_soon(monitor.run())
    data_slots = cfg.wr_slots   # records take no slot of their own
    max_burst = min(DEF_MAX_BURST, cfg.max_burst_limit)
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=5)
    figures = []
    for name, lengths_of in list(ROUNDS.items()) * 2:
        env.mem.set_backpressure(w=1.0)
        first_aw = len(env.mem.aw_log)
        tasks = []
        bursts = []
        for ch in range(cfg.num_ch):
            lengths = lengths_of(cfg, rng)
            offsets = (0,) if name == "aligned" else range(0, cfg.beat_bytes, 4)
            addrs = await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], offsets)
            for addr, n in zip(addrs, lengths):
                bursts += burst_sizes(cfg, addr, n, max_burst)
            tasks.append(cocotb.start_soon(
                send_all(env, ch, [rng.randbytes(n) for n in lengths])))
        for task in tasks:
            await task
        await env.streams_idle()
        # the round is in the FIFOs: wait for grants to stop
        for _ in range(100):
            count = monitor.aw
            await Timer(1000, unit="ns")
            if monitor.aw == count:
                break
        held_aws = env.mem.aw_log[first_aw:]
        held = monitor.aw - monitor.wlast
        assert held == len(held_aws), \
            f"round {name}: {held} AWs owe W, {len(held_aws)} AWs since the hold began"
        regions = [env.record_region(aw["id"]) for aw in held_aws]
        is_rec = [lo <= aw["addr"] < hi for aw, (lo, hi) in zip(held_aws, regions)]
        held_beats = sum(aw["len"] + 1 for aw in held_aws)
        rec_beats = sum(aw["len"] + 1 for aw, rec in zip(held_aws, is_rec) if rec)
        data_bursts = is_rec.count(False)
        last_data = max((i for i, rec in enumerate(is_rec) if not rec), default=None)
        before_last = sum(aw["len"] + 1 for aw in held_aws[:last_data]) if data_bursts else 0
        # Data is granted while a slot is free, a request waits and fewer than WAheadBeats
        # are owed, the burst being granted left out: so grants stop with WAheadBeats or
        # more owed, the slots full or the round all granted, and with less than
        # WAheadBeats + its largest burst owed, plus records, which the cap ignores.
        stopped_by = [why for why, met in (
            ("cap", held_beats >= W_AHEAD_BEATS),
            ("slots", data_bursts == data_slots),
            ("round", data_bursts == len(bursts))) if met]
        assert stopped_by, \
            f"round {name}: data grants stopped at {held_beats} beats owed ({data_bursts} " \
            f"bursts, {rec_beats} record beats) with a slot free, {len(bursts)} bursts in " \
            f"the round, cap {W_AHEAD_BEATS}"
        assert held_beats < W_AHEAD_BEATS + max(bursts) + rec_beats, \
            f"round {name}: {held_beats} beats owed, cap {W_AHEAD_BEATS} + largest burst " \
            f"{max(bursts)} + {rec_beats} record beats"
        assert before_last < W_AHEAD_BEATS, \
            f"round {name}: last data burst granted with {before_last} beats owed, cap " \
            f"{W_AHEAD_BEATS}"
        monitor.arm(held)
        env.mem.set_backpressure(w=0.0)
        while monitor.armed:
            await RisingEdge(dut.aclk)
        figures.append((name, held, held_beats, rec_beats, max(bursts), "+".join(stopped_by),
                        monitor.window, monitor.bursts, monitor.beats, len(monitor.idle),
                        monitor.wready_low, monitor.idle[:6], monitor.drained,
                        len(monitor.later_idle), monitor.later_idle[:6]))
        await env.wait_settled()
    for (name, held, held_beats, rec_beats, largest, stopped_by, window, bursts, beats, idle,
         wready_low, where, drained, later, later_where) in figures:
        cocotb.log.info(
            "ARB w_back_to_back cfg=%s round=%s held_bursts=%d held_beats=%d record_beats=%d "
            "largest_burst=%d stopped_by=%s window_cycles=%d bursts=%d beats=%d "
            "idle_cycles=%d wready_low=%d first_idle=%s drain_cycles=%d later_idle_cycles=%d "
            "first_later_idle=%s",
            cfg.name, name, held, held_beats, rec_beats, largest, stopped_by, window, bursts,
            beats, idle, wready_low, where, drained, later, later_where)
    await env.check()
    bad = [(f[0], f[9], f[11]) for f in figures if f[9]]
    assert not bad, f"W idle while bursts held at the release were pending (round, cycles, " \
        f"[(cycles after release, bursts owed)]): {bad}"
