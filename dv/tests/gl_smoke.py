"""Gate-level smoke test of the synthesized robot-min netlist (make gl): control outputs
known after reset from X, traffic on both channels, a DECERR that halts channel 0, its
soft reset and re-arm, and FdmEnv.check() against the model."""
import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from fdm_cfg import Cause, State
from fdm_env import FdmEnv, status, test_seed
from top_errors import expect_halt, inject, send_all, soft_reset, wait_state

MAX_CYCLES = 100_000
X_WINDOW_CYCLES = 25   # aclk cycles after release; the first register access comes later

CONTROL_OUTPUTS = (
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_wlast", "m_axi_bready", "m_axi_arvalid",
    "m_axi_rready", "s0_axis_tready", "s1_axis_tready", "wb_ack", "wb_err", "wb_stall", "irq")
DATA_OUTPUTS = (
    "m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst",
    "m_axi_awlock", "m_axi_awcache", "m_axi_awprot", "m_axi_awqos", "m_axi_wdata",
    "m_axi_wstrb", "m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize",
    "m_axi_arburst", "m_axi_arlock", "m_axi_arcache", "m_axi_arprot", "m_axi_arqos",
    "wb_dat_r")


def unknown_bits(signal):
    """Number of X or Z bits in a signal's value."""
    return sum(1 for bit in str(signal.value) if bit not in "01")


async def outputs_known_after_reset(dut, x_data):
    """From aresetn's release, at the release and every aclk falling edge for
    X_WINDOW_CYCLES: any control output not 0/1 fails at once; data outputs holding X are
    collected in x_data (name: most X bits seen) and logged."""
    await RisingEdge(dut.aresetn)
    for cycle in range(X_WINDOW_CYCLES):
        bad = {name: str(getattr(dut, name).value) for name in CONTROL_OUTPUTS
               if unknown_bits(getattr(dut, name))}
        assert not bad, f"control outputs not known {cycle} aclk cycles after reset: {bad}"
        for name in DATA_OUTPUTS:
            count = unknown_bits(getattr(dut, name))
            if count:
                x_data[name] = max(x_data.get(name, 0), count)
        await FallingEdge(dut.aclk)
    if x_data:
        dut._log.warning("data outputs with X bits after reset (most bits seen): %s", x_data)
    else:
        dut._log.info("control outputs known and no X on any AXI or Wishbone output after reset")


@cocotb.test()
async def gl_smoke(dut):
    env = FdmEnv(dut, test_seed(9901), max_cycles=MAX_CYCLES,
                 mem_args={"b_latency": (2, 20), "aw_stall": 0.1, "w_stall": 0.1})
    x_check = cocotb.start_soon(outputs_known_after_reset(dut, {}))
    await env.start()
    await x_check   # done before the first register access; a failure there ends the test

    cfg, rng = env.cfg, env.rng
    bad, good, bad_index = 0, 1, 1
    await env.setup_channel(bad, ring_log2=3, stall=False)   # drop: the halted channel never blocks
    addrs = await env.post_buffers(bad, [512, 512, 256])
    inject(env, addrs[bad_index] + 64, addrs[bad_index] + 80, "DECERR")
    await env.setup_channel(good, ring_log2=3)
    good_lengths = [rng.randint(40, 600) for _ in range(4)]
    await env.post_buffers(good, [(n + 3) & ~3 for n in good_lengths], range(0, cfg.beat_bytes, 4))
    await Timer(2000, unit="ns")   # descriptors prefetched before the drop-policy stream starts
    good_task = cocotb.start_soon(send_all(env, good, [rng.randbytes(n) for n in good_lengths]))
    await send_all(env, bad, [rng.randbytes(512), rng.randbytes(512), rng.randbytes(256)])
    await good_task
    await wait_state(env, bad, State.HALTED)
    await expect_halt(env, bad, Cause.DATA_DECERR, bad_index)
    assert env.mem.faults.get("b_decerr"), "stimulus: the DECERR range was never written"
    assert [r["index"] for r in env.model.records(bad)] == list(range(bad_index))

    await soft_reset(env, bad)
    state, cause = await status(env, bad)
    assert (state, cause) == (State.DISABLED, Cause.DATA_DECERR), \
        f"ch{bad} after soft reset: {state.name} {cause.name}, DISABLED DATA_DECERR expected"

    # re-arm from ring index 0 and stream on both channels again
    await env.setup_channel(bad, ring_log2=3)
    await env.post_buffers(bad, [256, 128])
    await env.post_buffers(good, [200])
    tasks = [cocotb.start_soon(send_all(env, bad, [rng.randbytes(256), rng.randbytes(128)])),
             cocotb.start_soon(send_all(env, good, [rng.randbytes(200)]))]
    for task in tasks:
        await task
    await env.check()
    assert (await status(env, bad))[0] == State.RUNNING, f"ch{bad} not running after re-arm"
