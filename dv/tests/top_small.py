"""Zero- and one-byte packets at every start offset: a zero-byte packet is a runt, writes
nothing, keeps its descriptor and counts DROP_RUNT (design review R8)."""
import cocotb

from fdm_env import FdmEnv, test_seed


@cocotb.test()
async def zero_and_one_byte(dut):
    env = FdmEnv(dut, test_seed(3303))
    await env.start()
    cfg, rng = env.cfg, env.rng
    await env.setup_channel(0, ring_log2=6, runt_min=0)   # saturates to 1
    sequence = []
    for offset in range(0, cfg.beat_bytes, 4):
        # buffers: one-byte packet, four bytes then an empty final beat, a longer packet
        for length in (16, 16, 64):
            env.post(0, env.alloc(length, offset), length)
        sequence += [b"", rng.randbytes(1), b"", b"", "empty_last", b"", rng.randbytes(37)]
    await env.write_tail(0)
    for item in sequence:
        if item == "empty_last":
            await env.send(0, rng.randbytes(4) + bytes(4), tkeep=[1, 1, 1, 1, 0, 0, 0, 0])
        else:
            await env.send(0, item)
    await env.check()


@cocotb.test()
async def zero_byte_on_every_channel(dut):
    """Runts on all channels while one-byte packets complete; no channel wedges."""
    env = FdmEnv(dut, test_seed(3304))
    await env.start()
    cfg, rng = env.cfg, env.rng
    offsets = list(range(0, cfg.beat_bytes, 4))
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=4)
        for k in range(len(offsets)):
            env.post(ch, env.alloc(8, offsets[(ch + k) % len(offsets)]), 8)
        await env.write_tail(ch)
    tasks = [cocotb.start_soon(runts_then_bytes(env, ch, len(offsets))) for ch in range(cfg.num_ch)]
    for task in tasks:
        await task
    await env.check()


async def runts_then_bytes(env, ch, count):
    for _ in range(count):
        await env.send(ch, b"")
        await env.send(ch, env.rng.randbytes(1))
