"""Resets under traffic: a channel soft reset with writes, a record and descriptor reads in
flight and a packet half received (design review R15, R16, R17); s_rstn of one channel
(R3); wb_rstn with the master port checked, and aresetn during Wishbone cycles (R4); reads
right after wb_rstn."""
import cocotb
from cocotb.triggers import NextTimeStep, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.wishbone.driver import WBOp

import fdm_cfg
from fdm_badsrc import clean_beats
from fdm_cfg import CTRL_ENABLE, State, ch_reg
from fdm_env import FdmEnv, test_seed
from top_ingress import withdraw_from


# aclk cycles from a reset input changing to the core acting on it (two-flop synchronizer,
# the state register and the four cycles DRAINING gives the units to see it)
RESET_SEEN_CYCLES = 64


class ReadWatch:
    """AR handshakes and RLAST beats per ID, in memory-model aclk cycles."""

    def __init__(self, env):
        self.env = env
        self.ar = {}    # id -> [cycle]
        self.rlast = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.aclk)
            cycle = self.env.mem.cycle
            if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1:
                self.ar.setdefault(int(dut.m_axi_arid.value), []).append(cycle)
            if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1 \
                    and dut.m_axi_rlast.value == 1:
                self.rlast.setdefault(int(dut.m_axi_rid.value), []).append(cycle)

    def outstanding(self, ch):
        return len(self.ar.get(ch, [])) - len(self.rlast.get(ch, []))


def writes_of(env, ch):
    """(aw_log index, entry, B cycle or None) for every write of ch."""
    b_cycle = {entry["aw"]: entry["cycle"] for entry in env.mem.b_log if entry["aw"] is not None}
    return [(k, aw, b_cycle.get(k)) for k, aw in enumerate(env.mem.aw_log) if aw["id"] == ch]


def in_flight(env, ch):
    """Writes of ch on the bus without B: (data bursts, records)."""
    lo, hi = env.record_region(ch)
    data = recs = 0
    for _, aw, b in writes_of(env, ch):
        if b is None:
            if lo <= aw["addr"] < hi:
                recs += 1
            else:
                data += 1
    return data, recs


def check_all_writes_done(env, errors, before=None):
    """Every write (of AWs up to cycle `before`) got all its W beats and its B."""
    for k, aw in enumerate(env.mem.aw_log):
        if before is not None and aw["cycle"] > before:
            continue
        if aw["w_last"] is None:
            errors.append(f"AW {k} id {aw['id']} addr {aw['addr']:#x}: W never reached WLAST")
    answered = {entry["aw"] for entry in env.mem.b_log}
    for k, aw in enumerate(env.mem.aw_log):
        if (before is None or aw["cycle"] <= before) and k not in answered:
            errors.append(f"AW {k} id {aw['id']} addr {aw['addr']:#x}: no B")


def report(errors):
    for line in errors[:30]:
        cocotb.log.error("%s", line)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


class Sender:
    """Sends packets on one channel one at a time until stopped; the packet on the wire
    when stop() is called is finished (or flushed by a stream reset) and no more start."""

    def __init__(self, env, ch, lengths):
        self.env = env
        self.ch = ch
        self.lengths = lengths
        self.stopped = False
        self.sent = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        for length in self.lengths:
            if self.stopped:
                break
            await self.env.send(self.ch, self.env.rng.randbytes(length))
            await self.env.sources[self.ch].wait()
            self.sent += 1

    def stop(self):
        self.stopped = True

    async def join(self):
        await self.task


async def start_traffic(env, channels, count, lengths=(16, 1200), ring_log2=6):
    senders = {}
    for ch in channels:
        await env.setup_channel(ch, ring_log2=ring_log2)
        plan = [env.rng.randint(*lengths) for _ in range(count)]
        await env.post_buffers(ch, [(n + 3) & ~3 for n in plan], range(0, env.cfg.beat_bytes, 4))
        senders[ch] = Sender(env, ch, plan)
    return senders


# --------------------------------------------------------------------------- soft reset

@cocotb.test()
async def soft_reset_with_writes_in_flight(dut):
    """Channel 0 soft reset at a moment with data bursts, a record and a descriptor read in
    flight and a packet half received; polled and re-armed at once."""
    env = FdmEnv(dut, test_seed(9101), mem_args={"b_latency": (120, 220), "r_latency": (150, 250),
                                                  "w_stall": 0.3})
    await env.start()
    cfg, rng = env.cfg, env.rng
    ch = 0
    reads = ReadWatch(env)
    others = await start_traffic(env, range(1, cfg.num_ch), 30 if cfg.num_ch <= 2 else 8)

    # Coalescer: a count no test reaches, so any interrupt of channel 0 is spurious (R17).
    await env.setup_channel(ch, ring_log2=4)
    await env.ch_write(ch, "IRQ_COUNT", 1000)
    assert not await env.reg_write(fdm_cfg.REG_IRQ_ENABLE, 1 | 1 << 16)
    rises = []
    cocotb.start_soon(watch_irq(dut, rises))

    lengths = [rng.randint(1500, 3000) for _ in range(40)]
    for length in lengths[:2]:
        env.post(ch, env.alloc((length + 3) & ~3), (length + 3) & ~3)
    await env.write_tail(ch)
    sender = Sender(env, ch, lengths)

    # Post one descriptor at a time, so a descriptor read is often outstanding; stop at
    # the first moment everything the corner case asks for is in flight.
    posted = 2
    found = None
    for _ in range(400):
        if posted - sender.sent < 3 and posted < len(lengths):
            n = (lengths[posted] + 3) & ~3
            env.post(ch, env.alloc(n), n)
            await env.write_tail(ch)
            posted += 1
        for _ in range(100):
            await RisingEdge(dut.aclk)
            data, recs = in_flight(env, ch)
            half = env.monitors[ch].open and len(env.monitors[ch].data) >= 256
            if data and recs and half and reads.outstanding(ch):
                found = (data, recs, len(env.monitors[ch].data), reads.outstanding(ch))
                break
        if found:
            break
    assert found, "stimulus: never had data, record, descriptor read and an open packet at once"
    sender.stop()
    fragment_index = env.model.chans[ch].claim          # the open packet's descriptor
    fragment_slot = env.ring_base[ch] + 16 * (fragment_index % (1 << env.ring_log2[ch]))
    await env.soft_reset_request(ch)
    assert env.model.chans[ch].fragment_next, "the packet was not open at the request"
    data, recs = in_flight(env, ch)
    cocotb.log.info("soft reset at: %d data bursts, %d records, %d bytes of the open packet, "
                    "%d descriptor reads; at the ACK %d data, %d records, %d reads",
                    *found, data, recs, reads.outstanding(ch))

    # R16: soft_reset reads 1 until done; enable, TAIL and ring writes get ERR meanwhile.
    # A write is judged only if CTRL still reads soft_reset = 1 after it; later attempts
    # are harmless if they land after the reset (TAIL 0, the ring base it already has).
    errors = []
    polls = 0
    attempts = [("CTRL", env.ctrl[ch] | CTRL_ENABLE)]
    while (await env.ch_read(ch, "CTRL")) & fdm_cfg.CTRL_SOFT_RESET:
        polls += 1
        results = []
        for name, value in attempts:
            err = await env.reg_write(ch_reg(ch, name), value)
            model_err, _ = env.model.reg_write(ch, name, value)
            assert model_err
            results.append((name, value, err))
        if (await env.ch_read(ch, "CTRL")) & fdm_cfg.CTRL_SOFT_RESET:
            errors += [f"{name} <= {value:#x} while the soft reset is pending: ACK, expected ERR"
                       for name, value, err in results if not err]
        else:
            assert polls > 1, "stimulus: the soft reset finished within the first poll"
        attempts = [("TAIL", 0), ("RING_BASE_LO", env.ring_base[ch])]
        assert get_sim_time("ns") < 2_000_000, "soft reset never completed"
    done_cycle = env.mem.cycle
    env.model.reset_done(ch)
    env.tail[ch] = 0
    assert polls, "CTRL.soft_reset read 0 right after the request"
    cocotb.log.info("soft reset done after %d polls", polls)
    status, head, tail = [await env.ch_read(ch, n) for n in ("STATUS", "HEAD", "TAIL")]
    if (status & 7, head, tail) != (State.DISABLED, 0, 0):
        errors.append(f"after the reset: STATUS {status:#x} HEAD {head} TAIL {tail}, "
                      "expected DISABLED, 0, 0")
    raw = env.mem.read(fragment_slot, 16)
    if raw[15] & 0x40 or not raw[15] & 0x80:
        errors.append(f"ring slot of the open packet (index {fragment_index}) was written: "
                      f"{raw.hex()}")

    # Re-arm at once, from index 0 (the ring registers are writable again).
    env.buffers[ch] = []
    await env.setup_channel(ch, ring_log2=4)
    rearm_cycle = env.mem.cycle
    plan = [rng.randint(16, 900) for _ in range(6)]
    await env.post_buffers(ch, [(n + 3) & ~3 for n in plan], range(0, cfg.beat_bytes, 4))
    await sender.join()                                # the fragment ends
    for length in plan:
        await env.send(ch, rng.randbytes(length))
    for s in others.values():
        await s.join()
    await env.wait_settled()

    # Every write issued before the reset completed (all W beats, B before done), none
    # between done and re-arm, and after the re-arm only the new ring and buffers.
    lo, hi = env.record_region(ch)
    new_bufs = env.buffers[ch]
    for k, aw, b in writes_of(env, ch):
        if aw["cycle_valid"] <= done_cycle:
            if b is None or b > done_cycle:
                errors.append(f"write {k} at {aw['addr']:#x} answered at {b}, after the reset "
                              f"completed at {done_cycle}")
        elif aw["cycle_valid"] <= rearm_cycle:
            errors.append(f"write {k} at {aw['addr']:#x} issued after the reset completed")
        elif not (lo <= aw["addr"] < lo + 16 * len(new_bufs)
                  or any(a - a % cfg.beat_bytes <= aw["addr"] < a + n for a, n in new_bufs)):
            errors.append(f"write {k} at {aw['addr']:#x} after the re-arm is not in the new ring")
    check_all_writes_done(env, errors)
    ars_before = sum(1 for c in reads.ar.get(ch, []) if c <= done_cycle)
    answered = sum(1 for c in reads.rlast.get(ch, []) if c <= done_cycle)
    if ars_before != answered:
        errors.append(f"{ars_before} descriptor reads before the reset completed, "
                      f"{answered} answered by then")
    first_new = [aw for aw in env.mem.ar_log if aw["id"] == ch and aw["cycle"] > rearm_cycle]
    if not first_new or first_new[0]["addr"] != env.ring_base[ch]:
        errors.append(f"first descriptor read after the re-arm at "
                      f"{first_new[0]['addr'] if first_new else None}, expected slot 0")
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    if status or rises:
        errors.append(f"spurious interrupt: IRQ_STATUS {status:#x}, irq rose at {rises}")
    report(errors)
    await env.check()


async def watch_irq(dut, rises):
    while True:
        await RisingEdge(dut.irq)
        rises.append(get_sim_time("ns"))


# --------------------------------------------------------------------------- s_rstn

@cocotb.test()
async def stream_reset_under_traffic(dut):
    """s_rstn of channel 0 pulsed mid-packet with its writes in flight: the other channels
    lose nothing, channel 0 writes nothing new and no record without data; it works after
    re-init (R3)."""
    env = FdmEnv(dut, test_seed(9201), mem_args={"b_latency": (80, 160), "w_stall": 0.2})
    await env.start()
    cfg, rng = env.cfg, env.rng
    ch = 0
    senders = await start_traffic(env, range(cfg.num_ch), 12 if cfg.num_ch <= 2 else 6,
                                  lengths=(400, 2500))
    for _ in range(20_000):
        await RisingEdge(dut.aclk)
        data, _ = in_flight(env, ch)
        if data and env.monitors[ch].open and len(env.monitors[ch].data) >= 200 \
                and senders[ch].sent >= 2:
            break
    else:
        assert False, "stimulus: never mid-packet with writes in flight"
    senders[ch].stop()
    pulse_cycle = env.mem.cycle
    await env.pulse_s_rstn(ch)
    await senders[ch].join()

    # Drained and DISABLED with HEAD 0 (the model is already there).
    for _ in range(200):
        status = await env.ch_read(ch, "STATUS")
        if status & 7 == State.DISABLED and await env.ch_read(ch, "HEAD") == 0:
            break
        await Timer(500, unit="ns")
    else:
        assert False, f"channel {ch} not DISABLED after s_rstn: STATUS {status:#x}"
    await Timer(2000, unit="ns")
    quiet_end = env.mem.cycle
    errors = []
    for k, aw, _ in writes_of(env, ch):
        if pulse_cycle + RESET_SEEN_CYCLES < aw["cycle_valid"] <= quiet_end:
            errors.append(f"write {k} at {aw['addr']:#x} issued at {aw['cycle_valid']}, "
                          f"s_rstn at {pulse_cycle}")
    report(errors)

    env.buffers[ch] = []
    await env.setup_channel(ch, ring_log2=5)
    plan = [rng.randint(16, 1500) for _ in range(8)]
    await env.post_buffers(ch, [(n + 3) & ~3 for n in plan], range(0, cfg.beat_bytes, 4))
    for length in plan:
        await env.send(ch, rng.randbytes(length))
    for s in senders.values():
        await s.join()
    await env.check()
    check_all_writes_done(env, errors)
    report(errors)


# --------------------------------------------------------------------------- wb_rstn

@cocotb.test()
async def control_reset_under_traffic(dut):
    """wb_rstn pulsed while a burst is half sent: the master port keeps every AXI rule
    (checked by the memory wrapper), every burst ends with WLAST and gets its B, records
    of packets that completed before stay; all channels work after re-init."""
    env = FdmEnv(dut, test_seed(9301), mem_args={"b_latency": (40, 120), "w_stall": 0.3})
    await env.start()
    cfg, rng = env.cfg, env.rng
    senders = await start_traffic(env, range(cfg.num_ch), 12 if cfg.num_ch <= 2 else 5,
                                  lengths=(300, 2000))
    for _ in range(40_000):
        await RisingEdge(dut.aclk)
        await ReadOnly()
        owed = [aw for aw in env.mem.aw_log if aw["w_first"] is not None and aw["w_last"] is None]
        if owed and owed[0]["len"] >= 3 and all(s.sent >= 1 for s in senders.values()):
            break
    else:
        assert False, "stimulus: never caught a burst half sent"
    await NextTimeStep()                  # leave ReadOnly before anything is driven
    # No packet may start after the pulse: a channel between packets would see its next
    # one during the drain, where the specification leaves the drop count open.
    for s in senders.values():
        s.stop()
    while not all(s.task.done() or env.monitors[ch].open for ch, s in senders.items()):
        await RisingEdge(dut.aclk)
    sent = {ch: s.sent for ch, s in senders.items()}
    open_now = [ch for ch in senders if env.monitors[ch].open]
    async with env.bus.lock:              # no Wishbone cycle across the control reset
        await env.pulse_wb_rstn()
    for s in senders.values():
        await s.join()
    cocotb.log.info("wb_rstn with packets open on %s", open_now)
    for ch, s in senders.items():
        assert s.sent == sent[ch] + (ch in open_now), f"ch{ch} started a packet after wb_rstn"
    await Timer(20_000, unit="ns")        # every channel drains and flushes
    errors = []
    for ch in range(cfg.num_ch):
        status = await env.ch_read(ch, "STATUS")
        if status & 7 != State.DISABLED:
            errors.append(f"ch{ch} STATUS {status:#x} after wb_rstn, expected DISABLED")
    check_all_writes_done(env, errors)
    errors += env.mem.violations
    report(errors)

    plans = {}
    for ch in range(cfg.num_ch):
        env.buffers[ch] = []
        await env.setup_channel(ch, ring_log2=5)
        plans[ch] = [rng.randint(16, 1200) for _ in range(4)]
        await env.post_buffers(ch, [(n + 3) & ~3 for n in plans[ch]], range(0, cfg.beat_bytes, 4))
    tasks = [cocotb.start_soon(send_list(env, ch, plan)) for ch, plan in plans.items()]
    for task in tasks:
        await task
    await env.check()
    check_all_writes_done(env, errors)
    report(errors)


async def send_list(env, ch, lengths):
    for length in lengths:
        await env.send(ch, env.rng.randbytes(length))


# --------------------------------------------------------------------------- aresetn

@cocotb.test()
async def block_reset_during_wishbone_cycle(dut):
    """aresetn falls at several points around an accepted Wishbone read or write: each
    cycle still gets its ACK or ERR (the driver times out otherwise); afterwards enables
    read 0 and the block works."""
    env = FdmEnv(dut, test_seed(9401))
    await env.start()
    cfg = env.cfg
    ch = cfg.num_ch - 1
    cases = [(k % 2 == 1, offset) for k, offset in enumerate((0, 1, 3, 5, 7, 9, 10, 12, 15, 20))]
    cases += [(False, -5), (True, -5), (False, -20)]   # strobe first offered during the reset
    for write, offset_ns in cases:
        await env.setup_channel(ch, ring_log2=3)
        addr = ch_reg(ch, "RUNT_MIN") if write else fdm_cfg.REG_ID
        if offset_ns >= 0:
            op = cocotb.start_soon(env.reg_write(addr, 1) if write else env.reg_read(addr))
            await accepted_stb(dut)
            await Timer(offset_ns * 1000 + 500, unit="ps")   # off the clock edges
            env.model.block_reset()
            await env.pulse_aresetn()
        else:
            env.model.block_reset()
            pulse = cocotb.start_soon(env.pulse_aresetn())
            await Timer(-offset_ns, unit="ns")
            op = cocotb.start_soon(env.reg_write(addr, 1) if write else env.reg_read(addr))
            await pulse
        result = await op
        label = f"{'write' if write else 'read'} with aresetn at {offset_ns:+d} ns"
        if write:
            assert result is False, f"{label}: ERR"
        else:
            value, err = result
            assert not err and value == fdm_cfg.ID_VALUE, f"{label}: {value!r} err={err}"
        await Timer(200, unit="ns")
        ctrl = await env.ch_read(ch, "CTRL")
        assert not ctrl & CTRL_ENABLE, f"{label}: CTRL {ctrl:#x}, enable survived aresetn"
        base = await env.ch_read(ch, "RING_BASE_LO")
        assert base == env.ring_base[ch], \
            f"{label}: RING_BASE_LO {base:#x}, expected {env.ring_base[ch]:#x} kept"
    for ch in range(cfg.num_ch):
        env.buffers[ch] = []
        await env.setup_channel(ch, ring_log2=4, runt_min=1)
        await env.post_buffers(ch, [512, 512])
        for _ in range(2):
            await env.send(ch, env.rng.randbytes(env.rng.randint(1, 512)))
    await env.check()


async def accepted_stb(dut):
    """Return at the wb_clk edge that accepts a strobe (CYC, STB, not STALL)."""
    while True:
        await RisingEdge(dut.wb_clk)
        if dut.wb_cyc.value == 1 and dut.wb_stb.value == 1 and dut.wb_stall.value == 0:
            return


# --------------------------------------------------------------------------- wb_rstn reads

READ_WINDOW_NS = 300


async def poll(env, ch, name, want, what, timeout_ns=20_000):
    start = get_sim_time("ns")
    while (got := await env.ch_read(ch, name)) != want:
        assert get_sim_time("ns") - start < timeout_ns, f"stimulus: {what}: {name} reads {got}"
    return got


@cocotb.test()
async def reads_right_after_control_reset(dut):
    """CNT_PROTO non-zero, GLB_ERR[0] set, channel 0 HALTED on a DECERR with HEAD 3; wb_rstn
    for 15 ns; then those registers read back to back from the first access the slave
    accepts, for 300 ns: counters, GLB_ERR and ERR_INDEX read what the model keeps; HEAD
    and STATUS read the state before the soft reset wb_rstn causes, its drain, then its
    end, in that order. Never a reset value."""
    env = FdmEnv(dut, test_seed(9402), bad_channels=(0,), mem_args={"b_latency": (10, 30)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    ch, idle = 0, cfg.num_ch - 1
    src = env.sources[ch]
    await env.setup_channel(ch, ring_log2=3, stall=True)
    await Timer(1000, unit="ns")                      # the policy reaches the stream side

    # PROTO: TVALID withdrawn while the packet waits for a descriptor
    data = rng.randbytes(80)
    src.send_nowait(withdraw_from(clean_beats(data), 0, 1, cycles=3))
    await Timer(2000, unit="ns")
    lengths = [80, 200, 300, 400]
    addrs = [env.alloc(n) for n in lengths]
    env.model.error_range(addrs[3], addrs[3] + 400, "DECERR")
    env.mem.error_range(addrs[3], addrs[3] + 400, "DECERR")
    for addr, n in zip(addrs, lengths):
        env.post(ch, addr, n)
    await env.write_tail(ch)
    await src.wait()
    for n in lengths[1:]:
        await src.send(clean_beats(rng.randbytes(n)))
    await poll(env, ch, "STATUS", int(State.HALTED) | int(env.model.cause(ch)) << 8, "halt")
    env.mem.stray_b(idle)                              # GLB_ERR[0]
    start = get_sim_time("ns")
    while (await env.reg_read(fdm_cfg.REG_GLB_ERR))[0] != 1:
        assert get_sim_time("ns") - start < 5000, "stimulus: GLB_ERR[0] never set"
    assert env.model.counters(ch)["PROTO"] >= 1, "stimulus: no PROTO packet seen"
    assert env.model.head(ch) == 3 and env.model.cause(ch) != 0, "stimulus: no halt at index 3"

    names = ("HEAD", "CNT_PROTO", "STATUS", "ERR_INDEX")
    targets = [(name, ch_reg(ch, name)) for name in names] + [("GLB_ERR", fdm_cfg.REG_GLB_ERR)]
    errors = []
    for first in range(len(targets)):                 # each register read first once
        label = f"wb_rstn round {first}"
        before = {name: env.model.reg_read(ch, name) for name in names}
        for name, want in before.items():
            got = await env.ch_read(ch, name)
            assert got == want, f"{label}: before wb_rstn {name} reads {got:#x}, model {want:#x}"
        reads = []
        order_of_reads = targets[first:] + targets[:first]
        async with env.bus.lock:                       # no Wishbone cycle across the reset
            await env.pulse_wb_rstn(15)
            end = get_sim_time("ns") + READ_WINDOW_NS
            k = 0
            while get_sim_time("ns") < end:
                name, addr = order_of_reads[k % len(targets)]
                res = await env.bus.master.send_cycle([WBOp(adr=addr)])
                reads.append((get_sim_time("ns"), name, to_value(res[0].datrd), res[0].ack == 2))
                k += 1
        after = {name: env.model.reg_read(ch, name) for name in names}
        cocotb.log.info("%s: %d reads in %d ns after wb_rstn: %s", label, len(reads),
                        READ_WINDOW_NS, [(n, v) for _, n, v, _ in reads])
        assert len(reads) >= len(targets), f"stimulus: only {len(reads)} reads in the window"
        drain = int(State.DRAINING) | (after["STATUS"] & ~7)
        order = {"STATUS": [before["STATUS"], drain, after["STATUS"]],
                 "HEAD": [before["HEAD"], after["HEAD"]]}
        steady = {"CNT_PROTO": after["CNT_PROTO"], "ERR_INDEX": after["ERR_INDEX"], "GLB_ERR": 1}
        assert (steady["CNT_PROTO"], steady["ERR_INDEX"]) == (before["CNT_PROTO"], before["ERR_INDEX"])
        reached = {name: 0 for name in order}
        for t, name, value, err in reads:
            shown = "X" if value is None else f"{value:#x}"
            if err or value is None:
                errors.append(f"{label}, {t:.0f} ns: {name} read {shown}, ERR {err}")
            elif name in steady and value != steady[name]:
                errors.append(f"{label}, {t:.0f} ns: {name} reads {shown}, model {steady[name]:#x}")
            elif name in order:
                steps = order[name]
                if value not in steps[reached[name]:]:
                    errors.append(f"{label}, {t:.0f} ns: {name} reads {shown}, model allows "
                                  f"{[hex(v) for v in steps[reached[name]:]]} from here")
                else:
                    reached[name] = steps.index(value, reached[name])
        await poll(env, ch, "CTRL", env.model.reg_read(ch, "CTRL"), "soft reset after wb_rstn")
    report(errors)
    await env.check()


def to_value(value):
    try:
        return int(value)
    except ValueError:
        return None
