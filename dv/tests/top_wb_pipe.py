"""Pipelined Wishbone: CYC held and a new STB in every cycle that STALL is low, with each
ACK, ERR and read value checked against the model; W1C of IRQ_STATUS in every cycle while
completions set it."""
import random

import cocotb
from cocotb.triggers import Event, RisingEdge, Timer

import fdm_cfg
from fdm_cfg import CH_BASE, CH_REGS, CH_STRIDE, ch_reg
from fdm_env import FdmEnv, test_seed
from fdm_irq_model import ERR_LSB
from fdm_wb_pipe import WbOp, WbPipeMaster
from top_irq import RecordWatch, expected_rises, match, now_cycles
from top_regs import glb_reset_values, sel_mask

RW_CH = ("RING_BASE_LO", "RING_BASE_HI", "RING_LOG2", "RUNT_MIN", "IDLE_GAP", "MAX_BURST",
         "IRQ_COUNT", "IRQ_TIME")
RO_CH = ("STATUS", "ERR_INDEX", "HEAD", "CNT_PROTO", "CNT_KEEP", "CNT_TRUNC", "CNT_NO_TLAST",
         "CNT_DROP_NODESC", "CNT_DROP_RUNT")
GLB_CONST = ("ID", "VERSION", "CAPS0", "CAPS1", "GLB_ERR")


class RegExpect:
    """Expected response of each request, from the model, in bus order."""

    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.glb = glb_reset_values(env.cfg)

    def unmapped(self, addr):
        cfg = self.env.cfg
        if addr % 4:
            return True
        if addr < CH_BASE:
            return addr >= 0x020
        page, off = divmod(addr - CH_BASE, CH_STRIDE)
        return page >= cfg.num_ch or off > max(CH_REGS.values())

    def glb_value(self, name):
        irq = self.model.irq
        return {"IRQ_STATUS": irq.status, "IRQ_ENABLE": irq.enable,
                "TIME_PRE": irq.time_pre}.get(name, self.glb.get(name))

    def apply(self, op):
        """(err, read data) the model expects; writes update the model."""
        if self.unmapped(op.addr):
            return True, None
        mask = sel_mask(op.sel)
        if op.addr < CH_BASE:
            name = next(n for n, a in ((n, getattr(fdm_cfg, f"REG_{n}")) for n in self.glb)
                        if a == op.addr)
            old = self.glb_value(name)
            if op.data is None:
                return False, old
            merged = (old & ~mask) | (op.data & mask)
            irq = self.model.irq
            if name == "IRQ_ENABLE":
                irq.write_enable(merged)
            elif name == "TIME_PRE":
                irq.write_time_pre(merged)
            elif name == "IRQ_STATUS":
                irq.write_status(op.data & mask)
            return False, None
        ch, off = divmod(op.addr - CH_BASE, CH_STRIDE)
        name = next(n for n, o in CH_REGS.items() if o == off)
        old = self.model.reg_read(ch, name)
        if op.data is None:
            return False, old
        err, _ = self.model.reg_write(ch, name, (old & ~mask) | (op.data & mask))
        return bool(err), None


def random_ops(env, rng, count):
    """Back-to-back register traffic: writes followed at once by reads of the same
    register, reads of read-only and global registers, unmapped and misaligned
    addresses, partial SEL; a gap now and then."""
    cfg = env.cfg
    ops = []
    while len(ops) < count:
        ch = rng.randrange(cfg.num_ch)
        kind = rng.random()
        gap = 0 if rng.random() < 0.85 else rng.randint(1, 3)
        if kind < 0.45:
            name = rng.choice(RW_CH)
            value = rng.choice([0, 0xFFFF_FFFF, rng.getrandbits(32), rng.getrandbits(5)])
            sel = 0xF if rng.random() < 0.6 else rng.randint(0, 15)
            ops.append(WbOp(ch_reg(ch, name), value, sel, gap))
            ops.append(WbOp(ch_reg(ch, name)))
        elif kind < 0.6:
            ops.append(WbOp(ch_reg(ch, rng.choice(RO_CH + RW_CH + ("CTRL", "TAIL"))), gap=gap))
        elif kind < 0.75:
            name = rng.choice(GLB_CONST + ("IRQ_STATUS", "IRQ_ENABLE", "TIME_PRE"))
            addr = getattr(fdm_cfg, f"REG_{name}")
            if name in ("IRQ_ENABLE", "TIME_PRE") or rng.random() < 0.3:
                ops.append(WbOp(addr, rng.getrandbits(32), rng.randint(1, 15), gap))
            ops.append(WbOp(addr))
        elif kind < 0.9:
            addr = rng.choice([rng.randrange(0x020, CH_BASE, 4),
                               CH_BASE + CH_STRIDE * ch + rng.randrange(0x4C, CH_STRIDE, 4),
                               CH_BASE + CH_STRIDE * cfg.num_ch + rng.randrange(0, 0x800, 4),
                               rng.randrange(0, 0x1000) | rng.randint(1, 3)])
            ops.append(WbOp(addr % 0x1000, rng.choice([None, rng.getrandbits(32)]), 0xF, gap))
        else:
            ops.append(WbOp(ch_reg(ch, rng.choice(RO_CH)), rng.getrandbits(32), 0xF, gap))
    return ops


def check_results(ops, results, expected, label):
    errors = []
    assert len(results) == len(ops), f"{label}: {len(results)} responses to {len(ops)} requests"
    for k, (res, (want_err, want_data)) in enumerate(zip(results, expected)):
        op = res.op
        what = f"{label} #{k} {'read' if op.data is None else 'write'} {op.addr:#05x}"
        if res.err != want_err or res.ack == want_err:
            errors.append(f"{what}: ACK {res.ack} ERR {res.err}, model expects ERR {want_err}")
        elif want_data is not None and res.data != want_data:
            errors.append(f"{what}: read {res.data!r}, model expects {want_data:#x}")
    for line in errors[:20]:
        cocotb.log.error("%s", line)
    assert not errors, f"{len(errors)} of {len(ops)} responses wrong, first: {errors[0]}"


@cocotb.test()
async def back_to_back_register_traffic(dut):
    """About 1,400 requests in bursts of up to 60 with CYC held, against the model; one channel
    RUNNING, so its ring registers answer ERR, the others DISABLED."""
    env = FdmEnv(dut, test_seed(9301))
    await env.start()
    cfg = env.cfg
    running = cfg.num_ch - 1
    await env.setup_channel(running, ring_log2=4)
    master = WbPipeMaster(dut, env.bus.lock)
    expect = RegExpect(env)
    rng = random.Random(env.seed)
    back_to_back = total = 0
    for burst in range(40):
        ops = random_ops(env, rng, rng.randint(10, 60))
        results = await master.run(ops)
        # The model's answer is taken in bus order, after the bus cycle: no request here
        # depends on time, only on the requests before it.
        expected = [expect.apply(op) for op in ops]
        check_results(ops, results, expected, f"burst {burst}")
        total += len(ops)
        back_to_back += sum(1 for a, b in zip(results, results[1:])
                            if b.accept_cycle == a.accept_cycle + 1)
    cocotb.log.info("%d requests, %d accepted in the cycle after the one before", total,
                    back_to_back)
    assert back_to_back > total // 2, "the master did not issue back to back"
    await env.check()


@cocotb.test()
async def w1c_every_cycle_meets_completions(dut):
    """IRQ_COUNT = 1 and a W1C of all bits in every cycle: each completion's status bit
    lands in a cycle with a clear, and the new event must win, so irq is high for one
    cycle per completion, in the model's window after the record's B."""
    env = FdmEnv(dut, test_seed(9302))
    await env.start()
    cfg = env.cfg
    ch = 0
    await env.setup_channel(ch, ring_log2=5)
    await env.ch_write(ch, "IRQ_COUNT", 1)
    assert not await env.reg_write(fdm_cfg.REG_IRQ_ENABLE, (1 << ch) | (1 << (ERR_LSB + ch)))
    env.model.irq.write_enable((1 << ch) | (1 << (ERR_LSB + ch)))
    packets = 10
    await env.post_buffers(ch, [256] * packets, range(0, cfg.beat_bytes, 4))
    records = RecordWatch(env, ch)
    rises, high_cycles = [], 0
    stop = Event()

    async def watch_irq():
        nonlocal high_cycles
        was = False
        while not stop.is_set():
            await RisingEdge(dut.wb_clk)
            level = dut.irq.value == 1
            high_cycles += level
            if level and not was:
                rises.append(now_cycles())
            was = level

    # One bus cycle long enough for all the traffic: no cycle without a clear.
    master = WbPipeMaster(dut, env.bus.lock)
    clears = [WbOp(fdm_cfg.REG_IRQ_STATUS, 0xFFFF_FFFF) for _ in range(4000)]
    cocotb.start_soon(watch_irq())
    clearing = cocotb.start_soon(master.run(clears))
    for k in range(packets):
        await Timer(1200 + 137 * k, unit="ns")
        await env.send(ch, env.rng.randbytes(env.rng.randint(8, 200)))
        await records.wait_count(k + 1)
    last_record = now_cycles()
    results = await clearing
    stop.set()
    end = now_cycles()
    assert end - last_record > 100, "the clears ended too soon after the last record"
    assert all(r.ack for r in results), "a W1C of IRQ_STATUS was not ACKed"
    assert sum(1 for a, b in zip(results, results[1:]) if b.accept_cycle != a.accept_cycle + 1) == 0
    windows = expected_rises(env.model.irq, ch, records.times, end)
    match(windows, rises, "w1c")
    assert high_cycles == len(windows), \
        f"irq high for {high_cycles} cycles, one per completion expected ({len(windows)})"
    await env.check()
