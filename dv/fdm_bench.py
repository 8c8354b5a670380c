"""Full-rate stream runs for the throughput target and the limit sweeps: every channel
streams fixed-length packets a beat per stream cycle, and a stall cycle counts as loss."""
import math

import cocotb
from cocotb.triggers import Timer

from fdm_env import ACLK_NS, S_CLK_NS, FdmEnv, test_seed

FETCH_NS = 3000   # first descriptors fetched before the streams start
REC_BYTES = 16


def offered_w_load(cfg, length, s_clk_ns=S_CLK_NS):
    """W beats the packets of all channels need per aclk cycle, records included, with
    buffers beat-aligned: what the W channel carries when nothing is lost."""
    beats = math.ceil(length / cfg.beat_bytes) + REC_BYTES // cfg.beat_bytes
    packet_cycles = math.ceil(length / 4) * s_clk_ns / ACLK_NS
    return cfg.num_ch * beats / packet_cycles


def percentile(sorted_values, fraction):
    return sorted_values[min(len(sorted_values) - 1, int(len(sorted_values) * fraction))]


async def send_all(env, ch, packets):
    for data in packets:
        await env.send(ch, data)


async def full_rate_run(dut, seed, length, packets, b_latency=100, max_burst=None,
                        stall=False, s_clk_ns=S_CLK_NS, buffer_bytes=None, aw_backlog=None):
    """Post `packets` buffers per channel, wait for the prefetch, then stream the packets
    back to back. Buffers are beat-aligned and as long as the packets, or with buffer_bytes
    that long at random 4-byte-aligned addresses. aw_backlog: the memory's AW limit
    (FdmMemory.set_aw_backlog). Returns the env after the streams went idle."""
    env = FdmEnv(dut, test_seed(seed), s_clk={ch: s_clk_ns for ch in range(8)},
                 mem_args={"b_latency": (b_latency, b_latency), "aw_backlog": aw_backlog},
                 bus_log=True, max_cycles=20_000_000)
    await env.start()
    cfg, rng = env.cfg, env.rng
    ring_log2 = max(2, (packets - 1).bit_length())
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=ring_log2, stall=stall, max_burst=max_burst)
        if buffer_bytes is None:
            await env.post_buffers(ch, [(length + 3) & ~3] * packets)
        else:   # any offset within a 4 KiB page, so bursts split anywhere
            await env.post_buffers(ch, [buffer_bytes] * packets, range(0, 4096, 4), align=4)
    await Timer(FETCH_NS, unit="ns")
    tasks = [cocotb.start_soon(send_all(env, ch, [rng.randbytes(length) for _ in range(packets)]))
             for ch in range(cfg.num_ch)]
    for task in tasks:
        await task
    await env.streams_idle()
    return env


async def losses(env, packets):
    """Stall cycles per channel, and packets dropped (DROP_NODESC, or no record) or
    truncated, over all channels."""
    stalls = {ch: env.monitors[ch].stall_cycles for ch in range(env.cfg.num_ch)}
    await Timer(20_000, unit="ns")   # FIFOs drained; not wait_settled, which assumes no loss
    waited = 0
    while env.mem.in_flight:
        assert waited < 200_000, f"{env.mem.in_flight} writes still in flight"
        await Timer(1000, unit="ns")
        waited += 1000
    dropped = truncated = 0
    for ch in range(env.cfg.num_ch):
        dropped += await env.ch_read(ch, "CNT_DROP_NODESC")
        dropped += packets - await env.ch_read(ch, "HEAD")
        truncated += await env.ch_read(ch, "CNT_TRUNC")
    return stalls, dropped, truncated


def w_steady(env, trim=0.1):
    """Fraction of aclk cycles with a W handshake, over the W span less `trim` at each
    end (start-up and the tail where channels have finished)."""
    cycles = [c for c, _ in env.log.w_hs]
    if len(cycles) < 2:
        return 0.0
    span = cycles[-1] - cycles[0]
    lo, hi = cycles[0] + trim * span, cycles[-1] - trim * span
    return sum(1 for c in cycles if lo <= c < hi) / (hi - lo)
