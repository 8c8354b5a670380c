"""Directed cases for coverage holes no other test reaches: a soft-reset request that reaches
the core while it already drains for s_rstn."""
import cocotb
from cocotb.triggers import Timer

from fdm_cfg import CTRL_ENABLE, CTRL_SOFT_RESET, State, ch_reg
from fdm_env import FdmEnv, status, test_seed
from fdm_wb_pipe import WbOp, WbPipeMaster
from top_corners import rearm_and_check


@cocotb.test()
async def request_reaches_core_in_drain(dut):
    """s_rstn falls, and a CTRL soft-reset write is accepted one wb_clk edge later: the
    control domain has not seen s_rstn yet (it takes it two edges late) and takes the
    write as a request, while the core sees the framing reset within about 16 ns and
    drains. The request's snapshot launches at the next wb_clk edge at the earliest, so it
    reaches the core in DRAINING, which takes it there; one drain ends both."""
    env = FdmEnv(dut, test_seed(9601))
    await env.start()
    ch = 0
    await env.setup_channel(ch, ring_log2=3)
    await env.post_buffers(ch, [128])
    await env.send(ch, env.rng.randbytes(96))
    await env.wait_settled()
    await env.check()
    rst = getattr(dut, f"s{ch}_rstn")
    value = (env.ctrl[ch] & ~CTRL_ENABLE) | CTRL_SOFT_RESET

    def fall(index):
        if index == 0:
            rst.value = 0   # half a cycle before the CTRL write's accepting edge

    master = WbPipeMaster(dut, env.bus.lock)
    ops = [WbOp(ch_reg(ch, "HEAD")), WbOp(ch_reg(ch, "CTRL"), value)]
    results = await master.run(ops, on_accept=fall)
    assert [r.ack for r in results] == [True, True], "HEAD read or CTRL write not ACKed"
    assert results[1].accept_cycle == results[0].accept_cycle + 1, \
        "stimulus: the CTRL write was not accepted one edge after s_rstn fell"
    env.model.soft_reset_request(ch)
    env.ctrl[ch] &= ~CTRL_ENABLE
    env.model.stream_reset(ch)
    assert await env.ch_read(ch, "CTRL") & CTRL_SOFT_RESET, "soft reset not pending in s_rstn"
    await Timer(400, unit="ns")
    rst.value = 1
    env.tail[ch] = 0
    await env.soft_reset_wait(ch)
    assert (await status(env, ch))[0] == State.DISABLED
    await rearm_and_check(env, ch)
