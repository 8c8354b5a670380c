"""Rings and buffers just below the top of the address space, then back at low addresses,
with descriptor lengths near 2^32 and the largest ring: every address, length and ring
index bit moves both ways, and the image and records match the model."""
import cocotb
from cocotb.triggers import Timer

from fdm_cfg import Cause, State
from fdm_env import FdmEnv, status, test_seed
from top_ingress import FETCH_NS

HIGH_BASE_BELOW_TOP = 0x0080_0000   # 8 MiB below the top: clear of the low region in the RAM


async def run_phase(env, huge_buffer):
    """Every channel: four packets; the second one's buffer reaches almost to the end of
    the address space, the others are ordinary."""
    cfg, rng = env.cfg, env.rng
    top = 1 << cfg.addr_bits
    lengths = {}
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=15 if ch == cfg.num_ch - 1 else 3 + ch % 4)
        lengths[ch] = [rng.randint(1, 300) for _ in range(4)]
        for k, n in enumerate(lengths[ch]):
            addr = env.alloc((n + 3) & ~3, rng.choice(range(0, cfg.beat_bytes, 4)))
            env.post(ch, addr, huge_buffer(top, addr) if k == 1 else (n + 3) & ~3)
        await env.write_tail(ch)
    await Timer(FETCH_NS, unit="ns")
    tasks = []
    for ch in range(cfg.num_ch):
        async def stream(ch=ch):
            for n in lengths[ch]:
                await env.send(ch, rng.randbytes(n))
        tasks.append(cocotb.start_soon(stream()))
    for task in tasks:
        await task
    await env.check()


@cocotb.test()
async def top_of_address_space_and_back(dut):
    """High phase: rings and buffers within 8 MiB of the top, the second buffer of each
    channel running to about 16 bytes below the top, and a last descriptor with all its
    address and length bits set, which halts it (DESC_RANGE). Then each channel is soft
    reset and set up again at low addresses, with a buffer of length 2^32 - 4 or what
    fits."""
    env = FdmEnv(dut, test_seed(9601))
    await env.start()
    cfg = env.cfg
    top = 1 << cfg.addr_bits
    env.set_addr_base(top - HIGH_BASE_BELOW_TOP)
    await run_phase(env, lambda top, addr: (top - 16 - addr) & ~0x3)
    # A descriptor with every address and length bit above bit 1 set: DESC_RANGE.
    for ch in range(cfg.num_ch):
        env.post(ch, (1 << 64) - 4, 0xFFFF_FFFC)
        await env.write_tail(ch)
    await env.wait_settled()
    for ch in range(cfg.num_ch):
        assert await status(env, ch) == (State.HALTED, Cause.DESC_RANGE)
    await env.check()
    for ch in range(cfg.num_ch):
        await env.soft_reset_request(ch)
    for ch in range(cfg.num_ch):
        await env.soft_reset_wait(ch)
    env.set_addr_base(0)
    await run_phase(env, lambda top, addr: min(0xFFFF_FFFC, top - 16 - addr) & ~0x3)


@cocotb.test()
async def packet_of_48_kib(dut):
    """One 49,156-byte packet (0xC004: byte-count bits 14 and 15 set) between short ones,
    into buffers of its size, streamed through the FIFO."""
    env = FdmEnv(dut, test_seed(9602))
    await env.start()
    cfg, rng = env.cfg, env.rng
    ch = cfg.num_ch - 1
    lengths = [100, 0xC004, 64]
    await env.setup_channel(ch, ring_log2=3)
    await env.post_buffers(ch, lengths, range(0, cfg.beat_bytes, 4))
    await Timer(FETCH_NS, unit="ns")
    for n in lengths:
        await env.send(ch, rng.randbytes(n))
    await env.check()
