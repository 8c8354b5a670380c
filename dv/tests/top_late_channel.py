"""A stream clock stopped through an aresetn pulse: the channel left behind by the reset
sequencer, and how it comes up once its clock runs again."""
import cocotb
from cocotb.triggers import Timer, with_timeout
from cocotb.utils import get_sim_time

from fdm_cfg import CTRL_SOFT_RESET, State, ch_reg
from fdm_env import ACLK_NS, FdmEnv, status, test_seed
from top_corners import rearm_and_check
from top_ingress import wait_head

LEFT_BEHIND_CYCLES = 4096  # a stream block reset not seen this long is left behind


@cocotb.test()
async def stream_clock_stopped_through_aresetn(dut):
    """The last channel's s_clk stops before an aresetn pulse: its stream block reset is
    not seen, so after 4096 aclk cycles the core and the other channels leave reset
    without it. That channel reads DRAINING with soft reset pending while channel 0 runs
    traffic; once its clock runs again it takes the reset, drains and runs too."""
    env = FdmEnv(dut, test_seed(9602))
    await env.start()
    late = env.cfg.num_ch - 1
    for ch in (0, late):
        await env.setup_channel(ch, ring_log2=3)
        await env.post_buffers(ch, [128])
        await env.send(ch, env.rng.randbytes(100))
    await env.wait_settled()
    await env.check()

    clock = env.s_clocks[late]
    clock.stop()
    env.model.block_reset()
    env.model.chans[late].sr_pending = True
    await env.pulse_aresetn()
    for ch in range(env.cfg.num_ch):
        env.tail[ch] = 0   # aresetn cleared TAIL: the next descriptor goes at ring index 0
    await Timer(int((LEFT_BEHIND_CYCLES + 200) * ACLK_NS), unit="ns")

    start = get_sim_time("ns")
    while (await env.ch_read(0, "CTRL")) & CTRL_SOFT_RESET:
        assert get_sim_time("ns") - start < 2_000, "ch0 soft reset pending: the core waits"
    assert await env.ch_read(late, "CTRL") & CTRL_SOFT_RESET, \
        f"ch{late} with its clock stopped reads no soft reset pending"
    assert (await status(env, late))[0] == State.DRAINING, \
        f"ch{late} with its clock stopped is not DRAINING"
    await env.check_counters(late, "clock stopped")   # counters read 0
    err = await env.bus.write(ch_reg(late, "TAIL"), 1)
    assert err, f"ch{late}: TAIL write accepted while its reset is pending"
    # No full check yet: it waits on every stream, the stopped one too.
    env.buffers[0] = []
    await env.setup_channel(0, ring_log2=4)
    await env.post_buffers(0, [300])
    seen = env.packets_seen[0]
    await env.send(0, env.rng.randbytes(300))
    await with_timeout(env.sources[0].wait(), 20_000, "ns")
    assert env.packets_seen[0] == seen + 1, "ch0: the packet was not taken"
    await wait_head(env, 0, timeout_ns=20_000)

    clock.start()
    await Timer(100, unit="ns")
    await env.soft_reset_wait(late, timeout_ns=20_000)
    assert (await status(env, late))[0] == State.DISABLED
    await rearm_and_check(env, late)
