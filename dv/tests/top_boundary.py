"""Unaligned packets starting 4 bytes below a 4 KiB boundary, guard bytes around every buffer
checked byte by byte (design review R10)."""
import cocotb

from fdm_env import GUARD_BYTES, FdmEnv, test_seed

LENGTHS = (1, 3, 4, 5, 8, 12, 16, 17, 20, 36, 100, 256, 300, 1500)


@cocotb.test()
async def four_bytes_below_4k(dut):
    env = FdmEnv(dut, test_seed(4404))
    await env.start()
    cfg, rng = env.cfg, env.rng
    for ch, max_burst in ((0, None), (cfg.num_ch - 1, cfg.beat_bytes)):
        await env.setup_channel(ch, ring_log2=5, max_burst=max_burst)
        packets = []
        for length in LENGTHS:
            # next 4 KiB boundary with room for the guard band below the buffer
            boundary = (env._next_buf + GUARD_BYTES + 4 + 0xFFF) & ~0xFFF
            buf_len = (length + 3) & ~3
            env.post(ch, env.alloc(buf_len, at=boundary - 4), buf_len)
            packets.append(rng.randbytes(length))
        await env.write_tail(ch)
        for data in packets:
            await env.send(ch, data)
    await env.check()


@cocotb.test()
async def buffer_ends_at_4k(dut):
    """Buffers that end exactly on, or 4 bytes past, a 4 KiB boundary."""
    env = FdmEnv(dut, test_seed(4405))
    await env.start()
    cfg, rng = env.cfg, env.rng
    await env.setup_channel(0, ring_log2=5)
    packets = []
    for length in (4, 20, 64, 252, 1000):
        for past in (0, 4):
            boundary = (env._next_buf + GUARD_BYTES + length + 0xFFF) & ~0xFFF
            env.post(0, env.alloc(length, at=boundary - length + past), length)
            packets.append(rng.randbytes(length))
    await env.write_tail(0)
    for data in packets:
        await env.send(0, data)
    await env.check()
