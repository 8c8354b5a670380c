"""Record latency at the throughput load when every channel's packets end together just after
a bunch of data bursts: buffers placed so that each packet's records fall due behind them."""
import cocotb
from cocotb.triggers import Timer

from fdm_bench import FETCH_NS, send_all
from fdm_env import S_CLK_NS, FdmEnv, test_seed

PACKET_BYTES = 1500
PACKETS = 4            # per channel and point; the last packet has no next one to wait behind
BUFFER_BYTES = 2048
B_LATENCY = 100
AW_BACKLOG = 8         # accepted AWs waiting for their last W at which the memory stops AW
LATENCY_MIN = 1
LATENCY_TARGET = 64
PAGE_BYTES = 4096
# Packet bytes past the buffer's 4 KiB boundary, one point each. On robot-main at 256-byte
# MAX_BURST, 16 gives bursts 16 x 5, 13 (to the boundary) and 1 beat; 64 and 96 give 10 + 4
# and 8 + 6. The last two bursts are granted together, so the last Bs of all eight
# packets come within a few cycles, just after the next packets' first 16-beat bursts.
BYTES_PAST_PAGE = (16, 64, 96)


def page_offset(past):
    """Buffer start inside its page (4 bytes past a beat boundary for these points)."""
    return PAGE_BYTES - PACKET_BYTES + past


@cocotb.test()
async def records_behind_burst_bunch(dut):
    """All channels stream 1,500-byte packets a beat per stream cycle from the same instant,
    100-cycle B latency, MAX_BURST at reset, 2,048-byte buffers at 4-byte offsets, a memory
    that takes an AW only while fewer than 8 wait for their last W beat. Each point puts
    the buffers' 4 KiB boundary a few bytes before the packets' end. Every record's
    AWVALID 1..64 cycles after its packet's last data B, no stall cycle or drop, model
    match."""
    env = FdmEnv(dut, test_seed(7711), s_clk={ch: S_CLK_NS for ch in range(8)},
                 mem_args={"b_latency": (B_LATENCY, B_LATENCY), "aw_backlog": AW_BACKLOG},
                 bus_log=True, max_cycles=20_000_000)
    await env.start()
    cfg, rng = env.cfg, env.rng
    total = PACKETS * len(BYTES_PAST_PAGE)
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=max(2, (total - 1).bit_length()), stall=False)
    for past in BYTES_PAST_PAGE:
        offset = page_offset(past)
        for ch in range(cfg.num_ch):
            await env.post_buffers(ch, [BUFFER_BYTES] * PACKETS, (offset,), align=PAGE_BYTES)
        await Timer(FETCH_NS, unit="ns")
        tasks = [cocotb.start_soon(send_all(env, ch, [rng.randbytes(PACKET_BYTES)
                                                      for _ in range(PACKETS)]))
                 for ch in range(cfg.num_ch)]
        for task in tasks:
            await task
        await env.streams_idle()
        await Timer(2000, unit="ns")
        while env.mem.in_flight:
            await Timer(500, unit="ns")

    stalls = {ch: env.monitors[ch].stall_cycles for ch in range(cfg.num_ch)}
    dropped = 0
    for ch in range(cfg.num_ch):
        dropped += await env.ch_read(ch, "CNT_DROP_NODESC")
        dropped += total - await env.ch_read(ch, "HEAD")
    matched, _ = env.log.record_match(env)
    lat, lat_errors = env.log.record_errors(env, LATENCY_MIN, LATENCY_TARGET)
    per_point = []
    for k, past in enumerate(BYTES_PAST_PAGE):
        mine = [m for m in matched if k * PACKETS <= m[1] < (k + 1) * PACKETS]
        worst = max(mine, key=lambda m: m[2]) if mine else None
        per_point.append(f"past{past}@0x{page_offset(past):x}:" +
                         (f"{worst[2]}(ch{worst[0]}#{worst[1]})" if worst else "n/a"))
    cocotb.log.info(
        "BENCH records_behind_burst_bunch cfg=%s packet_bytes=%d packets=%d buffer_bytes=%d "
        "aw_backlog=%d b_latency=%d stall_cycles=%d dropped=%d records=%d max=%s "
        "over_target=%d aw_backlog_max=%d max_by_point=%s rec_latency_target=%d..%d",
        cfg.name, PACKET_BYTES, cfg.num_ch * total, BUFFER_BYTES, AW_BACKLOG, B_LATENCY,
        sum(stalls.values()), dropped, len(lat), max(lat) if lat else "n/a",
        sum(1 for v in lat if v > LATENCY_TARGET), env.mem.max_aw_backlog, " ".join(per_point),
        LATENCY_MIN, LATENCY_TARGET)
    for line in lat_errors[:20]:
        cocotb.log.error("%s", line)
    assert env.mem.max_aw_backlog <= AW_BACKLOG, \
        f"memory took an AW with {env.mem.max_aw_backlog - 1} waiting for W, limit {AW_BACKLOG}"
    stalled = {ch: n for ch, n in stalls.items() if n}
    assert not stalled, f"stream cycles with TVALID high and TREADY low, per channel: {stalled}"
    assert dropped == 0, f"{dropped} packets dropped, target 0"
    await env.check()   # memory, registers and records against the model first
    assert not lat_errors, f"{len(lat_errors)} record problems, first: {lat_errors[0]}"
