"""Corner cases the rest of the suite does not reach: an error B while PAUSED, a soft reset
from PAUSED, a soft-reset request that meets a stream reset, the idle-gap close while
TREADY is low, a last beat that leaves a partial row, a full packet-status FIFO, and
wb_rstn with every channel's records held behind AW."""
import cocotb
from cocotb.triggers import Timer

import fdm_cfg
from fdm_badsrc import Beat, clean_beats
from fdm_cfg import CTRL_ENABLE, CTRL_SOFT_RESET, Cause, State, ch_reg
from fdm_env import FdmEnv, status, test_seed
from fdm_wb_pipe import WbOp, WbPipeMaster
from top_ingress import FETCH_NS, wait_for, wait_head


async def wait_state(env, ch, state, timeout_ns=20_000):
    waited = 0
    while (await status(env, ch))[0] != state:
        assert waited < timeout_ns, f"ch{ch} not {state!r} after {timeout_ns} ns"
        await Timer(100, unit="ns")
        waited += 100


async def rearm_and_check(env, ch, lengths=(60, 300)):
    """After a reset: enable again, one or two packets, then the full check."""
    env.buffers[ch] = []
    await env.setup_channel(ch, ring_log2=4)
    await env.post_buffers(ch, list(lengths))
    for n in lengths:
        await env.send(ch, env.rng.randbytes(n))
    await env.check()


@cocotb.test()
async def error_while_paused(dut):
    """DECERR on a packet's data, its B held back 3 us; the channel is paused before the B
    returns, so the halt comes from PAUSED; a soft reset then drains the halted channel."""
    env = FdmEnv(dut, test_seed(9501), mem_args={"b_latency": (1500, 1600)})
    await env.start()
    ch = 0
    await env.setup_channel(ch, ring_log2=3)
    buf = env.alloc(256)
    env.post(ch, buf, 256)
    env.model.error_range(buf, buf + 256, "DECERR", "write")
    env.mem.error_range(buf, buf + 256, "DECERR", "write")
    await env.write_tail(ch)
    await Timer(FETCH_NS, unit="ns")
    await env.send(ch, env.rng.randbytes(200))
    await wait_for("the data AW", lambda: len(env.mem.aw_log) > 0, 5000)
    env.ctrl[ch] &= ~CTRL_ENABLE
    await env.ch_write(ch, "CTRL", env.ctrl[ch], check=False)
    await wait_state(env, ch, State.PAUSED)
    assert not env.mem.b_log, "the B returned before the pause: the halt is not from PAUSED"
    await env.wait_settled()
    assert await status(env, ch) == (State.HALTED, Cause.DATA_DECERR)
    await env.check()
    await env.soft_reset_request(ch)
    await env.soft_reset_wait(ch)
    await rearm_and_check(env, ch)


@cocotb.test()
async def soft_reset_while_paused(dut):
    """Two packets land, the channel is paused, then soft reset: DRAINING from PAUSED,
    back to DISABLED with HEAD 0, and it runs again."""
    env = FdmEnv(dut, test_seed(9502))
    await env.start()
    ch = env.cfg.num_ch - 1
    await env.setup_channel(ch, ring_log2=3)
    await env.post_buffers(ch, [128, 128, 128])
    for n in (100, 64):
        await env.send(ch, env.rng.randbytes(n))
    await env.wait_settled()
    env.ctrl[ch] &= ~CTRL_ENABLE
    await env.ch_write(ch, "CTRL", env.ctrl[ch], check=False)
    await wait_state(env, ch, State.PAUSED)
    await env.check()
    await env.soft_reset_request(ch)
    await env.soft_reset_wait(ch)
    assert await env.ch_read(ch, "HEAD") == 0
    await rearm_and_check(env, ch)


@cocotb.test()
async def soft_reset_request_meets_stream_reset(dut):
    """A CTRL soft-reset write accepted half a cycle before s_rstn falls: the control
    domain takes it as a request (it sees s_rstn two to three cycles late), the core is
    already DRAINING for the stream reset when the request arrives; one drain ends both."""
    env = FdmEnv(dut, test_seed(9503))
    await env.start()
    ch = 0
    await env.setup_channel(ch, ring_log2=3)
    await env.post_buffers(ch, [128])
    await env.send(ch, env.rng.randbytes(96))
    await env.wait_settled()
    await env.check()
    rst = getattr(dut, f"s{ch}_rstn")
    value = (env.ctrl[ch] & ~CTRL_ENABLE) | CTRL_SOFT_RESET

    def fall(_):
        rst.value = 0

    master = WbPipeMaster(dut, env.bus.lock)
    results = await master.run([WbOp(ch_reg(ch, "CTRL"), value)], on_accept=fall)
    assert results[0].ack, "CTRL soft-reset write not ACKed"
    env.model.soft_reset_request(ch)
    env.ctrl[ch] &= ~CTRL_ENABLE
    env.model.stream_reset(ch)
    await Timer(400, unit="ns")   # long enough for the request to reach the core
    rst.value = 1
    env.tail[ch] = 0
    await env.soft_reset_wait(ch)
    assert (await status(env, ch))[0] == State.DISABLED
    await rearm_and_check(env, ch)


@cocotb.test()
async def idle_close_while_tready_low(dut):
    """Stall policy and no descriptor: a two-beat packet without TLAST fills the skid (the
    first beat held, TREADY low), then its source goes idle past IDLE_GAP, so the close is
    taken while TREADY is low. First it must close the packet alone once a descriptor is
    posted (NO_TLAST); then the next packet starts while the close still waits, and the
    close travels with that packet's first beat."""
    idle_gap = 8
    env = FdmEnv(dut, test_seed(9504), bad_channels=(0,))
    await env.start()
    ch, src, rng = 0, env.sources[0], env.rng
    # First a clean packet under the largest IDLE_GAP, so every gap counter bit moves.
    await env.setup_channel(ch, ring_log2=3, stall=True, idle_gap=0xFFFF)
    env.post(ch, env.alloc(64), 64)
    await env.write_tail(ch)
    await Timer(1000, unit="ns")
    await src.send(src.good(rng.randbytes(64)))
    await wait_head(env, ch)
    await env.ch_write(ch, "IDLE_GAP", idle_gap)
    await Timer(1000, unit="ns")
    src.send_nowait(src.no_tlast(rng.randbytes(8), idle_gap + 40))
    await Timer(1500, unit="ns")
    assert await env.ch_read(ch, "HEAD") == 1, "packet completed with no descriptor posted"
    env.post(ch, env.alloc(16), 16)
    await env.write_tail(ch)
    await src.wait()
    await wait_head(env, ch)   # closed by the idle gap alone, not by a next packet
    assert [r["flags"] for r in env.model.records(ch)] == [0, fdm_cfg.Flag.NO_TLAST]

    src.send_nowait(src.no_tlast(rng.randbytes(8), idle_gap + 20))
    src.send_nowait(src.good(rng.randbytes(40)))
    await Timer(1500, unit="ns")
    for n in (16, 48):
        env.post(ch, env.alloc(n), n)
    await env.write_tail(ch)
    await src.wait()
    await wait_head(env, ch)
    flags = [r["flags"] for r in env.model.records(ch)]
    assert flags == [0] + [fdm_cfg.Flag.NO_TLAST] * 2 + [0], f"model saw flags {flags}"
    await env.check()
    await env.check_counters(ch, "end")


@cocotb.test()
async def last_beat_leaves_partial_row(dut):
    """Packets whose first beat keeps 1 to 3 bytes (contiguous from byte 0, no error) at
    every 4-byte offset, so the last full beat runs over a row boundary and leaves a
    partial row behind it."""
    env = FdmEnv(dut, test_seed(9505), bad_channels=(0,))
    await env.start()
    ch, src, rng = 0, env.sources[0], env.rng
    cfg = env.cfg
    plans = []
    for offset in range(0, cfg.beat_bytes, 4):
        for first in (1, 2, 3):
            for beats in (1, 2, 3):
                plans.append((offset, first, beats))
    await env.setup_channel(ch, ring_log2=6)
    for offset, first, beats in plans:
        n = (first + 4 * beats + 3) & ~3   # descriptor lengths are whole words
        env.post(ch, env.alloc(n, offset), n)
    await env.write_tail(ch)
    await Timer(FETCH_NS, unit="ns")
    for offset, first, beats in plans:
        packet = [Beat(rng.getrandbits(32), (1 << first) - 1, False)]
        packet += clean_beats(rng.randbytes(4 * beats))
        await src.send(packet)
    await wait_head(env, ch)
    assert all(r["flags"] == 0 for r in env.model.records(ch))
    await env.check()


@cocotb.test()
async def status_fifo_full(dut):
    """AWREADY held low while eight one-beat packets arrive: the packet-status FIFO fills,
    and the packet after it waits for a descriptor slot (a last beat never meets the full
    FIFO, see c_status_full in dv/cov_exclude.txt); then AW is let go."""
    env = FdmEnv(dut, test_seed(9506))
    await env.start()
    ch = 0
    await env.setup_channel(ch, ring_log2=4)
    await env.post_buffers(ch, [16] * 10)
    await Timer(FETCH_NS, unit="ns")
    env.mem.set_backpressure(aw=1.0)
    for _ in range(8):
        await env.send(ch, env.rng.randbytes(4))
    await Timer(2000, unit="ns")
    env.mem.set_backpressure(aw=0.0)
    await env.check()


async def wait_count(what, log, n, timeout_ns=20_000):
    await wait_for(what, lambda: len(log) >= n, timeout_ns)


@cocotb.test()
async def records_held_by_aw_then_control_reset(dut):
    """B latency fixed, so Bs return in AW order. The first channel sends several packets,
    the others one each; once every data AW is in, AWREADY is held low while the Bs
    return, so every channel's record waits behind AW. wb_rstn then drains all channels
    with their records outstanding; with AW let go, the channels are set up again and
    run. (A record due on every channel in one cycle, c_all_rec_due, cannot happen as
    built: see dv/cov_exclude.txt.)"""
    env = FdmEnv(dut, test_seed(9507), mem_args={"b_latency": (600, 600)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    first_count = min(4, cfg.wr_slots - cfg.cpl_reserve - (cfg.num_ch - 1))
    counts = [first_count] + [1] * (cfg.num_ch - 1)
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=3)
        await env.post_buffers(ch, [64] * counts[ch])
    await Timer(FETCH_NS, unit="ns")
    for _ in range(counts[0]):
        await env.send(0, rng.randbytes(48))
    await wait_count("channel 0's data AWs", env.mem.aw_log, counts[0])
    for ch in range(1, cfg.num_ch):
        await env.send(ch, rng.randbytes(48))
    await wait_count("every data AW", env.mem.aw_log, sum(counts))
    env.mem.set_backpressure(aw=1.0)
    await wait_count("every data B", env.mem.b_log, sum(counts))
    await Timer(200, unit="ns")
    assert len(env.mem.aw_log) <= sum(counts) + 1, "records went out with AWREADY low"
    async with env.bus.lock:   # no Wishbone cycle across the control reset
        await env.pulse_wb_rstn()
    env.mem.set_backpressure(aw=0.0)
    await Timer(20_000, unit="ns")
    for ch in range(cfg.num_ch):
        assert (await status(env, ch))[0] == State.DISABLED
    for ch in range(cfg.num_ch):
        env.buffers[ch] = []
        await env.setup_channel(ch, ring_log2=3)
        await env.post_buffers(ch, [128])
    for ch in range(cfg.num_ch):
        await env.send(ch, rng.randbytes(100))
    await env.check()
