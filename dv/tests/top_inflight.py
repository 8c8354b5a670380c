"""Writes in flight on the bus against the write slots: never more than the slots
(design review R2), and with Bs withheld every slot in use (R31)."""
import cocotb
from cocotb.triggers import ClockCycles

from fdm_env import FdmEnv, test_seed


FILL_B_LATENCY = 2000   # aclk cycles: the slots fill long before the first B returns


@cocotb.test()
async def long_b_latency(dut):
    env = FdmEnv(dut, test_seed(6606), mem_args={"b_latency": (300, 300)}, bus_log=True)
    await env.start()
    cfg, rng = env.cfg, env.rng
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


@cocotb.test()
async def all_slots_in_flight(dut):
    """Every channel streams long packets with MAX_BURST of one to four beats while the
    memory withholds every B for 2000 cycles: the bus shows exactly WrSlots writes in
    flight, never more (no slot is kept back for records)."""
    env = FdmEnv(dut, test_seed(6607), mem_args={"b_latency": (FILL_B_LATENCY, FILL_B_LATENCY)},
                 bus_log=True)
    await env.start()
    cfg, rng = env.cfg, env.rng
    tasks = []
    for ch in range(cfg.num_ch):
        beats = 1 + ch % 4
        await env.setup_channel(ch, ring_log2=3, max_burst=beats * cfg.beat_bytes)
        lengths = [rng.randint(400, 600) for _ in range(2)]
        await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
        tasks.append(cocotb.start_soon(send_all(env, ch, lengths)))
    await ClockCycles(dut.aclk, FILL_B_LATENCY + 500)   # the first Bs are back by now
    filled = env.log.max_in_flight()
    env.mem.set_latency(b=(2, 40))                        # then drain quickly
    for task in tasks:
        await task
    await env.check()
    on_bus = env.log.max_in_flight()
    mem_max = env.mem.max_in_flight
    cocotb.log.info("writes in flight: %d while Bs were withheld, bus maximum %d, AW handshakes "
                    "less Bs maximum %d, slots %d", filled, on_bus, mem_max, cfg.wr_slots)
    assert len(env.log.aw_hs) > 2 * cfg.wr_slots, "stimulus: too few writes to fill the slots"
    assert on_bus <= cfg.wr_slots and mem_max <= cfg.wr_slots, \
        f"{max(on_bus, mem_max)} writes in flight, {cfg.wr_slots} slots"
    assert filled == cfg.wr_slots, \
        f"{filled} writes in flight with every B withheld, {cfg.wr_slots} slots"


async def send_all(env, ch, lengths):
    for length in lengths:
        await env.send(ch, env.rng.randbytes(length))
