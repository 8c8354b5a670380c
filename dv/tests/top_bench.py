"""Throughput and record-latency benchmarks against the specification's targets; each prints
one BENCH line."""
import cocotb
from cocotb.triggers import Timer

from fdm_env import FdmEnv, test_seed

PACKET_BYTES = 1500
PACKETS = 50
LATENCY_TARGET = 64


async def send_all(env, ch, packets):
    for data in packets:
        await env.send(ch, data)


@cocotb.test()
async def throughput(dut):
    """Every channel streams 1,500-byte packets, a beat every stream cycle, drop policy,
    100-cycle write-response latency: no packet may be dropped, and every record meets the
    latency target under this load too."""
    env = FdmEnv(dut, test_seed(7707), mem_args={"b_latency": (100, 100)}, bus_log=True,
                 max_cycles=600_000)
    await env.start()
    cfg, rng = env.cfg, env.rng
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=6, stall=False)
        await env.post_buffers(ch, [PACKET_BYTES] * PACKETS)
    await Timer(3000, unit="ns")   # first descriptors fetched before the streams start
    tasks = [cocotb.start_soon(send_all(env, ch, [rng.randbytes(PACKET_BYTES)
                                                   for _ in range(PACKETS)]))
             for ch in range(cfg.num_ch)]
    for task in tasks:
        await task
    await env.streams_idle()
    await Timer(20_000, unit="ns")
    dropped = 0
    for ch in range(cfg.num_ch):
        dropped += await env.ch_read(ch, "CNT_DROP_NODESC")
        dropped += PACKETS - await env.ch_read(ch, "HEAD")
    w_util, gaps, span, bursts = env.log.w_figures()
    lat = env.log.record_latencies(env)
    cocotb.log.info(
        "BENCH throughput cfg=%s dropped=%d packets=%d w_util=%.3f w_cycles=%d bursts=%d "
        "idle_between_bursts_mean=%.2f idle_between_bursts_max=%d rec_latency_max=%s "
        "rec_latency_target=%d",
        cfg.name, dropped, cfg.num_ch * PACKETS, w_util, span, bursts,
        sum(gaps) / len(gaps) if gaps else 0.0, max(gaps) if gaps else 0,
        max(lat) if lat else "n/a", LATENCY_TARGET)
    assert dropped == 0, f"{dropped} packets dropped, target 0"
    assert lat, "no completion record seen on the bus"
    assert max(lat) <= LATENCY_TARGET, \
        f"record AW {max(lat)} cycles after the last data B, target {LATENCY_TARGET}"
    await env.check()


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
    lat = sorted(env.log.record_latencies(env))
    assert lat, "no completion record seen on the bus"
    hist = {}
    for value in lat:
        bucket = value // 8 * 8
        hist[bucket] = hist.get(bucket, 0) + 1
    cocotb.log.info(
        "BENCH latency cfg=%s awready=%s records=%d max=%d median=%d p99=%d target=%d hist=%s",
        cfg.name, label, len(lat), lat[-1], lat[len(lat) // 2], lat[(len(lat) * 99) // 100],
        LATENCY_TARGET, ",".join(f"{k}-{k + 7}:{v}" for k, v in sorted(hist.items())))
    assert lat[-1] <= LATENCY_TARGET, \
        f"record AW {lat[-1]} cycles after the last data B, target {LATENCY_TARGET}"


@cocotb.test()
async def latency(dut):
    await latency_run(dut, 7708, {"b_latency": (20, 100)}, "always")


@cocotb.test()
async def latency_awready_backpressure(dut):
    await latency_run(dut, 7709, {"b_latency": (20, 100), "aw_stall": 0.5}, "random50")
