"""Resets the control domain did not request (s_rstn, wb_rstn, aresetn), seen from the
other domains: drains, register writes around them, coalescing, sub-cycle s_rstn and wb_rstn
pulses, the shortest legal aresetn, edges at many clock phases. Runt aresetn: top_resets_runt."""
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.wishbone.driver import WBOp

import fdm_cfg
from fdm_cfg import CTRL_ENABLE, CTRL_SOFT_RESET, CTRL_STALL, CTRL_WEIGHT_LSB, State, ch_reg
from fdm_env import ACLK_NS, S_CLK_NS, WB_CLK_NS, FdmEnv, cfg_from_env, test_seed
from fdm_irq_model import ERR_LSB


WB_PS = int(WB_CLK_NS * 1000)
SHORT_PS = 500                   # shorter than one period of every clock
LONG_PS = 40_000                 # four wb_clk cycles
MIN_ARESETN_PS = 4 * WB_PS       # the input rule: aresetn low for at least four wb_clk cycles
ORDERED_BEFORE_PS = 3 * WB_PS    # a write ACKed this soon after s_rstn falls may be undone
# aclk cycles from a reset input falling to the core acting on it (synchronizer, state
# register, the four cycles DRAINING gives the units)
RESET_SEEN_CYCLES = 64
STATE_MASK = 0x7
# aclk, s_clk and wb_clk rise together every 10 ns; phases are offsets from such an instant
CLOCK_GRID_PS = 10_000
clock_origin_ps = None      # set by check_clock_grid()


# --------------------------------------------------------------------------- helpers

class Findings(list):
    """Rule violations, logged as they are found so that a later failure keeps them."""

    def append(self, line):
        cocotb.log.error("%s", line)
        super().append(line)

    def __iadd__(self, lines):
        for line in lines:
            self.append(line)
        return self


def report(errors):
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def final_check(env, errors):
    """FdmEnv.check() as one more finding, then every finding fails the test."""
    try:
        await env.check()
    except AssertionError as failure:
        errors.append(f"end-of-test check: {failure}")
    report(errors)


def now_ps():
    return int(get_sim_time("ps"))


async def check_clock_grid(dut):
    """Find an instant where aclk, s_clk and wb_clk rise together (FdmEnv starts them at
    once, each high first); at_phase() counts from it."""
    global clock_origin_ps
    await RisingEdge(dut.wb_clk)
    origin = now_ps()
    for name, period_ns in (("aclk", ACLK_NS), ("s0_clk", S_CLK_NS)):
        await RisingEdge(getattr(dut, name))
        assert (now_ps() - origin) % int(period_ns * 1000) == 0, \
            f"{name} does not rise with wb_clk every {CLOCK_GRID_PS} ps"
    clock_origin_ps = origin


async def at_phase(offset_ps, lead_ps=20_000):
    """Wait until offset_ps past the next common rising edge that is at least lead_ps away."""
    now = now_ps()
    k = -(-(now + lead_ps - clock_origin_ps - offset_ps) // CLOCK_GRID_PS)
    await Timer(clock_origin_ps + k * CLOCK_GRID_PS + offset_ps - now, unit="ps")


class Fall:
    """When a reset input fell: sim time and the memory's aclk count."""

    def __init__(self, env):
        self.ps = now_ps()
        self.cycle = env.mem.cycle


async def pulse(env, kind, ch=None, width_ps=LONG_PS, phase_ps=None):
    """Pull s_rstn[ch] ("s"), wb_rstn ("wb") or aresetn ("a") low for width_ps, at phase_ps
    past a common clock edge if given. The model takes the reset at the fall, as FdmEnv's
    pulses do. For "wb" and "a" the caller holds the register bus."""
    if phase_ps is not None:
        await at_phase(phase_ps)
    dut, model, num_ch = env.dut, env.model, env.cfg.num_ch
    if kind == "s":
        signal = getattr(dut, f"s{ch}_rstn")
        mid_packet = env.monitors[ch].open        # before the reset clears the monitor
        signal.value = 0
        model.stream_reset(ch, mid_packet)
        env.tail[ch] = 0
        env.ctrl[ch] &= ~CTRL_ENABLE
    elif kind == "wb":
        signal = dut.wb_rstn
        open_now = [c for c, mon in env.monitors.items() if mon.open]   # framing is kept
        signal.value = 0
        model.wb_reset(mid_packet=open_now)
        for c in range(num_ch):
            env.tail[c] = 0
            env.ctrl[c] = 0
    else:
        assert not any(mon.open for mon in env.monitors.values()), "aresetn with a packet open"
        signal = dut.aresetn
        signal.value = 0
        model.block_reset()
        for c in range(num_ch):
            env.tail[c] = 0
            env.ctrl[c] &= ~CTRL_ENABLE
    fall = Fall(env)
    await Timer(width_ps, unit="ps")
    signal.value = 1
    return fall


class WbResponses:
    """The wb_clk edge that last set ACK or ERR (sampled after the edge): under the bus
    lock, the answer to the operation that just returned."""

    def __init__(self, env):
        self.env = env
        self.last = (0, 0)     # (ps, aclk count)
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.wb_clk)
            await ReadOnly()
            if dut.wb_ack.value == 1 or dut.wb_err.value == 1:
                self.last = (now_ps(), self.env.mem.cycle)


async def timed_write(env, responses, addr, value):
    """(err, ps, aclk count) of one register write, timed at the edge that answered it."""
    err = await env.reg_write(addr, value)
    ps, cycle = responses.last
    return err, ps, cycle


def open_writes(env, ch):
    """AWs of ch on the bus without their B."""
    answered = {entry["aw"] for entry in env.mem.b_log}
    return [aw for k, aw in enumerate(env.mem.aw_log) if aw["id"] == ch and k not in answered]


def data_in_flight(env, ch):
    lo, hi = env.record_region(ch)
    return sum(1 for aw in open_writes(env, ch) if not lo <= aw["addr"] < hi)


def bus_starts(env, ch, after, until):
    """AW and AR of ch first offered in (after, until], as error lines."""
    lines = []
    for kind, log in (("AW", env.mem.aw_log), ("AR", env.mem.ar_log)):
        lines += [f"{kind} of ch{ch} at {entry['addr']:#x} offered at aclk {entry['cycle_valid']}"
                  for entry in log if entry["id"] == ch and after < entry["cycle_valid"] <= until]
    return lines


def check_all_writes_done(env, errors):
    answered = {entry["aw"] for entry in env.mem.b_log}
    for k, aw in enumerate(env.mem.aw_log):
        if aw["w_last"] is None:
            errors.append(f"AW {k} id {aw['id']} addr {aw['addr']:#x}: W never reached WLAST")
        if k not in answered:
            errors.append(f"AW {k} id {aw['id']} addr {aw['addr']:#x}: no B")


class Sender:
    """Sends packets on one channel until stopped; gap_ns of idle before each."""

    def __init__(self, env, ch, lengths, gap_ns=0):
        self.env = env
        self.ch = ch
        self.lengths = lengths
        self.gap_ns = gap_ns
        self.stopped = False
        self.sent = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        for length in self.lengths:
            if self.gap_ns:
                await Timer(self.gap_ns, unit="ns")
            if self.stopped:
                break
            await self.env.send(self.ch, self.env.rng.randbytes(length))
            await self.env.sources[self.ch].wait()
            self.sent += 1

    async def join(self):
        await self.task


async def quiesce(env, senders, timeout_ns=50_000):
    """Stop the senders and return once each is finished or has its packet on the wire, so
    that no packet starts during the reset that follows."""
    for sender in senders:
        sender.stopped = True
    start = get_sim_time("ns")
    while not all(s.task.done() or env.monitors[s.ch].open for s in senders):
        await RisingEdge(env.dut.aclk)
        assert get_sim_time("ns") - start < timeout_ns, "stimulus: a sender never settled"


def buffer_lengths(plan):
    return [(n + 3) & ~3 for n in plan]


async def traffic_until_writes_in_flight(env, ch, count, lengths, timeout_ns=100_000):
    """Post count buffers and stream into them until a packet has gone and data writes of
    the next are on the bus; the sender is then stopped (quiesced)."""
    rng, beat = env.rng, env.cfg.beat_bytes
    plan = [rng.randint(*lengths) for _ in range(count)]
    await env.post_buffers(ch, buffer_lengths(plan), range(0, beat, 4))
    sender = Sender(env, ch, plan)
    start = get_sim_time("ns")
    while not (sender.sent >= 1 and data_in_flight(env, ch)):
        await RisingEdge(env.dut.aclk)
        assert not sender.task.done() and get_sim_time("ns") - start < timeout_ns, \
            f"stimulus: ch{ch} never had data writes in flight"
    await quiesce(env, [sender])
    return sender


async def send_and_settle(env, ch, count, lengths=(16, 600)):
    """Post count buffers, send a packet into each and wait until they are done."""
    plan = [env.rng.randint(*lengths) for _ in range(count)]
    await env.post_buffers(ch, buffer_lengths(plan), range(0, env.cfg.beat_bytes, 4))
    for length in plan:
        await env.send(ch, env.rng.randbytes(length))
    await env.wait_settled()


async def send_plans(env, plans):
    """Send every channel's packets at once and wait until all are done."""
    async def one(ch, plan):
        for length in plan:
            await env.send(ch, env.rng.randbytes(length))
    tasks = [cocotb.start_soon(one(ch, plan)) for ch, plan in plans.items()]
    for task in tasks:
        await task
    await env.wait_settled()


async def await_drain(env, ch, fall, errors, label, probe=(("TAIL", 0),), first_probe=(),
                      timeout_ns=40_000, grace_ns=3_000):
    """Poll ch after the reset at `fall` until its drain has ended: CTRL.soft_reset 0, no
    write of ch open, STATUS not DRAINING and, once grace_ns have passed, whatever state
    it shows. While CTRL.soft_reset reads 1 the probe writes are tried (first_probe on the
    first poll): each must get ERR if CTRL still reads soft_reset = 1 after it (R1); an
    ACKed one goes to the model, so it must stick. CTRL.soft_reset must not read 0 while
    the core still drains (a write of ch open, or STATUS DRAINING). Returns the aclk count
    at the end, or None after timeout_ns."""
    found = set()

    def once(key, line):
        if key not in found:
            found.add(key)
            errors.append(f"{label}: {line}")

    start = get_sim_time("ns")
    attempts = list(first_probe) or list(probe)
    polls = pending_polls = 0
    while True:
        polls += 1
        since_ns = (now_ps() - fall.ps) / 1000   # the read is answered later still
        ctrl = await env.ch_read(ch, "CTRL")
        writes = open_writes(env, ch)
        status = await env.ch_read(ch, "STATUS")
        state = status & STATE_MASK
        judged = since_ns * 1000 > ORDERED_BEFORE_PS
        if not ctrl & CTRL_SOFT_RESET and judged:
            if writes:
                once("open", f"ch{ch} CTRL.soft_reset reads 0 {since_ns:.0f} ns after the fall "
                             f"while {len(writes)} of its writes have no B, so its drain cannot "
                             "have ended")
            if state == State.DRAINING:
                once("draining", f"ch{ch} CTRL.soft_reset reads 0 {since_ns:.0f} ns after the "
                                 "fall, then STATUS shows DRAINING")
        if not ctrl & CTRL_SOFT_RESET:
            waited = get_sim_time("ns") - (fall.ps / 1000)
            if not writes and state != State.DRAINING and \
                    (state == State.DISABLED or waited > grace_ns):
                break
        else:
            pending_polls += 1
        if ctrl & CTRL_SOFT_RESET and attempts:
            results = []
            for name, value in attempts:
                judged = now_ps() - fall.ps > ORDERED_BEFORE_PS   # answered later still
                err = await env.reg_write(ch_reg(ch, name), value)
                results.append((name, value, err, judged))
                if not err:
                    model_err, _ = env.model.reg_write(ch, name, value)
                    assert not model_err
                    if name == "TAIL":
                        env.tail[ch] = value & 0xFFFF
                    elif name == "CTRL":
                        env.ctrl[ch] = value
            if await env.ch_read(ch, "CTRL") & CTRL_SOFT_RESET:
                for name, value, err, judged in results:
                    if judged and not err:
                        once(f"ack {name}", f"ch{ch} {name} <= {value:#x} ACKed while "
                                            f"CTRL.soft_reset reads 1 before and after")
            attempts = list(probe)
        if get_sim_time("ns") - start > timeout_ns:
            errors.append(f"{label}: ch{ch} drain not over after {timeout_ns} ns: CTRL {ctrl:#x} "
                          f"STATUS {status:#x}, {len(writes)} writes open")
            return None
    end = env.mem.cycle
    cocotb.log.info("%s: ch%d drain seen over %.0f ns after the fall; soft_reset read 1 in "
                    "%d of %d polls", label, ch, (now_ps() - fall.ps) / 1000, pending_polls, polls)
    for aw in env.mem.aw_log:
        if aw["id"] == ch and aw["cycle_valid"] <= fall.cycle and aw["w_last"] is None:
            once("wlast", f"ch{ch} AW at {aw['addr']:#x} before the reset never reached WLAST")
    return end


async def check_against_model(env, ch, errors, label, head=0):
    """CTRL.enable, TAIL, state and HEAD after a drain: as the model has them. False when
    state or HEAD differ, so that the block and the model have parted."""
    model = env.model
    ctrl = await env.ch_read(ch, "CTRL")
    tail = await env.ch_read(ch, "TAIL")
    status = await env.ch_read(ch, "STATUS")
    got_head = await env.ch_read(ch, "HEAD")
    want_enable = model.reg_read(ch, "CTRL") & CTRL_ENABLE
    if ctrl & CTRL_ENABLE != want_enable:
        errors.append(f"{label}: ch{ch} CTRL {ctrl:#x}, enable expected {want_enable}")
    if tail != model.reg_read(ch, "TAIL"):
        errors.append(f"{label}: ch{ch} TAIL {tail}, expected {model.reg_read(ch, 'TAIL')}")
    if status & STATE_MASK != int(model.state(ch)):
        errors.append(f"{label}: ch{ch} STATUS {status:#x}, expected {model.state(ch)!r}")
    if got_head != head:
        errors.append(f"{label}: ch{ch} HEAD {got_head}, expected {head}")
    return status & STATE_MASK == int(model.state(ch)) and got_head == head


async def stream_reset_round(env, ch, phase_ps, width_ps, errors, label):
    """ch streams until writes are in flight; s_rstn[ch] falls at phase_ps for width_ps;
    the drain must keep R1: soft_reset reads 1 and TAIL writes get ERR while pending, the
    writes finish, then DISABLED with HEAD = TAIL = 0, enable 0, and no AW or AR once the
    core has seen the reset. False if the drain never ended or left the channel
    elsewhere than the model."""
    sender = await traffic_until_writes_in_flight(env, ch, 6, (400, 1200))
    fall = await pulse(env, "s", ch, width_ps, phase_ps)
    assert open_writes(env, ch), f"{label}: stimulus: no write of ch{ch} open at the fall"
    await sender.join()
    if await await_drain(env, ch, fall, errors, label) is None:
        return False
    in_step = await check_against_model(env, ch, errors, label)
    await Timer(1000, unit="ns")
    errors += [f"{label}: {line} after the reset"
               for line in bus_starts(env, ch, fall.cycle + RESET_SEEN_CYCLES, env.mem.cycle)]
    return in_step


RING_REGS = ("RING_BASE_LO", "RING_BASE_HI", "RING_LOG2")
CONTROL_REGS = ("RING_BASE_LO", "RING_BASE_HI", "RING_LOG2", "TAIL", "RUNT_MIN", "IDLE_GAP",
                "MAX_BURST", "IRQ_COUNT", "IRQ_TIME")


async def check_channel_reset_values(env, errors, label, names=CONTROL_REGS + ("CTRL",)):
    """Control-domain channel registers against the model's reset values (CTRL.soft_reset
    aside)."""
    model = env.model
    for ch in range(env.cfg.num_ch):
        for name in names:
            got = await env.ch_read(ch, name)
            want = model.reg_read(ch, name)
            if name == "CTRL":
                got &= ~CTRL_SOFT_RESET
            if got != want:
                errors.append(f"{label}: ch{ch} {name} reads {got:#x}, reset value {want:#x}")


async def check_global_reset_values(env, errors, label):
    for name in ("IRQ_STATUS", "IRQ_ENABLE", "TIME_PRE"):
        got, err = await env.reg_read(getattr(fdm_cfg, f"REG_{name}"))
        if err or got != 0:
            shown = f"{got:#x}" if got is not None else "X"
            errors.append(f"{label}: {name} reads {shown} err={err}, reset value 0")


def default_ctrl(stall=True):
    return (CTRL_STALL if stall else 0) | fdm_cfg.DEF_WEIGHT << CTRL_WEIGHT_LSB | CTRL_ENABLE


async def watch_irq(dut, rises):
    while True:
        await RisingEdge(dut.irq)
        rises.append(get_sim_time("ns"))


# --------------------------------------------------------------------------- a) review case

@cocotb.test()
async def stream_reset_at_head_20_tail_24(dut):
    """16-entry ring at HEAD 20, TAIL 24 (four buffers posted, no data), IRQ_COUNT = 1:
    s_rstn drains it to HEAD = TAIL = 0 with no completion interrupt for HEAD 20 -> 0 (R1,
    R5). Re-armed with one buffer and TAIL = 1 it runs without RING_OVERRUN, and the
    coalescer counts from 0 (IRQ_COUNT = 2: no interrupt at the first completion)."""
    env = FdmEnv(dut, test_seed(9501), mem_args={"b_latency": (20, 80)})
    await env.start()
    ch = 0
    cpl_bit, err_bit = 1 << ch, 1 << (ERR_LSB + ch)
    await env.setup_channel(ch, ring_log2=4)
    await env.ch_write(ch, "IRQ_COUNT", 1)
    for count in (12, 8):
        await send_and_settle(env, ch, count)
    assert await env.ch_read(ch, "HEAD") == 20
    assert not await env.reg_write(fdm_cfg.REG_IRQ_STATUS, 0xFFFF_FFFF)
    env.model.irq.write_status(0xFFFF_FFFF)
    assert not await env.reg_write(fdm_cfg.REG_IRQ_ENABLE, cpl_bit | err_bit)
    env.model.irq.write_enable(cpl_bit | err_bit)
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert status == 0 and dut.irq.value == 0, f"stimulus: IRQ_STATUS {status:#x} before the reset"
    await env.post_buffers(ch, [256] * 4)
    await Timer(2000, unit="ns")                       # the four descriptors are fetched
    assert await env.ch_read(ch, "TAIL") == 24
    rises = []
    cocotb.start_soon(watch_irq(dut, rises))

    errors = Findings()
    label = "s_rstn at HEAD 20, TAIL 24"
    fall = await pulse(env, "s", ch)
    end = await await_drain(env, ch, fall, errors, label,
                            first_probe=(("CTRL", default_ctrl()), ("TAIL", 0)))
    assert end is not None, errors
    if not await check_against_model(env, ch, errors, label):
        report(errors)
    await Timer(3000, unit="ns")
    status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    if status or rises:
        errors.append(f"{label}: IRQ_STATUS {status:#x}, irq rose at {rises} ns: HEAD 20 -> 0 "
                      "counted as completions (R5)")
    errors += [f"{label}: {line}" for line in
               bus_starts(env, ch, fall.cycle + RESET_SEEN_CYCLES, env.mem.cycle)]

    # Re-arm: one buffer, TAIL = 1, enable. IRQ_COUNT = 2 so that an interrupt at the
    # first completion shows a coalescer that did not restart from 0.
    await env.ch_write(ch, "IRQ_COUNT", 2)
    env.post(ch, env.alloc(256), 256)
    await env.write_tail(ch)
    env.ctrl[ch] = default_ctrl()
    await env.ch_write(ch, "CTRL", env.ctrl[ch], check=False)
    await env.send(ch, env.rng.randbytes(200))
    await env.wait_settled()
    status = await env.ch_read(ch, "STATUS")
    assert status == State.RUNNING, f"after re-arm with TAIL = 1: STATUS {status:#x}, expected " \
        "RUNNING with no cause (RING_OVERRUN is 12 in [11:8])"
    await Timer(1000, unit="ns")
    irq_status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert not irq_status & cpl_bit, \
        f"IRQ_STATUS {irq_status:#x} after one completion with IRQ_COUNT = 2 (R5: count from 0)"
    await send_and_settle(env, ch, 1)
    await Timer(1000, unit="ns")
    irq_status, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
    assert irq_status == cpl_bit, f"IRQ_STATUS {irq_status:#x} after two completions, " \
        f"expected {cpl_bit:#x}"
    await send_and_settle(env, ch, 6)      # the slots of indices 4..7 get new records
    await final_check(env, errors)


# --------------------------------------------------------------------------- b) wb_rstn

async def rearm_with_retries(env, responses, fall, steps, plans, errors, label,
                             timeout_ns=100_000):
    """Right after wb_rstn: each channel's steps in order, channels interleaved; a write is
    retried on ERR, "post" puts the channel's plan into its ring (the model must have the
    ring base by then). A ring register write must not get ERR: the channel is DISABLED
    and only a requested soft reset holds those registers. CTRL of the channel is read
    after each write: soft_reset 0 while the channel still has writes open breaks R2.
    Returns {(ch, name): (value, ps, aclk count)} of the ACKed writes."""
    model = env.model
    acked = {}
    tries = {}
    flagged = set()
    ring_refused = set()
    start = get_sim_time("ns")
    while any(steps.values()):
        for ch, todo in steps.items():
            if todo and todo[0][0] == "post":
                for n in buffer_lengths(plans[ch]):
                    env.post(ch, env.alloc(n, env.rng.choice(range(0, env.cfg.beat_bytes, 4))), n)
                todo.pop(0)
            if not todo:
                continue
            name, value = todo[0]
            err, ps, cycle = await timed_write(env, responses, ch_reg(ch, name), value)
            tries[(ch, name)] = tries.get((ch, name), 0) + 1
            if not err:
                model_err, _ = model.reg_write(ch, name, value)
                assert not model_err, f"model refuses {name} after wb_rstn"
                acked[(ch, name)] = (value, ps, cycle)
                if name == "CTRL":
                    env.ctrl[ch] = value
                todo.pop(0)
            since_ns = (now_ps() - fall.ps) / 1000
            if err and name in RING_REGS and (ch, name) not in ring_refused:
                ring_refused.add((ch, name))
                errors.append(f"{label}: ch{ch} {name} <= {value:#x} got ERR {since_ns:.0f} ns "
                              "after the fall; after wb_rstn the channel is DISABLED and no "
                              "requested soft reset holds its ring registers")
            ctrl = await env.ch_read(ch, "CTRL")
            if not ctrl & CTRL_SOFT_RESET and ch not in flagged and open_writes(env, ch):
                flagged.add(ch)
                errors.append(f"{label}: ch{ch} CTRL.soft_reset reads 0 {since_ns:.0f} ns after "
                              f"the fall while {len(open_writes(env, ch))} of its writes have "
                              "no B, so its drain cannot have ended (R2)")
        assert get_sim_time("ns") - start < timeout_ns, f"{label}: writes still refused: {steps}"
    for ch in steps:
        cocotb.log.info("%s: ch%d writes (tries, ns from the fall to the ACK): %s", label, ch,
                        ", ".join(f"{name} {tries[(c, name)]} "
                                  f"{(acked[(c, name)][1] - fall.ps) // 1000}"
                                  for c, name in acked if c == ch))
    return acked


@cocotb.test()
async def writes_right_after_control_reset(dut):
    """wb_rstn with writes in flight on several channels. Straight after the release, before
    software's usual wait for CTRL.soft_reset = 0, every channel but 0 gets its
    TAIL, back to back, then its ring and CTRL.enable; channel 0 gets its ring first, then
    TAIL and enable. Each write is retried on ERR; ring writes must not get it. Once every
    drain has ended, each ACKed write still reads back (R1, R2), the registers not written
    are at their reset values, and every channel runs from its TAIL."""
    env = FdmEnv(dut, test_seed(9502), mem_args={"b_latency": (100, 200), "w_stall": 0.3})
    await env.start()
    cfg, rng = env.cfg, env.rng
    responses = WbResponses(env)
    ring_log2 = 4
    busy = list(range(min(4, cfg.num_ch)))
    # Non-default values for wb_rstn to clear; eight packets per channel fill slots 0..7.
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=ring_log2, runt_min=4, max_burst=128)
        await env.ch_write(ch, "IRQ_COUNT", 1000)
        await env.ch_write(ch, "IRQ_TIME", 5)
    plans = {ch: [rng.randint(16, 400) for _ in range(8)] for ch in range(cfg.num_ch)}
    for ch, plan in plans.items():
        await env.post_buffers(ch, buffer_lengths(plan), range(0, cfg.beat_bytes, 4))
    await send_plans(env, plans)
    for name, value in (("TIME_PRE", 9), ("IRQ_ENABLE", (1 << cfg.num_ch) - 1)):
        assert not await env.reg_write(getattr(fdm_cfg, f"REG_{name}"), value)

    # Long packets into slots 8..11 of the busy channels, reset with writes in flight.
    senders = []
    for ch in busy:
        plan = [rng.randint(1500, 3000) for _ in range(4)]
        await env.post_buffers(ch, buffer_lengths(plan), range(0, cfg.beat_bytes, 4))
        senders.append(Sender(env, ch, plan))
    want_busy = min(2, len(busy))
    for _ in range(100_000):
        await RisingEdge(dut.aclk)
        if sum(1 for ch in busy if data_in_flight(env, ch)) >= want_busy:
            break
    else:
        assert False, "stimulus: never had writes in flight on two channels"
    await quiesce(env, senders)
    label = "wb_rstn"
    async with env.bus.lock:
        fall = await pulse(env, "wb")
    in_flight_at_fall = {ch: len(open_writes(env, ch)) for ch in busy}
    cocotb.log.info("writes open at the wb_rstn fall: %s", in_flight_at_fall)
    assert sum(in_flight_at_fall.values()), "stimulus: no writes in flight at the reset"

    # Every channel back on its old ring (records in flight land there too): channel 0
    # in slots 0..1, while it still drains; the others in slots 0..7.
    errors = Findings()
    new_plans = {ch: [rng.randint(16, 900) for _ in range(8 if ch else 2)]
                 for ch in range(cfg.num_ch)}
    steps = {}
    for ch in range(cfg.num_ch):
        base = env.ring_base[ch]
        ring = [("RING_BASE_LO", base & 0xFFFF_FFFF), ("RING_BASE_HI", base >> 32),
                ("RING_LOG2", ring_log2), ("post", None)]
        tail = [("TAIL", len(new_plans[ch]))]
        steps[ch] = (ring + tail if ch == 0 else tail + ring) + [("CTRL", default_ctrl())]
    acked = await rearm_with_retries(env, responses, fall, steps, new_plans, errors, label)
    for sender in senders:
        await sender.join()
    for ch in range(cfg.num_ch):
        if await await_drain(env, ch, fall, errors, label, probe=()) is None:
            report(errors)
    await Timer(2000, unit="ns")

    # Every ACKed write holds; nothing came on the bus from a channel before its enable.
    for (ch, name), (value, ps, cycle) in sorted(acked.items()):
        got = await env.ch_read(ch, name)
        want = env.model.reg_read(ch, name)
        if got != want:
            errors.append(f"{label}: ch{ch} {name} reads {got:#x} after the drains; the write "
                          f"of {value:#x} was ACKed {(ps - fall.ps) / 1000:.0f} ns after the fall "
                          f"(expected {want:#x})")
        if name == "CTRL":
            errors += [f"{label}: {line} before enable was written" for line in
                       bus_starts(env, ch, fall.cycle + RESET_SEEN_CYCLES, cycle)]
    await check_channel_reset_values(
        env, errors, label, names=("RUNT_MIN", "IDLE_GAP", "MAX_BURST", "IRQ_COUNT", "IRQ_TIME"))
    await check_global_reset_values(env, errors, label)
    report(errors)

    await send_plans(env, new_plans)
    check_all_writes_done(env, errors)
    errors += env.mem.violations
    await final_check(env, errors)


# --------------------------------------------------------------------------- c) TAIL loop

class TailLoop:
    """Writes TAIL of ch, reads CTRL, reads TAIL, over and over: value `before` until the
    test sets after_fall, then values cycling above it. Every step is logged with times."""

    def __init__(self, env, responses, ch, before, spread):
        self.env = env
        self.responses = responses
        self.ch = ch
        self.before = before
        self.spread = spread
        self.after_fall = False
        self.stopped = False
        self.log = []       # {value, err, ack_ps, pending, ctrl_ps, tail}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env, ch = self.env, self.ch
        k = 0
        while not self.stopped:
            value = self.before + 1 + k % self.spread if self.after_fall else self.before
            err, ack_ps, _ = await timed_write(env, self.responses, ch_reg(ch, "TAIL"), value)
            ctrl = await env.ch_read(ch, "CTRL")
            ctrl_ps = self.responses.last[0]
            tail = await env.ch_read(ch, "TAIL")
            self.log.append({"value": value, "err": err, "ack_ps": ack_ps,
                             "pending": bool(ctrl & CTRL_SOFT_RESET), "ctrl_ps": ctrl_ps,
                             "tail": tail})
            k += 1

    def period_ps(self):
        times = [step["ack_ps"] for step in self.log[-4:]]
        return (times[-1] - times[0]) // (len(times) - 1)


def judge_tail_loop(log, fall_ps, errors, label):
    """R1 on the loop's log: a TAIL write ACKed more than three wb_clk cycles after the fall
    is never undone; writes ACKed earlier may be undone, those before the fall must be;
    writes get ERR only while CTRL.soft_reset shows the reset pending, and are ACKed once
    it read 0 again. Returns whether CTRL.soft_reset read 1 after the fall."""
    expect, expect_when = None, None     # last ACKed value, "before", "window" or "after"
    expect_at = 0                        # its ACK, ns from the fall
    prev_pending = False
    pending_seen = pending_over = False
    for n, step in enumerate(log):
        since = step["ack_ps"] - fall_ps
        when = "before" if since < 0 else "window" if since <= ORDERED_BEFORE_PS else "after"
        at = f"step {n}, write of {step['value']} {since / 1000:+.0f} ns from the fall"
        pending = step["pending"]
        if step["err"]:
            if when == "before":
                errors.append(f"{label}: {at}: ERR before the reset")
            elif pending_over:
                errors.append(f"{label}: {at}: ERR after CTRL.soft_reset read 0 again (R1)")
            elif not prev_pending and not pending:
                errors.append(f"{label}: {at}: ERR while CTRL.soft_reset reads 0 before and "
                              "after (R1: it reads 1 while the reset is pending)")
        else:
            if when == "after" and prev_pending and pending:
                errors.append(f"{label}: {at}: ACKed while CTRL.soft_reset reads 1 before and "
                              "after (R1: ERR while pending)")
            expect, expect_when, expect_at = step["value"], when, since / 1000
        if step["ctrl_ps"] > fall_ps and pending:
            pending_seen = True
        if pending_seen and not pending:
            pending_over = True
        tail = step["tail"]
        if tail != expect:
            if tail == 0 and expect_when in ("before", "window"):
                expect, expect_when = 0, "cleared"      # the reset's end cleared it
            else:
                errors.append(f"{label}: {at}: TAIL reads {tail}; the write of {expect} ACKed "
                              f"{expect_at:+.0f} ns from the fall was undone or changed (R1)")
                expect, expect_when = tail, "seen"
        elif pending_over and expect_when == "before":
            errors.append(f"{label}: {at}: TAIL still {tail} after the drain (R1: TAIL = 0)")
            expect_when = "seen"
        prev_pending = pending
    return pending_seen


@cocotb.test()
async def tail_writes_across_stream_reset(dut):
    """TAIL written, CTRL and TAIL read back in a loop on channel 0 from before an s_rstn
    fall, with writes in flight, to well after the drain; the fall moves one wb_clk cycle
    further into the loop's period each round. Every write ACKed more than three wb_clk
    cycles after the fall gets ERR or sticks (R1)."""
    env = FdmEnv(dut, test_seed(9503), mem_args={"b_latency": (100, 200), "w_stall": 0.2})
    await env.start()
    cfg, rng = env.cfg, env.rng
    responses = WbResponses(env)
    ch = 0
    spread = 6      # values above TAIL whose descriptors are in memory but not posted
    errors = Findings()
    rounds = None
    offset = 0
    while rounds is None or offset < rounds:
        label = f"round {offset}"
        await env.setup_channel(ch, ring_log2=4)
        plan = [rng.randint(800, 1600) for _ in range(6)]
        await env.post_buffers(ch, buffer_lengths(plan), range(0, cfg.beat_bytes, 4))
        before = env.tail[ch]
        for _ in range(spread):
            env.post(ch, env.alloc(256), 256)
        loop = TailLoop(env, responses, ch, before, spread)
        sender = Sender(env, ch, plan)
        while not (sender.sent >= 1 and data_in_flight(env, ch) and len(loop.log) >= 4):
            await RisingEdge(dut.aclk)
            assert not sender.task.done(), f"{label}: stimulus: no data writes in flight"
        await quiesce(env, [sender])
        period = loop.period_ps()
        if rounds is None:
            rounds = min(12, max(1, period // WB_PS))
            cocotb.log.info("TAIL loop period %d ns: %d rounds", period // 1000, rounds)
        # offset wb_clk cycles (and 2.5 ns, off the edges) past a write's ACK
        target = loop.log[-1]["ack_ps"] + 2_500 + WB_PS * offset
        while target < now_ps() + 1_000:
            target += period
        await Timer(target - now_ps(), unit="ps")
        loop.after_fall = True
        fall = await pulse(env, "s", ch)
        assert open_writes(env, ch), f"{label}: stimulus: no write open at the fall"
        await sender.join()
        # until CTRL.soft_reset has read 1 and then 0 again, then 1 us more
        start = get_sim_time("ns")
        while True:
            await RisingEdge(dut.wb_clk)
            after = [s for s in loop.log if s["ctrl_ps"] > fall.ps]
            over = any(s["pending"] for s in after) and not after[-1]["pending"]
            if over or get_sim_time("ns") - start > 30_000:
                break
        await Timer(1000, unit="ns")
        loop.stopped = True
        await loop.task
        if not judge_tail_loop(loop.log, fall.ps, errors, label):
            errors.append(f"{label}: CTRL.soft_reset never read 1 after the fall, with writes "
                          "in flight (R1)")
        acks = [s for s in loop.log if s["ack_ps"] > fall.ps]
        cocotb.log.info("%s: writes after the fall (ns from the fall, A/E, p = soft_reset "
                        "read 1, TAIL read): %s", label,
                        " ".join(f"{(s['ack_ps'] - fall.ps) // 1000}{'E' if s['err'] else 'A'}"
                                 f"{'p' if s['pending'] else ''}={s['tail']}" for s in acks[:12]))
        # The drain's outcome, TAIL aside (the loop owns it); then TAIL to 0 for the model.
        if await await_drain(env, ch, fall, errors, label, probe=()) is None:
            report(errors)
        env.model.reg_write(ch, "TAIL", await env.ch_read(ch, "TAIL"))
        if not await check_against_model(env, ch, errors, label):
            report(errors)
        errors += [f"{label}: {line}" for line in
                   bus_starts(env, ch, fall.cycle + RESET_SEEN_CYCLES, env.mem.cycle)]
        await env.ch_write(ch, "TAIL", 0)
        env.tail[ch] = 0
        offset += 1
    await env.setup_channel(ch, ring_log2=4)
    await send_and_settle(env, ch, 6)
    await final_check(env, errors)


# --------------------------------------------------------------------------- d) short pulses

@cocotb.test()
@cocotb.parametrize(phase_ps=[-250, 750, 1750, 4750])
async def short_stream_reset_pulse(dut, phase_ps):
    """A 0.5 ns s_rstn pulse with writes in flight, placed around a common aclk/s_clk edge
    (-250), between edges (750), across an aclk edge only (1750) and across an s_clk edge
    only (4750): the full R1 drain (R4), then the channel works after re-arming."""
    env = FdmEnv(dut, test_seed(9601), mem_args={"b_latency": (60, 140), "w_stall": 0.2})
    await env.start()
    await check_clock_grid(dut)
    ch = 0
    errors = Findings()
    await env.setup_channel(ch, ring_log2=4)
    label = f"0.5 ns s_rstn at {phase_ps:+d} ps"
    if not await stream_reset_round(env, ch, phase_ps, SHORT_PS, errors, label):
        report(errors)
    await env.setup_channel(ch, ring_log2=4)
    await send_and_settle(env, ch, 4, (16, 1500))
    await final_check(env, errors)


@cocotb.test()
@cocotb.parametrize(phase_ps=[-250, 750])
async def short_control_reset_pulse(dut, phase_ps):
    """A 0.5 ns wb_rstn pulse across a common clock edge (-250) or between edges (750),
    channel 0 with writes in flight: registers at reset values, soft_reset 1 while the core
    drains, every channel DISABLED with HEAD = TAIL = 0 (R2, R4); all work after re-arming."""
    env = FdmEnv(dut, test_seed(9602), mem_args={"b_latency": (60, 140), "w_stall": 0.2})
    await env.start()
    await check_clock_grid(dut)
    cfg = env.cfg
    # Non-default values for wb_rstn to clear, completion bits set in IRQ_STATUS.
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=4, weight=3, runt_min=4, idle_gap=1000,
                                max_burst=128)
        await env.ch_write(ch, "IRQ_COUNT", 1)
        await env.ch_write(ch, "IRQ_TIME", 5)
    for name, value in (("TIME_PRE", 9), ("IRQ_ENABLE", (1 << cfg.num_ch) - 1)):
        assert not await env.reg_write(getattr(fdm_cfg, f"REG_{name}"), value)
    plans = {ch: [env.rng.randint(16, 600) for _ in range(3)] for ch in range(cfg.num_ch)}
    for ch, plan in plans.items():
        await env.post_buffers(ch, buffer_lengths(plan), range(0, cfg.beat_bytes, 4))
    await send_plans(env, plans)
    sender = await traffic_until_writes_in_flight(env, 0, 6, (400, 2500))
    label = f"0.5 ns wb_rstn at {phase_ps:+d} ps"
    async with env.bus.lock:
        fall = await pulse(env, "wb", width_ps=SHORT_PS, phase_ps=phase_ps)
    assert open_writes(env, 0), "stimulus: no write of ch0 open at the fall"
    errors = Findings()
    await check_global_reset_values(env, errors, label)
    await sender.join()
    in_step = True
    for ch in range(cfg.num_ch):
        if await await_drain(env, ch, fall, errors, label) is None:
            report(errors)
        in_step &= await check_against_model(env, ch, errors, label)
        errors += [f"{label}: {line} after the reset" for line in
                   bus_starts(env, ch, fall.cycle + RESET_SEEN_CYCLES, env.mem.cycle)]
    if not in_step:
        report(errors)
    await check_channel_reset_values(env, errors, label)
    plans = {}
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=4)
        plans[ch] = [env.rng.randint(16, 1200) for _ in range(4)]
        await env.post_buffers(ch, buffer_lengths(plans[ch]), range(0, cfg.beat_bytes, 4))
    await send_plans(env, plans)
    await final_check(env, errors)


# --------------------------------------------------------------------------- e) aresetn, 40 ns

async def soft_reset_over(env, ch, timeout_ns=10_000):
    """Poll CTRL of ch until soft_reset reads 0, as software does after any reset: that
    CTRL value, or None after timeout_ns."""
    start = get_sim_time("ns")
    while True:
        ctrl = await env.ch_read(ch, "CTRL")
        if not ctrl & CTRL_SOFT_RESET:
            return ctrl
        if get_sim_time("ns") - start > timeout_ns:
            return None


async def post_quick(env, ch, lengths):
    """Post a buffer per length and move TAIL once, without reading TAIL back."""
    for length in lengths:
        env.post(ch, env.alloc(length, env.rng.choice(range(0, env.cfg.beat_bytes, 4))), length)
    await env.ch_write(ch, "TAIL", env.tail[ch], check=False)


async def heads_reach_model(env, timeout_ns=20_000):
    """Poll every channel's HEAD until it is the model's, which then takes the packets before
    it as complete (FdmEnv.wait_settled without its idle time)."""
    start = get_sim_time("ns")
    for ch in range(env.cfg.num_ch):
        while (head := await env.ch_read(ch, "HEAD")) != env.model.head(ch):
            assert get_sim_time("ns") - start < timeout_ns, \
                f"ch{ch} HEAD {head}, model {env.model.head(ch)} after {timeout_ns} ns"
        env.model.observe_head(ch, head)


@cocotb.test()
async def block_reset_min_width_at_8_phases(dut):
    """aresetn low for exactly the input rule's four wb_clk cycles, falling at 8 phases over
    one wb_clk period (8 aclk and 4 s_clk phases with them), with every channel enabled,
    spare descriptors posted ahead of HEAD and writes of packets in flight:
    CTRL.soft_reset reads 1 right after the release, then 0; enable, TAIL and HEAD read 0,
    DISABLED, and no AR or AW of a channel until software enables it again (R3). Each round
    starts with a packet on every channel, checked against the model."""
    env = FdmEnv(dut, test_seed(9604), mem_args={"b_latency": (100, 200), "w_stall": 0.2})
    await env.start()
    await check_clock_grid(dut)
    cfg, rng = env.cfg, env.rng
    ring_log2 = 3
    busy = range(min(3, cfg.num_ch))
    errors = Findings()
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=ring_log2)
    last_fall_cycle = 0
    for phase_ps in [125 + k * WB_PS // 8 for k in range(8)]:     # 125 ps off the edges
        label = f"aresetn {MIN_ARESETN_PS // 1000} ns at +{phase_ps} ps"
        # A short packet everywhere, completed; then two spare descriptors past HEAD, and a
        # longer packet on each busy channel whose writes are in flight at the fall.
        shorts = {ch: [rng.randint(16, 600)] for ch in range(cfg.num_ch)}
        longs = {ch: rng.randint(600, 1200) for ch in busy}
        for ch in range(cfg.num_ch):
            lengths = shorts[ch] + ([longs[ch]] if ch in longs else [])
            await post_quick(env, ch, buffer_lengths(lengths) + [256, 256])
        for ch, plan in shorts.items():
            await env.send(ch, env.rng.randbytes(plan[0]))
        await env.streams_idle()
        await heads_reach_model(env)
        senders = [Sender(env, ch, [n]) for ch, n in longs.items()]
        for sender in senders:
            await sender.join()
        async with env.bus.lock:
            fall = await pulse(env, "a", width_ps=MIN_ARESETN_PS, phase_ps=phase_ps)
        release_ns = get_sim_time("ns")
        # the memory drops the writes open at aresetn: count this round's only
        in_flight = {ch: sum(1 for aw in open_writes(env, ch) if aw["cycle"] > last_fall_cycle)
                     for ch in busy}
        last_fall_cycle = fall.cycle
        cocotb.log.info("%s: writes in flight at the fall %s", label, in_flight)
        assert any(in_flight.values()), f"{label}: stimulus: no write in flight at the fall"

        ctrl = await env.ch_read(0, "CTRL")
        if not ctrl & CTRL_SOFT_RESET:
            errors.append(f"{label}: ch0 CTRL {ctrl:#x} right after the release: soft_reset "
                          "reads 0, so software cannot see the reset pending")
        for ch in range(cfg.num_ch):
            ctrl = await soft_reset_over(env, ch)
            if ctrl is None:
                errors.append(f"{label}: ch{ch} CTRL.soft_reset still 1 10 us after the release")
                report(errors)
            tail = await env.ch_read(ch, "TAIL")
            status = await env.ch_read(ch, "STATUS")
            head = await env.ch_read(ch, "HEAD")
            if ctrl & CTRL_ENABLE or tail or status & STATE_MASK != State.DISABLED or head:
                errors.append(f"{label}: ch{ch} CTRL {ctrl:#x} TAIL {tail} STATUS {status:#x} "
                              f"HEAD {head}: expected enable 0, TAIL 0, DISABLED, HEAD 0 (R3)")
        # Re-program: the ring (aresetn keeps it; written again so as not to lean on the
        # model's view of that), then, a microsecond or more after the release, enable.
        for ch in range(cfg.num_ch):
            base = env.ring_base[ch]
            for name, value in (("RING_BASE_LO", base & 0xFFFF_FFFF),
                                ("RING_BASE_HI", base >> 32), ("RING_LOG2", ring_log2)):
                await env.ch_write(ch, name, value, check=False)
        wait_ns = release_ns + 1000 - get_sim_time("ns")
        if wait_ns > 0:
            await Timer(wait_ns, unit="ns")
        for ch in range(cfg.num_ch):
            errors += [f"{label}: {line} before enable was written (R3)"
                       for line in bus_starts(env, ch, fall.cycle, env.mem.cycle)]
            env.ctrl[ch] |= CTRL_ENABLE
            await env.ch_write(ch, "CTRL", env.ctrl[ch], check=False)
    plans = {ch: [rng.randint(16, 1500) for _ in range(2)] for ch in range(cfg.num_ch)}
    for ch, plan in plans.items():
        await post_quick(env, ch, buffer_lengths(plan))
    await send_plans(env, plans)
    await final_check(env, errors)


# --------------------------------------------------------------------------- f) 16 phases

@cocotb.test()
async def stream_reset_fall_at_16_phases(dut):
    """s_rstn of channel 0 falls at 16 phases over one aclk period, each time with writes in
    flight: the master keeps the AXI rules (memory wrapper checks, every AW gets its W and
    B, no W without AW), channel 0 drains (R1) and restarts each time, and the other
    channels stream on and lose nothing."""
    env = FdmEnv(dut, test_seed(9701), mem_args={"b_latency": (80, 160), "w_stall": 0.2})
    await env.start()
    await check_clock_grid(dut)
    cfg, rng = env.cfg, env.rng
    ch = 0
    others = []
    for other in range(1, cfg.num_ch):
        await env.setup_channel(other, ring_log2=6)
        plan = [rng.randint(64, 700) for _ in range(60)]
        await env.post_buffers(other, buffer_lengths(plan), range(0, cfg.beat_bytes, 4))
        others.append(Sender(env, other, plan, gap_ns=1200))
    errors = Findings()
    phases = [k * int(ACLK_NS * 1000) // 16 for k in range(16)]
    for phase_ps in phases:
        await env.setup_channel(ch, ring_log2=4)
        label = f"s_rstn at aclk edge + {phase_ps} ps"
        if not await stream_reset_round(env, ch, phase_ps, LONG_PS, errors, label):
            report(errors)
    for sender in others:       # they streamed through every round; the rest is filler
        sender.stopped = True
    for sender in others:
        await sender.join()
    await env.setup_channel(ch, ring_log2=4)
    await send_and_settle(env, ch, 6, (16, 1500))
    await env.wait_settled()
    check_all_writes_done(env, errors)
    errors += env.mem.violations
    beats_owed = sum(aw["len"] + 1 for aw in env.mem.aw_log)
    if env.mem.w_beats != beats_owed:
        errors.append(f"{env.mem.w_beats} W beats for AWs of {beats_owed} beats: W without AW")
    await final_check(env, errors)


# --------------------------------------------------------------------------- g) closed loop

SLOW_20MHZ_NS = 50.0
SLOW_10MHZ_NS = 100.0     # the low end of the stream clock range


async def block_pulse(env, width_ps, pending=False):
    """aresetn low for width_ps. A packet open on the raw bus is discarded to its end by
    the block, so its monitor reports it to nobody; returns (fall, channels open)."""
    open_now = [ch for ch, mon in env.monitors.items() if mon.discard_open()]
    env.dut.aresetn.value = 0
    env.model.block_reset(pending=pending)
    for ch in range(env.cfg.num_ch):
        env.tail[ch] = 0
        env.ctrl[ch] &= ~CTRL_ENABLE
    fall = Fall(env)
    await Timer(width_ps, unit="ps")
    env.dut.aresetn.value = 1
    return fall, open_now


async def check_back_disabled(env, errors, label):
    """After a block reset: CTRL.soft_reset falls, then enable, TAIL and HEAD read 0 and
    every channel is DISABLED. False if a channel never came back."""
    for ch in range(env.cfg.num_ch):
        ctrl = await soft_reset_over(env, ch)
        if ctrl is None:
            errors.append(f"{label}: ch{ch} CTRL.soft_reset still 1 10 us after the release")
            return False
        env.model.reset_done(ch)
        tail = await env.ch_read(ch, "TAIL")
        status = await env.ch_read(ch, "STATUS")
        head = await env.ch_read(ch, "HEAD")
        if ctrl & CTRL_ENABLE or tail or status & STATE_MASK != State.DISABLED or head:
            errors.append(f"{label}: ch{ch} CTRL {ctrl:#x} TAIL {tail} STATUS {status:#x} "
                          f"HEAD {head}: expected enable 0, TAIL 0, DISABLED, HEAD 0")
    return True


async def rearm(env, ring_log2, channels=None):
    """Ring registers written again (aresetn keeps them), then enable."""
    for ch in range(env.cfg.num_ch) if channels is None else channels:
        base = env.ring_base[ch]
        for name, value in (("RING_BASE_LO", base & 0xFFFF_FFFF), ("RING_BASE_HI", base >> 32),
                            ("RING_LOG2", ring_log2)):
            await env.ch_write(ch, name, value, check=False)
        env.ctrl[ch] |= CTRL_ENABLE
        await env.ch_write(ch, "CTRL", env.ctrl[ch], check=False)


async def writes_in_flight_everywhere(env, channels, ring_log2):
    """A short packet on every channel, completed; then a longer one on each of channels,
    sent whole, whose writes are on the bus when this returns (B latency is long). The
    slowest stream clock's channel sends first, so that the others' writes are recent."""
    cfg, rng = env.cfg, env.rng
    shorts = {ch: rng.randint(16, 400) for ch in range(cfg.num_ch)}
    longs = {ch: rng.randint(600, 1200) for ch in channels}
    for ch in range(cfg.num_ch):
        lengths = [shorts[ch]] + ([longs[ch]] if ch in longs else [])
        await post_quick(env, ch, buffer_lengths(lengths) + [256])
    for ch, n in shorts.items():
        await env.send(ch, rng.randbytes(n))
    await env.streams_idle()
    await heads_reach_model(env, timeout_ns=60_000)
    slowest = max(channels, key=lambda ch: env.s_clk[ch])
    if env.s_clk[slowest] > S_CLK_NS:
        await Sender(env, slowest, [longs.pop(slowest)]).join()
    senders = [Sender(env, ch, [n]) for ch, n in longs.items()]
    for sender in senders:
        await sender.join()


def policy_settle_ns(env):
    """Control snapshots reach the slowest stream domain well within this."""
    return int(60 * max(env.s_clk.values()))


@cocotb.test()
async def two_block_resets_100ns_apart(dut):
    """Every channel enabled, descriptors posted and fetched; two 40 ns aresetn pulses whose
    falls are 100 ns apart, and between them software writes enable (issued 0 to 50 ns
    after the first release, one round each): the write gets ERR, as the reset is pending;
    no channel starts on it; after the second reset every channel reads DISABLED with
    enable, TAIL and HEAD 0 and issues no AR or AW; all work once re-armed."""
    env = FdmEnv(dut, test_seed(9803), mem_args={"b_latency": (20, 60)})
    await env.start()
    cfg = env.cfg
    errors = Findings()
    ring_log2 = 3
    ch = 0
    for write_ns in range(0, 60, 10):
        label = f"two aresetn pulses 100 ns apart, enable written {write_ns} ns after the first"
        for c in range(cfg.num_ch):
            await env.setup_channel(c, ring_log2=ring_log2)
            await post_quick(env, c, [256, 256])
        await Timer(2000, unit="ns")                      # descriptors prefetched, all idle
        async with env.bus.lock:
            fall, _ = await block_pulse(env, MIN_ARESETN_PS, pending=True)
            if write_ns:
                await Timer(write_ns, unit="ns")
            enable = env.ctrl[ch] | CTRL_ENABLE
            write = cocotb.start_soon(env.bus.master.send_cycle(
                [WBOp(adr=ch_reg(ch, "CTRL"), dat=enable, sel=0xF)]))
            await Timer(100_000 - MIN_ARESETN_PS - write_ns * 1000, unit="ps")
            await block_pulse(env, MIN_ARESETN_PS, pending=True)
            result = await write
        err = result[0].ack == 2
        model_err, _ = env.model.reg_write(ch, "CTRL", enable)
        if err != bool(model_err):
            errors.append(f"{label}: ERR {err}, model expects {bool(model_err)}")
        if not err:
            env.ctrl[ch] = enable
        if not await check_back_disabled(env, errors, label):
            report(errors)
        await Timer(2000, unit="ns")
        for c in range(cfg.num_ch):
            errors += [f"{label}: {line} before enable was written again"
                       for line in bus_starts(env, c, fall.cycle, env.mem.cycle)]
    await rearm(env, ring_log2)
    await Timer(policy_settle_ns(env), unit="ns")
    plans = {c: [env.rng.randint(16, 1200) for _ in range(2)] for c in range(cfg.num_ch)}
    for c, plan in plans.items():
        await post_quick(env, c, buffer_lengths(plan))
    await send_plans(env, plans)
    await final_check(env, errors)


# --------------------------------------------------------------------------- h) error bit

IRQ_OFFSETS_NS = range(40)


@cocotb.test()
async def no_error_interrupt_from_block_reset(dut):
    """Channel 0 halts on a data DECERR and is soft reset, IRQ_STATUS is cleared; then
    aresetn falls at one of 40 offsets 1 ns apart after that clear, one run per offset:
    once the block is back IRQ_STATUS reads what the model has, 0, every time."""
    env = FdmEnv(dut, test_seed(9804))
    await env.start()
    cfg = env.cfg
    errors = Findings()
    bad_offsets = set()
    ch = 0
    for offset_ns in IRQ_OFFSETS_NS:
        label = f"aresetn {offset_ns} ns after the IRQ_STATUS clear"
        await env.setup_channel(ch, ring_log2=1, stall=False)
        addr = env.alloc(64)
        env.model.error_range(addr, addr + 64, "DECERR")
        env.mem.error_range(addr, addr + 64, "DECERR")
        env.post(ch, addr, 64)
        await env.write_tail(ch)
        await Timer(300, unit="ns")                       # fetched; the policy has crossed
        await env.send(ch, env.rng.randbytes(64))
        await env.sources[ch].wait()
        start = get_sim_time("ns")
        while (await env.ch_read(ch, "STATUS")) & STATE_MASK != State.HALTED:
            assert get_sim_time("ns") - start < 5000, f"{label}: stimulus: ch{ch} never halted"
        await env.soft_reset_request(ch)
        await env.soft_reset_wait(ch, timeout_ns=10_000)
        irq, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
        assert irq & 1 << (ERR_LSB + ch), f"{label}: stimulus: error bit {irq:#x} not set"
        await env.reg_write(fdm_cfg.REG_IRQ_STATUS, irq)
        env.model.irq.write_status(irq)
        async with env.bus.lock:
            if offset_ns:
                await Timer(offset_ns, unit="ns")
            await block_pulse(env, MIN_ARESETN_PS)
        if not await check_back_disabled(env, errors, label):
            report(errors)
        for when in ("once back", "1 us later"):
            got, _ = await env.reg_read(fdm_cfg.REG_IRQ_STATUS)
            if got != env.model.irq.status:
                errors.append(f"{label}, {when}: IRQ_STATUS {got:#010x}, model "
                              f"{env.model.irq.status:#010x}")
                bad_offsets.add(offset_ns)
            await Timer(1000, unit="ns")
    cocotb.log.info("IRQ_STATUS off the model at %d of %d offsets: %s", len(bad_offsets),
                    len(IRQ_OFFSETS_NS), sorted(bad_offsets))
    await final_check(env, errors)


# Last in the module: on a block that misses the pulse a FIFO assertion stops the simulation.

@cocotb.test()
async def block_reset_40ns_slow_stream_clock_at_8_phases(dut):
    """A 40 ns aresetn pulse (the input rule's minimum) while one channel's s_clk runs at
    20 MHz, shorter than that clock's period, falling at 8 phases of it, with writes of
    every channel in flight: no assertion fires, every channel comes back DISABLED with
    enable, TAIL and HEAD 0, no AR or AW before it is enabled again, and re-armed channels
    work as the model says."""
    cfg = cfg_from_env()
    slow = cfg.num_ch - 1
    env = FdmEnv(dut, test_seed(9801), s_clk={slow: SLOW_20MHZ_NS},
                 mem_args={"b_latency": (150, 250), "w_stall": 0.2})
    await env.start()
    errors = Findings()
    ring_log2 = 3
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=ring_log2)
    await Timer(policy_settle_ns(env), unit="ns")
    slow_clk = getattr(dut, f"s{slow}_clk")
    last_fall_cycle = 0
    for k in range(8):
        phase_ps = 125 + k * int(SLOW_20MHZ_NS * 1000) // 8
        label = f"aresetn 40 ns at s{slow}_clk + {phase_ps} ps"
        await writes_in_flight_everywhere(env, range(cfg.num_ch), ring_log2)
        async with env.bus.lock:
            await RisingEdge(slow_clk)
            await Timer(phase_ps, unit="ps")
            fall, _ = await block_pulse(env, MIN_ARESETN_PS)
        in_flight = sum(1 for ch in range(cfg.num_ch) for aw in open_writes(env, ch)
                        if aw["cycle"] > last_fall_cycle)
        last_fall_cycle = fall.cycle
        assert in_flight, f"{label}: stimulus: no write in flight at the fall"
        cocotb.log.info("%s: %d writes in flight at the fall", label, in_flight)
        if not await check_back_disabled(env, errors, label):
            report(errors)
        await Timer(1000, unit="ns")
        for ch in range(cfg.num_ch):
            errors += [f"{label}: {line} before enable was written"
                       for line in bus_starts(env, ch, fall.cycle, env.mem.cycle)]
        await rearm(env, ring_log2)
        await Timer(policy_settle_ns(env), unit="ns")
    plans = {ch: [env.rng.randint(16, 1200) for _ in range(2)] for ch in range(cfg.num_ch)}
    for ch, plan in plans.items():
        await post_quick(env, ch, buffer_lengths(plan))
    await send_plans(env, plans)
    await final_check(env, errors)


@cocotb.test()
async def block_reset_with_10mhz_stream_clock(dut):
    """One channel's s_clk at 10 MHz, the low end of the stream clock range, streams long
    packets throughout; 40 ns aresetn pulses cut one of them in the middle, at 4 phases of
    that clock, with writes of the other channels in flight. The cut packet is discarded
    to its end; the block comes back and re-armed channels, the slow one included, work
    as the model says."""
    cfg = cfg_from_env()
    slow = cfg.num_ch - 1
    env = FdmEnv(dut, test_seed(9802), s_clk={slow: SLOW_10MHZ_NS},
                 mem_args={"b_latency": (150, 250), "w_stall": 0.2})
    await env.start()
    errors = Findings()
    rng = env.rng
    ring_log2 = 3
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=ring_log2)
    await Timer(policy_settle_ns(env), unit="ns")
    slow_clk = getattr(dut, f"s{slow}_clk")
    fast = [ch for ch in range(cfg.num_ch) if ch != slow]
    for k in range(4):
        phase_ps = 250 + k * int(SLOW_10MHZ_NS * 1000) // 4
        label = f"aresetn 40 ns at s{slow}_clk + {phase_ps} ps"
        await writes_in_flight_everywhere(env, fast, ring_log2)
        slow_lengths = [rng.randint(300, 500), 400]      # the second is cut after ~30 beats
        await post_quick(env, slow, buffer_lengths(slow_lengths))
        monitor = env.monitors[slow]
        ended = len(monitor.packets)
        for n in slow_lengths:
            await env.send(slow, rng.randbytes(n))
        # TVALID stays high from one packet to the next, so wait for the first one's end:
        # a packet queued behind the cut one would wait, under the stall policy, for
        # descriptors on the re-armed ring.
        while len(monitor.packets) == ended or len(monitor.data) < 120:
            await RisingEdge(slow_clk)
        async with env.bus.lock:
            await RisingEdge(slow_clk)
            await Timer(phase_ps, unit="ps")
            fall, open_now = await block_pulse(env, MIN_ARESETN_PS)
        assert open_now == [slow], f"{label}: stimulus: packets open at the fall on {open_now}"
        cocotb.log.info("%s: ch%d packet cut at the fall", label, slow)
        if not await check_back_disabled(env, errors, label):
            report(errors)
        start = get_sim_time("ns")
        while not env.sources[slow].idle():               # the rest of the cut packet
            await Timer(1000, unit="ns")
            if get_sim_time("ns") - start > 60_000:
                errors.append(f"{label}: ch{slow} takes no more of the cut packet 60 us "
                              f"after the fall (TREADY {getattr(dut, f's{slow}_axis_tready').value})")
                report(errors)
        await Timer(1000, unit="ns")
        for ch in range(cfg.num_ch):
            errors += [f"{label}: {line} before enable was written"
                       for line in bus_starts(env, ch, fall.cycle, env.mem.cycle)]
        await rearm(env, ring_log2)
        await Timer(policy_settle_ns(env), unit="ns")
    plans = {ch: [rng.randint(16, 1200) for _ in range(2)] for ch in range(cfg.num_ch)}
    for ch, plan in plans.items():
        await post_quick(env, ch, buffer_lengths(plan))
    await send_plans(env, plans)
    await final_check(env, errors)


@cocotb.test()
async def tail_right_after_control_reset(dut):
    """TAIL written on every channel, then wb_rstn: straight after the release, while the
    drains the reset starts still run, TAIL reads as the model gives it (its reset value)."""
    env = FdmEnv(dut, test_seed(9510))
    await env.start()
    cfg = env.cfg
    for ch in range(cfg.num_ch):
        await env.ch_write(ch, "TAIL", 5)
    async with env.bus.lock:
        await pulse(env, "wb")
    errors = []
    for ch in range(cfg.num_ch):
        got = await env.ch_read(ch, "TAIL")
        want = env.model.reg_read(ch, "TAIL")
        if got != want:
            errors.append(f"ch{ch} TAIL reads {got} after wb_rstn, model {want}")
    assert not errors, "; ".join(errors)
