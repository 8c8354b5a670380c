"""All channels at once: random lengths and offsets, TVALID gaps, memory back-pressure and
random response latency."""
import cocotb

from fdm_env import FdmEnv, test_seed

MEM_STRESS = {"b_latency": (2, 60), "r_latency": (2, 40), "aw_stall": 0.4,
              "w_stall": 0.3, "ar_stall": 0.4}


@cocotb.test()
async def all_channels_random(dut):
    env = FdmEnv(dut, test_seed(2202), mem_args=MEM_STRESS)
    await env.start()
    cfg, rng = env.cfg, env.rng
    offsets = range(0, cfg.beat_bytes, 4)
    count = 12 if cfg.num_ch > 2 else 30
    plans = {}
    for ch in range(cfg.num_ch):
        lengths = [rng.choice([rng.randint(1, 64), rng.randint(1, 1600)]) for _ in range(count)]
        plans[ch] = lengths
        env.set_gaps(ch, rng.choice([0.0, 0.2, 0.5]))
        await env.setup_channel(ch, ring_log2=5, weight=rng.randint(1, 4),
                                max_burst=rng.choice([cfg.beat_bytes * 4, 256, cfg.max_burst_limit]))
        await env.post_buffers(ch, [((n + 3) & ~3) for n in lengths], offsets)
    senders = []
    for ch, lengths in plans.items():
        senders.append(cocotb.start_soon(send_all(env, ch, lengths)))
    for task in senders:
        await task
    await env.check()


async def send_all(env, ch, lengths):
    for length in lengths:
        await env.send(ch, env.rng.randbytes(length))
