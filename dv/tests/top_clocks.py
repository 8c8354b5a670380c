"""Stream clocks slower and faster than aclk, and randomized periods (design review R1)."""
import cocotb

from fdm_env import FdmEnv, cfg_from_env, test_seed

# ns per channel; a pair is a per-half-period random range. aclk is 2 ns.
PERIODS_MAIN = {0: 1.3, 1: 1.7, 2: 2.3, 3: 5.0, 4: 9.7, 5: 13.0, 6: (1.2, 6.0), 7: (3.0, 11.0)}
PERIODS_MIN_FIXED = {0: 1.3, 1: 11.0}
PERIODS_MIN_RANDOM = {0: (1.1, 4.0), 1: (2.5, 12.0)}


async def run_traffic(env, count):
    cfg, rng = env.cfg, env.rng
    offsets = range(0, cfg.beat_bytes, 4)
    plans = {}
    for ch in range(cfg.num_ch):
        plans[ch] = [rng.choice([rng.randint(1, 40), rng.randint(40, 1200)]) for _ in range(count)]
        await env.setup_channel(ch, ring_log2=5, runt_min=rng.choice([1, 16, 200]))
        await env.post_buffers(ch, [(n + 3) & ~3 for n in plans[ch]], offsets)
    tasks = [cocotb.start_soon(send_all(env, ch, plans[ch])) for ch in plans]
    for task in tasks:
        await task
    await env.check()


async def send_all(env, ch, lengths):
    for length in lengths:
        await env.send(ch, env.rng.randbytes(length))


@cocotb.test()
async def fixed_fast_and_slow(dut):
    fixed = PERIODS_MIN_FIXED if cfg_from_env().name == "min" else {
        ch: p for ch, p in PERIODS_MAIN.items() if not isinstance(p, tuple)}
    env = FdmEnv(dut, test_seed(5505), s_clk=fixed)
    await env.start()
    await run_traffic(env, 12 if env.cfg.num_ch > 2 else 24)


@cocotb.test()
async def randomized_periods(dut):
    periods = PERIODS_MIN_RANDOM if cfg_from_env().name == "min" else PERIODS_MAIN
    env = FdmEnv(dut, test_seed(5506), s_clk=periods)
    await env.start()
    await run_traffic(env, 10 if env.cfg.num_ch > 2 else 24)
