"""One channel, many packets of random length and start offset, some longer than their buffer."""
import cocotb

from fdm_env import FdmEnv, test_seed


@cocotb.test()
async def one_channel_random(dut):
    env = FdmEnv(dut, test_seed(1101))
    await env.start()
    cfg, rng = env.cfg, env.rng
    offsets = range(0, cfg.beat_bytes, 4)
    count = 48
    lengths = []
    for _ in range(count):
        kind = rng.random()
        if kind < 0.3:
            lengths.append(rng.randint(1, 3 * cfg.beat_bytes))
        elif kind < 0.8:
            lengths.append(rng.randint(1, 700))
        else:
            lengths.append(rng.randint(700, 2 * cfg.fifo_bytes + 100))
    buf_lengths = []
    for length in lengths:
        if rng.random() < 0.1:
            buf_lengths.append(max(4, (length // 2) & ~3))   # truncated: TRUNC set
        else:
            buf_lengths.append(((length + 3) & ~3) + 4 * rng.randint(0, 4))
    await env.setup_channel(0, ring_log2=6)
    await env.post_buffers(0, buf_lengths, offsets)
    for length in lengths:
        await env.send(0, rng.randbytes(length))
    await env.check()
