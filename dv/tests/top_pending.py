"""CTRL.soft_reset after resets of a slow stream domain: s_rstn pulses shorter than a
stream period, and short power-ups with a 1-4 MHz stream clock. Software re-arms at the
first 0, and the re-arm must hold. Helpers from top_resets."""
import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from fdm_cfg import (CTRL_ENABLE, CTRL_SOFT_RESET, CTRL_STALL, CTRL_WEIGHT_LSB, DEF_WEIGHT,
                     State, ch_reg)
from fdm_env import RING_REGION, RING_STRIDE, WB_CLK_NS, FdmEnv, cfg_from_env, test_seed
from top_resets import (STATE_MASK, Fall, Findings, WbResponses, buffer_lengths,
                        final_check, heads_reach_model, now_ps, pulse, report, timed_write)

WB_PS = int(WB_CLK_NS * 1000)
FIRST_POLL_PS = 4 * WB_PS       # software polls from four wb_clk cycles after the fall
RING_LOG2 = 4
CTRL_RUN = CTRL_STALL | DEF_WEIGHT << CTRL_WEIGHT_LSB | CTRL_ENABLE
POLICY_SETTLE_PERIODS = 20      # CTRL reaches the stream side within this
PENDING_LIMIT_PS = 50_000_000   # CTRL.soft_reset still 1 this long after a reset fails
SPREAD_PS = 30_000              # power-up: the inputs fall, and rise, up to 30 ns apart
EDGE_AMONG_FALLS = 0.75         # power-up: how often a slow clock edge comes among the falls
POWER_UPS = {250: 20, 400: 16, 1000: 8}    # per stream period (ns)


def ns(ps):
    return f"{ps / 1000:.0f} ns"


async def read_ctrl(env, responses, ch):
    """(CTRL, ps of the edge that answered)."""
    value = await env.ch_read(ch, "CTRL")
    return value, responses.last[0]


async def rearm(env, responses, ch, lengths, zero_ps, origin_ps, errors, label):
    """Straight after CTRL.soft_reset read 0 at zero_ps: ring registers, a descriptor per
    length, CTRL enable = 1, TAIL (programming guide, ring set-up and posting). The reset
    is over, so every write must get ACK. Returns ({register: ACK ps}, buffer lengths
    posted, whether every write got ACK)."""
    cfg = env.cfg
    base = env.addr_base + RING_REGION + RING_STRIDE * ch
    env.ring_base[ch], env.ring_log2[ch] = base, RING_LOG2
    steps = [("RING_BASE_LO", base & 0xFFFF_FFFF)]
    if cfg.addr_bits > 32:
        steps.append(("RING_BASE_HI", base >> 32))   # robot-min has none
    steps.append(("RING_LOG2", RING_LOG2))
    acked = {}

    async def write(name, value):
        err, ps, _ = await timed_write(env, responses, ch_reg(ch, name), value)
        if err:
            errors.append(f"{label}: ch{ch} {name} <= {value:#x} got ERR {ns(ps - zero_ps)} "
                          f"after CTRL.soft_reset read 0 ({ns(ps - origin_ps)} after the "
                          "reset), when the reset is over")
            return
        model_err, _ = env.model.reg_write(ch, name, value)
        assert not model_err, f"{label}: model refuses {name} <= {value:#x}"
        acked[name] = ps

    for name, value in steps:
        await write(name, value)
    posted = []
    if len(acked) == len(steps):
        for length in buffer_lengths(lengths):
            addr = env.alloc(length, env.rng.choice(range(0, cfg.beat_bytes, 4)))
            env.post(ch, addr, length)
            posted.append(length)
    await write("CTRL", CTRL_RUN)
    if "CTRL" in acked:
        env.ctrl[ch] = CTRL_RUN
    await write("TAIL", env.tail[ch])
    return acked, posted, len(acked) == len(steps) + 2


async def watch(env, responses, ch, until_ps, zero_ps, origin_ps, errors, label, others=()):
    """Poll CTRL and STATUS of ch, and CTRL of one of others in turn, until until_ps. No
    reset came since CTRL.soft_reset of ch read 0 at zero_ps, so it stays 0 (and that of
    others); an enable written 1 stays 1; STATUS never shows DRAINING. Returns the polls
    of ch as text."""
    found = set()

    def once(key, line):
        if key not in found:
            found.add(key)
            errors.append(f"{label}: {line}")

    want_enable = env.model.reg_read(ch, "CTRL") & CTRL_ENABLE
    trace = []
    k = 0
    while now_ps() < until_ps:
        ctrl, ps = await read_ctrl(env, responses, ch)
        state = await env.ch_read(ch, "STATUS") & STATE_MASK
        trace.append(f"{ns(ps - origin_ps)}:{ctrl & 7:x}/{state}")
        if ctrl & CTRL_SOFT_RESET:
            once("again", f"ch{ch} CTRL.soft_reset read 0 at {ns(zero_ps - origin_ps)} after "
                          f"the reset, then 1 again at {ns(ps - origin_ps)} with no new reset")
        if want_enable and not ctrl & CTRL_ENABLE:
            once("enable", f"ch{ch} CTRL.enable reads 0 at {ns(ps - origin_ps)} after the "
                           "reset; it was written 1 and ACKed after CTRL.soft_reset read 0")
        if state == State.DRAINING:
            once("draining", f"ch{ch} STATUS DRAINING at {ns(ps - origin_ps)} after the "
                             f"reset; CTRL.soft_reset read 0 at {ns(zero_ps - origin_ps)}")
        if others:
            other = others[k % len(others)]
            k += 1
            ctrl, ps = await read_ctrl(env, responses, other)
            if ctrl & CTRL_SOFT_RESET:
                once(f"again{other}", f"ch{other} CTRL.soft_reset reads 1 at "
                                      f"{ns(ps - origin_ps)} after the reset, after it read "
                                      "0 with no new reset")
    return trace


async def check_armed(env, ch, errors, label):
    """CTRL (enable, stall, soft_reset), TAIL and STATUS as the model has them."""
    model = env.model
    ctrl = await env.ch_read(ch, "CTRL")
    tail = await env.ch_read(ch, "TAIL")
    status = await env.ch_read(ch, "STATUS")
    fields = CTRL_ENABLE | CTRL_STALL | CTRL_SOFT_RESET
    want_ctrl = model.reg_read(ch, "CTRL")
    if ctrl & fields != want_ctrl & fields:
        errors.append(f"{label}: ch{ch} CTRL {ctrl:#x} after the re-arm, expected "
                      f"{want_ctrl:#x} (enable, stall, soft_reset)")
    if tail != model.reg_read(ch, "TAIL"):
        errors.append(f"{label}: ch{ch} TAIL {tail} after the re-arm, expected "
                      f"{model.reg_read(ch, 'TAIL')}")
    if status & STATE_MASK != int(model.state(ch)):
        errors.append(f"{label}: ch{ch} STATUS {status:#x} after the re-arm, expected "
                      f"{model.state(ch)!r}")


async def packets_complete(env, ch, buffers, errors, label):
    """A packet into each posted buffer: the stream takes them and HEAD reaches the
    model's, within a generous time."""
    seen = env.packets_seen[ch]
    lengths = [env.rng.randint(4, n) for n in buffers]
    for length in lengths:
        await env.send(ch, env.rng.randbytes(length))
    beats = sum(-(-n // env.cfg.beat_bytes) for n in lengths)
    timeout_ns = 20_000 + 4 * beats * env.s_clk[ch]
    start = get_sim_time("ns")
    while env.packets_seen[ch] < seen + len(lengths) or \
            (head := await env.ch_read(ch, "HEAD")) != env.model.head(ch):
        if get_sim_time("ns") - start > timeout_ns:
            status = await env.ch_read(ch, "STATUS")
            drops = await env.ch_read(ch, "CNT_DROP_NODESC")
            errors.append(f"{label}: ch{ch} {env.packets_seen[ch] - seen} of {len(lengths)} "
                          f"packets taken, HEAD {await env.ch_read(ch, 'HEAD')} "
                          f"{timeout_ns:.0f} ns after they were sent, model "
                          f"{env.model.head(ch)}: STATUS {status:#x}, CNT_DROP_NODESC {drops}")
            return
        await Timer(200, unit="ns")
    env.model.observe_head(ch, head)


async def poll_until_zero(env, responses, ch, fall, errors, label):
    """Poll CTRL of ch until soft_reset reads 0: ([(ps, CTRL)] from the fall, the last
    CTRL). Fails the test once it has read 1 for PENDING_LIMIT_PS."""
    reads = []
    while True:
        ctrl, ps = await read_ctrl(env, responses, ch)
        reads.append((ps - fall.ps, ctrl))
        if not ctrl & CTRL_SOFT_RESET:
            return reads, ctrl
        if ps - fall.ps > PENDING_LIMIT_PS:
            errors.append(f"{label}: ch{ch} CTRL.soft_reset still 1 {ns(PENDING_LIMIT_PS)} "
                          "after the reset")
            report(errors)


# --------------------------------------------------------------------------- s_rstn pulse

@cocotb.test()
@cocotb.parametrize(period_ns=[50, 77, 100, 250], width_ps=[1000, 20_000])
async def slow_stream_reset_rearm(dut, period_ns, width_ps):
    """A running channel with its s_clk at 20, 13, 10 or 4 MHz (aclk 500 MHz, wb_clk
    100 MHz); its s_rstn low for 1 or 20 ns at a random phase of that clock, 3 times.
    CTRL polled from four wb_clk cycles after the fall reads soft_reset = 1 until the
    reset is done (enable cleared), then 0. At the first 0 software re-arms (ring, CTRL
    enable, TAIL): every write gets ACK, soft_reset stays 0, STATUS never shows DRAINING,
    enable and TAIL keep their values, the channel is RUNNING and packets sent then
    complete as the model says."""
    cfg = cfg_from_env()
    ch = cfg.num_ch - 1
    env = FdmEnv(dut, test_seed(9901 + period_ns + width_ps // 1000), s_clk={ch: period_ns},
                 mem_args={"b_latency": (20, 60)})
    await env.start()
    responses = WbResponses(env)
    rng = env.rng
    slow_clk = getattr(dut, f"s{ch}_clk")
    period_ps = period_ns * 1000
    errors = Findings()
    await env.setup_channel(ch, ring_log2=RING_LOG2)
    await Timer(POLICY_SETTLE_PERIODS * period_ps, unit="ps")
    for _ in range(3):
        phase_ps = rng.randrange(period_ps)
        label = f"s{ch}_clk {period_ns} ns, s_rstn {ns(width_ps)} at +{phase_ps} ps"
        plan = [rng.randint(8, 64) for _ in range(2)]
        await env.post_buffers(ch, buffer_lengths(plan), range(0, cfg.beat_bytes, 4))
        for length in plan:
            await env.send(ch, rng.randbytes(length))
        await env.streams_idle()
        await heads_reach_model(env, timeout_ns=40_000)
        status = await env.ch_read(ch, "STATUS")
        assert status & STATE_MASK == State.RUNNING, f"{label}: stimulus: STATUS {status:#x}"

        await RisingEdge(slow_clk)
        await Timer(phase_ps, unit="ps")
        fall = await pulse(env, "s", ch, width_ps)
        wait_ps = fall.ps + FIRST_POLL_PS - now_ps()
        if wait_ps > 0:
            await Timer(wait_ps, unit="ps")
        reads, ctrl = await poll_until_zero(env, responses, ch, fall, errors, label)
        zero_ps = fall.ps + reads[-1][0]
        if len(reads) == 1:
            errors.append(f"{label}: ch{ch} CTRL.soft_reset reads 0 at the first poll, "
                          f"{ns(reads[0][0])} after the fall; it reads 1 from two to three "
                          "wb_clk cycles after the pulse until the drain and flush are done")
        if ctrl & CTRL_ENABLE:
            errors.append(f"{label}: ch{ch} CTRL {ctrl:#x} when soft_reset first reads 0, "
                          f"{ns(zero_ps - fall.ps)} after the fall: enable still 1, yet the "
                          "reset's end clears it")
        acked, posted, complete = await rearm(env, responses, ch,
                                              [rng.randint(8, 64) for _ in range(3)],
                                              zero_ps, fall.ps, errors, label)
        trace = await watch(env, responses, ch, zero_ps + 2_000_000 + 20 * period_ps,
                            zero_ps, fall.ps, errors, label)
        cocotb.log.info("%s: CTRL[2:0] from the fall %s; re-arm ACKs %s; then CTRL[2:0]/state "
                        "%s", label, " ".join(f"{ns(t)}:{c & 7:x}" for t, c in reads),
                        {name: ns(ps - fall.ps) for name, ps in acked.items()},
                        " ".join(trace[:12]))
        await check_armed(env, ch, errors, label)
        if complete:
            await packets_complete(env, ch, posted, errors, label)
        report(errors)
    await final_check(env, errors)


# --------------------------------------------------------------------------- power-up

def power_up_times(env, width_ps, spread_ps):
    """Fall and rise times (ps) of aresetn, wb_rstn and every s_rstn, in that order: they
    fall within spread_ps in random order, and rise likewise from width_ps."""
    count = 2 + env.cfg.num_ch
    falls = [env.rng.randint(0, spread_ps) for _ in range(count)]
    rises = [width_ps + env.rng.randint(0, spread_ps) for _ in range(count)]
    return falls, rises


async def power_up(env, falls, rises):
    """Drive aresetn, wb_rstn and every s_rstn low at falls and high at rises (ps from
    now). The model takes every reset at the first fall, which is returned."""
    dut, model = env.dut, env.model
    assert not any(mon.open for mon in env.monitors.values()), "power-up with a packet open"
    inputs = [dut.aresetn, dut.wb_rstn] + [getattr(dut, f"s{ch}_rstn")
                                           for ch in range(env.cfg.num_ch)]
    events = sorted([(at, k, 0) for k, at in enumerate(falls)] +
                    [(at, k, 1) for k, at in enumerate(rises)])
    start = now_ps()
    fall = None
    async with env.bus.lock:
        for at_ps, k, level in events:
            if start + at_ps > now_ps():
                await Timer(start + at_ps - now_ps(), unit="ps")
            inputs[k].value = level
            if fall is None:
                fall = Fall(env)
                model.block_reset()
                model.wb_reset()
                for ch in range(env.cfg.num_ch):
                    model.stream_reset(ch)
                    env.tail[ch] = 0
                    env.ctrl[ch] = 0
    return fall


@cocotb.test()
@cocotb.parametrize(period_ns=[250, 400, 1000])
async def slow_stream_powerup(dut, period_ns):
    """Short power-ups, one after another, with s_clk[1] at 4, 2.5 or 1 MHz and the other
    clocks at their rated frequency: aresetn, wb_rstn and every s_rstn low together for
    less than that period, falling and rising 0-30 ns apart, at a random phase of the
    slow clock (three times in four with one of its edges among the falls, where the two
    stream reset synchronizers of channel 1 can assert an edge apart, as from power-up
    state). Software polls CTRL of every channel until soft_reset reads 0 (bring-up),
    re-arms channel 1 at once and watches for ten of its periods: soft_reset stays 0 on
    every channel, and the re-arm holds as in slow_stream_reset_rearm."""
    cfg = cfg_from_env()
    ch = 1
    env = FdmEnv(dut, test_seed(9951 + period_ns), s_clk={ch: period_ns},
                 mem_args={"b_latency": (20, 60)})
    await env.start()
    responses = WbResponses(env)
    rng = env.rng
    slow_clk = getattr(dut, f"s{ch}_clk")
    period_ps = period_ns * 1000
    others = [c for c in range(cfg.num_ch) if c != ch]
    errors = Findings()
    for rnd in range(POWER_UPS[period_ns]):
        width_ps = rng.randint(40_000, period_ps - SPREAD_PS - 10_000)
        falls, rises = power_up_times(env, width_ps, SPREAD_PS)
        # The slow clock's next edge comes edge_ps after the first fall: most times before
        # the last, so that the inputs fall on both sides of it.
        first, last = min(falls), max(falls)
        if rng.random() < EDGE_AMONG_FALLS:
            edge_ps = rng.randint(0, last - first)
        else:
            edge_ps = rng.randrange(period_ps)
        lead_ps = period_ps - edge_ps - first        # after a rising edge, to time 0
        label = f"power-up {rnd} (s{ch}_clk {period_ns} ns, its edge {ns(edge_ps)} after " \
                f"the first fall, resets {ns(width_ps)})"
        await RisingEdge(slow_clk)
        fall = await power_up(env, [at + lead_ps for at in falls],
                              [at + lead_ps for at in rises])
        zero_ps = {}
        for c in range(cfg.num_ch):
            reads, _ = await poll_until_zero(env, responses, c, fall, errors, label)
            zero_ps[c] = fall.ps + reads[-1][0]
        acked, posted, complete = await rearm(env, responses, ch, [rng.randint(4, 16)],
                                              zero_ps[ch], fall.ps, errors, label)
        trace = await watch(env, responses, ch, now_ps() + 10 * period_ps, zero_ps[ch],
                            fall.ps, errors, label, others)
        cocotb.log.info("%s: soft_reset 0 from %s; re-arm ACKs %s; then CTRL[2:0]/state %s",
                        label, {c: ns(ps - fall.ps) for c, ps in zero_ps.items()},
                        {name: ns(ps - fall.ps) for name, ps in acked.items()},
                        " ".join(trace[:8]))
        await check_armed(env, ch, errors, label)
        if complete:
            await packets_complete(env, ch, posted, errors, label)
        report(errors)
    await final_check(env, errors)
