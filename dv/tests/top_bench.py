"""Throughput and record-latency targets of the specification as checks; each test prints
one BENCH line."""
import cocotb

from fdm_bench import full_rate_run, losses, offered_w_load, percentile, send_all
from fdm_env import FdmEnv, test_seed

PACKET_BYTES = 1500
PACKETS = 50
LATENCY_MIN = 1        # a record may not start before its packet's last data B
LATENCY_TARGET = 64
UNALIGNED_BUFFER = 2048
AW_BACKLOG = 8         # accepted AWs waiting for their last W at which the memory stops AW


@cocotb.test()
async def throughput(dut):
    """Every channel streams 1,500-byte packets, a beat every stream cycle, drop policy,
    100-cycle write-response latency. A sensor does not wait: any stream cycle with TVALID
    high and TREADY low fails, as do drops, truncation, unmatched records, record
    latency outside 1..64 and any difference from the model."""
    env = await full_rate_run(dut, 7707, PACKET_BYTES, PACKETS)
    cfg = env.cfg
    stalls, dropped, truncated = await losses(env, PACKETS)
    w_util, gaps, span, bursts = env.log.w_figures()
    lat, lat_errors = env.log.record_errors(env, LATENCY_MIN, LATENCY_TARGET)
    lat.sort()
    cocotb.log.info(
        "BENCH throughput cfg=%s packets=%d stall_cycles=%d dropped=%d truncated=%d "
        "w_util=%.3f offered=%.3f w_cycles=%d bursts=%d idle_between_bursts_mean=%.2f "
        "idle_between_bursts_max=%d records=%d rec_latency_min=%s median=%s max=%s "
        "rec_latency_target=%d..%d",
        cfg.name, cfg.num_ch * PACKETS, sum(stalls.values()), dropped, truncated, w_util,
        offered_w_load(cfg, PACKET_BYTES), span, bursts, sum(gaps) / len(gaps) if gaps else 0.0,
        max(gaps) if gaps else 0, len(lat), lat[0] if lat else "n/a",
        percentile(lat, 0.5) if lat else "n/a",
        lat[-1] if lat else "n/a", LATENCY_MIN, LATENCY_TARGET)
    await check_full_load(env, stalls, dropped, truncated, lat_errors)


async def check_full_load(env, stalls, dropped, truncated, lat_errors):
    for line in lat_errors[:20]:
        cocotb.log.error("%s", line)
    stalled = {ch: n for ch, n in stalls.items() if n}
    assert not stalled, "stream cycles with TVALID high and TREADY low (lost by a sensor), " \
        f"per channel: {stalled}, first at " \
        f"{min(env.monitors[ch].first_stall for ch in stalled)} ns"
    assert dropped == 0 and truncated == 0, f"{dropped} dropped, {truncated} truncated, target 0"
    assert not lat_errors, f"{len(lat_errors)} record problems, first: {lat_errors[0]}"
    await env.check()


@cocotb.test()
async def throughput_unaligned(dut):
    """The throughput load with every buffer 2,048 bytes at a random 4-byte-aligned
    address and a memory that takes an AW only while fewer than 8 accepted AWs wait for
    their last W beat, MAX_BURST at reset: the same checks as throughput."""
    env = await full_rate_run(dut, 7710, PACKET_BYTES, PACKETS, buffer_bytes=UNALIGNED_BUFFER,
                              aw_backlog=AW_BACKLOG)
    cfg = env.cfg
    stalls, dropped, truncated = await losses(env, PACKETS)
    lat, lat_errors = env.log.record_errors(env, LATENCY_MIN, LATENCY_TARGET)
    lat.sort()
    worst = sorted(env.log.record_match(env)[0], key=lambda m: -m[2])[:8]
    cocotb.log.info(
        "BENCH throughput_unaligned cfg=%s packets=%d buffer_bytes=%d aw_backlog=%d "
        "stall_cycles=%d dropped=%d truncated=%d records=%d rec_latency_min=%s median=%s "
        "max=%s over_target=%d worst=%s aw_backlog_max=%d rec_latency_target=%d..%d",
        cfg.name, cfg.num_ch * PACKETS, UNALIGNED_BUFFER, AW_BACKLOG, sum(stalls.values()),
        dropped, truncated, len(lat), lat[0] if lat else "n/a",
        percentile(lat, 0.5) if lat else "n/a", lat[-1] if lat else "n/a",
        sum(1 for v in lat if v > LATENCY_TARGET),
        ",".join(f"ch{ch}#{index}:{v}" for ch, index, v in worst), env.mem.max_aw_backlog,
        LATENCY_MIN, LATENCY_TARGET)
    assert env.mem.max_aw_backlog <= AW_BACKLOG, \
        f"memory took an AW with {env.mem.max_aw_backlog - 1} waiting for W, limit {AW_BACKLOG}"
    await check_full_load(env, stalls, dropped, truncated, lat_errors)


async def latency_run(dut, seed, mem_args, label):
    env = FdmEnv(dut, test_seed(seed), mem_args=mem_args, bus_log=True)
    await env.start()
    cfg, rng = env.cfg, env.rng
    count = 16 if cfg.num_ch > 2 else 40
    tasks = []
    for ch in range(cfg.num_ch):
        lengths = [rng.randint(16, PACKET_BYTES) for _ in range(count)]
        await env.setup_channel(ch, ring_log2=6)
        await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
        tasks.append(cocotb.start_soon(send_all(env, ch, [rng.randbytes(n) for n in lengths])))
    for task in tasks:
        await task
    await env.check()
    lat, errors = env.log.record_errors(env, LATENCY_MIN, LATENCY_TARGET)
    lat.sort()
    assert lat, "no completion record seen on the bus"
    hist = {}
    for value in lat:
        bucket = value // 8 * 8
        hist[bucket] = hist.get(bucket, 0) + 1
    cocotb.log.info(
        "BENCH latency cfg=%s awready=%s records=%d min=%d max=%d median=%d p99=%d "
        "target=%d..%d hist=%s", cfg.name, label, len(lat), lat[0], lat[-1], percentile(lat, 0.5),
        percentile(lat, 0.99), LATENCY_MIN, LATENCY_TARGET,
        ",".join(f"{k}-{k + 7}:{v}" for k, v in sorted(hist.items())))
    for line in errors[:20]:
        cocotb.log.error("%s", line)
    assert not errors, f"{len(errors)} record problems, first: {errors[0]}"


@cocotb.test()
async def latency(dut):
    await latency_run(dut, 7708, {"b_latency": (20, 100)}, "always")


@cocotb.test()
async def latency_awready_backpressure(dut):
    await latency_run(dut, 7709, {"b_latency": (20, 100), "aw_stall": 0.5}, "random50")
