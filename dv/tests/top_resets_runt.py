"""0.5 ns aresetn pulses, shorter than one period of every clock: the block reset is a
closed loop, so a runt pulse resets every domain. Helpers from top_resets."""
import cocotb
from cocotb.triggers import Timer

from fdm_cfg import CTRL_ENABLE, State
from fdm_env import FdmEnv, test_seed
from top_resets import (SHORT_PS, STATE_MASK, Findings, buffer_lengths, bus_starts,
                        check_clock_grid, pulse, report, send_plans)


@cocotb.test()
@cocotb.parametrize(phase_ps=[-250, 750])
async def short_block_reset_pulse(dut, phase_ps):
    """A 0.5 ns aresetn pulse across a common clock edge (-250) or between edges (750) while
    every channel is enabled with descriptors posted ahead of HEAD: enable and TAIL read 0,
    DISABLED, and no AR or AW until software enables again (R3, R4); all work after
    re-arming."""
    env = FdmEnv(dut, test_seed(9603))
    await env.start()
    await check_clock_grid(dut)
    cfg = env.cfg
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=3)
        plan = [env.rng.randint(16, 600) for _ in range(3)]
        await env.post_buffers(ch, buffer_lengths(plan + [256, 256]))
        for length in plan:
            await env.send(ch, env.rng.randbytes(length))
    await env.wait_settled()
    await Timer(1000, unit="ns")                       # the two spare descriptors are fetched
    assert env.mem.in_flight == 0
    label = f"0.5 ns aresetn at {phase_ps:+d} ps"
    async with env.bus.lock:
        fall = await pulse(env, "a", width_ps=SHORT_PS, phase_ps=phase_ps)
    await Timer(200, unit="ns")
    errors = Findings()
    for ch in range(cfg.num_ch):
        ctrl = await env.ch_read(ch, "CTRL")
        tail = await env.ch_read(ch, "TAIL")
        status = await env.ch_read(ch, "STATUS")
        head = await env.ch_read(ch, "HEAD")
        if ctrl & CTRL_ENABLE or tail or status & STATE_MASK != State.DISABLED or head:
            errors.append(f"{label}: ch{ch} CTRL {ctrl:#x} TAIL {tail} STATUS {status:#x} "
                          f"HEAD {head}: expected enable 0, TAIL 0, DISABLED, HEAD 0 (R3)")
    await Timer(3000, unit="ns")
    for ch in range(cfg.num_ch):
        errors += [f"{label}: {line} before enable was written (R3)"
                   for line in bus_starts(env, ch, fall.cycle, env.mem.cycle)]
    report(errors)
    plans = {}
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=3)
        plans[ch] = [env.rng.randint(16, 1200) for _ in range(8)]
        await env.post_buffers(ch, buffer_lengths(plans[ch]), range(0, cfg.beat_bytes, 4))
    await send_plans(env, plans)
    await env.check()
