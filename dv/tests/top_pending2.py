"""Two s_rstn pulses close together on a running channel: once CTRL.soft_reset reads 0 the
reset has cleared enable and TAIL, and the channel starts again when re-armed."""
import cocotb
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from fdm_cfg import CTRL_ENABLE, CTRL_SOFT_RESET, State, ch_reg
from fdm_env import WB_CLK_NS, FdmEnv, test_seed
from top_resets import (CLOCK_GRID_PS, STATE_MASK, Findings, at_phase, buffer_lengths,
                        check_clock_grid, default_ctrl, final_check, heads_reach_model, pulse,
                        report)

PULSE_PS = 1_000
GAPS_PS = range(10_000, 80_001, 500)        # fall to fall
PHASES_PER_GAP = 2                          # each at a random phase to the clocks
SETTLE_PS = int(4 * WB_CLK_NS * 1000)       # the pin reaches the control domain 2-3 wb_clk late
RING_LOG2 = 3


async def poll_soft_reset_done(env, ch, timeout_ns=10_000):
    """CTRL once soft_reset reads 0, or None after timeout_ns."""
    start = get_sim_time("ns")
    while (ctrl := await env.ch_read(ch, "CTRL")) & CTRL_SOFT_RESET:
        if get_sim_time("ns") - start > timeout_ns:
            return None
    return ctrl


async def write_acked(env, ch, name, value, errors, label):
    """A write software makes on a DISABLED channel: it must be ACKed; the model takes it."""
    if await env.reg_write(ch_reg(ch, name), value):
        errors.append(f"{label}: ch{ch} {name} <= {value:#x} got ERR")
        return False
    model_err, _ = env.model.reg_write(ch, name, value)
    assert not model_err, f"{label}: model refuses {name} <= {value:#x}"
    return True


async def arm_and_send(env, ch, errors, label):
    """Programming guide order: ring registers, enable, then two buffers and TAIL; the
    channel must reach RUNNING and one packet must complete. The spare buffer leaves TAIL
    ahead of HEAD, so a TAIL the next reset does not clear shows. False if the channel
    did not start."""
    base = env.ring_base[ch]
    env.ctrl[ch] = default_ctrl()
    for name, value in (("RING_BASE_LO", base & 0xFFFF_FFFF), ("RING_BASE_HI", base >> 32),
                        ("RING_LOG2", RING_LOG2), ("CTRL", env.ctrl[ch])):
        if not await write_acked(env, ch, name, value, errors, label):
            return False
    length = env.rng.randint(16, 600)
    for n in buffer_lengths([length, 256]):
        env.post(ch, env.alloc(n, env.rng.choice(range(0, env.cfg.beat_bytes, 4))), n)
    if not await write_acked(env, ch, "TAIL", env.tail[ch], errors, label):
        return False
    start = get_sim_time("ns")
    while (status := await env.ch_read(ch, "STATUS")) & STATE_MASK != State.RUNNING:
        if get_sim_time("ns") - start > 2_000:
            errors.append(f"{label}: ch{ch} STATUS {status:#x} 2 us after re-arming, not RUNNING")
            return False
    await env.send(ch, env.rng.randbytes(length))
    await env.sources[ch].wait()
    await heads_reach_model(env)
    return True


async def recover(env, ch, label):
    """A requested soft reset, to carry on the sweep after a round that left the channel
    stuck: both the block and the model end DISABLED with enable and TAIL 0."""
    await env.soft_reset_request(ch)
    await env.soft_reset_wait(ch, timeout_ns=10_000)
    ctrl = await env.ch_read(ch, "CTRL")
    tail = await env.ch_read(ch, "TAIL")
    status = await env.ch_read(ch, "STATUS")
    assert not ctrl & CTRL_ENABLE and not tail and status & STATE_MASK == State.DISABLED, \
        f"{label}: ch{ch} not recovered by a soft reset: CTRL {ctrl:#x} TAIL {tail} " \
        f"STATUS {status:#x}"


@cocotb.test()
async def double_stream_reset_pulse(dut):
    """Channel 0 RUNNING at 200 MHz s_clk, a descriptor spare, no traffic: two 1 ns s_rstn
    pulses whose falls are 10 to 80 ns apart (0.5 ns steps, each at two random phases to
    the clocks).
    Once CTRL.soft_reset reads 0: enable 0, TAIL 0, HEAD 0, DISABLED; then ring registers,
    enable and TAIL are ACKed, the channel runs and a packet completes as the model says."""
    env = FdmEnv(dut, test_seed(9921), max_cycles=2_000_000)
    await env.start()
    await check_clock_grid(dut)
    ch = 0
    errors = Findings()
    bad_gaps = []
    env.ring_base[ch] = env.addr_base + 0x0001_0000
    env.ring_log2[ch] = RING_LOG2
    assert await arm_and_send(env, ch, errors, "first arming"), errors
    for gap_ps in [gap for gap in GAPS_PS for _ in range(PHASES_PER_GAP)]:
        phase_ps = env.rng.randrange(CLOCK_GRID_PS)
        label = f"gap {gap_ps / 1000:.1f} ns at +{phase_ps} ps"
        await at_phase(phase_ps)
        await pulse(env, "s", ch, PULSE_PS)
        await Timer(gap_ps - PULSE_PS, unit="ps")
        await pulse(env, "s", ch, PULSE_PS)
        await Timer(SETTLE_PS, unit="ps")
        ctrl = await poll_soft_reset_done(env, ch)
        if ctrl is None:
            errors.append(f"{label}: ch{ch} CTRL.soft_reset still 1 10 us after the pulses")
            report(errors)
        tail = await env.ch_read(ch, "TAIL")
        status = await env.ch_read(ch, "STATUS")
        head = await env.ch_read(ch, "HEAD")
        broken = bool(ctrl & CTRL_ENABLE or tail or head or status & STATE_MASK != State.DISABLED)
        if broken:
            errors.append(f"{label}: CTRL.soft_reset reads 0 with CTRL {ctrl:#x} TAIL {tail} "
                          f"HEAD {head} STATUS {status:#x}: expected enable 0, TAIL 0, HEAD 0, "
                          "DISABLED")
        if not await arm_and_send(env, ch, errors, label):
            broken = True
            await recover(env, ch, label)
            assert await arm_and_send(env, ch, errors, f"{label}, after a soft reset"), errors
        if broken:
            bad_gaps.append(gap_ps / 1000)
    cocotb.log.info("double pulse: %d of %d pairs broke the rule, gaps %s ns", len(bad_gaps),
                    len(GAPS_PS) * PHASES_PER_GAP, bad_gaps)
    await final_check(env, errors)
