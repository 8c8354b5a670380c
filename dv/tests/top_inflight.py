"""robot-min with a 300-cycle write-response latency: writes in flight on the bus never
exceed the four write slots (design review R2)."""
import cocotb

from fdm_env import FdmEnv, test_seed

FDM_CONFIGS = ("min",)


@cocotb.test()
async def long_b_latency(dut):
    env = FdmEnv(dut, test_seed(6606), mem_args={"b_latency": (300, 300)}, bus_log=True)
    await env.start()
    cfg, rng = env.cfg, env.rng
    assert cfg.name == "min", "robot-min only"
    tasks = []
    for ch in range(cfg.num_ch):
        # one-beat bursts give the arbiter many grants per packet
        await env.setup_channel(ch, ring_log2=5, max_burst=cfg.beat_bytes)
        lengths = [rng.randint(1, 200) for _ in range(16)]
        await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
        tasks.append(cocotb.start_soon(send_all(env, ch, lengths)))
    for task in tasks:
        await task
    await env.check()
    on_bus = env.log.max_in_flight()
    cocotb.log.info("writes in flight: bus maximum %d, memory model maximum %s, slots %d",
                    on_bus, getattr(env.mem, "max_in_flight", "n/a"), cfg.wr_slots)
    assert on_bus <= cfg.wr_slots, f"{on_bus} writes in flight, {cfg.wr_slots} slots"
    mem_max = getattr(env.mem, "max_in_flight", None)
    if mem_max is not None:
        assert mem_max <= cfg.wr_slots, f"memory model saw {mem_max} writes in flight"
    assert on_bus >= cfg.wr_slots - 1, f"stimulus reached only {on_bus} writes in flight"


async def send_all(env, ch, lengths):
    for length in lengths:
        await env.send(ch, env.rng.randbytes(length))
