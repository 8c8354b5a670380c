"""Register block through Wishbone: reset values, access types, SEL, ERR cases, saturating
writes (design review R9) and ring registers refused outside DISABLED (R5)."""
import cocotb
from cocotb.triggers import RisingEdge

import fdm_cfg
from fdm_cfg import (CH_BASE, CH_REGS, CH_STRIDE, CTRL_ENABLE, CTRL_SOFT_RESET, CTRL_STALL,
                     CTRL_WEIGHT_LSB, State, ch_reg)
from fdm_env import RING_REGION, RING_STRIDE, FdmEnv, test_seed

RO_CH = ("STATUS", "ERR_INDEX", "HEAD", "CNT_PROTO", "CNT_KEEP", "CNT_TRUNC", "CNT_NO_TLAST",
         "CNT_DROP_NODESC", "CNT_DROP_RUNT", "CNT_DROP_BEHIND")
RW_CH = ("RING_BASE_LO", "RING_BASE_HI", "RING_LOG2", "TAIL", "RUNT_MIN", "IDLE_GAP",
         "MAX_BURST", "IRQ_COUNT", "IRQ_TIME")
RING_REGS = ("RING_BASE_LO", "RING_BASE_HI", "RING_LOG2")
GLB_RO = ("ID", "VERSION", "CAPS0", "CAPS1", "GLB_ERR")


def glb_reset_values(cfg):
    caps0 = cfg.num_ch | cfg.beat_bytes << 8 | cfg.addr_bits << 16 | cfg.wr_slots << 24
    caps1 = cfg.max_burst_limit | cfg.runt_min_limit << 16
    return {"ID": fdm_cfg.ID_VALUE, "VERSION": fdm_cfg.VERSION_VALUE, "CAPS0": caps0,
            "CAPS1": caps1, "IRQ_STATUS": 0, "IRQ_ENABLE": 0, "TIME_PRE": 0, "GLB_ERR": 0}


def glb_addr(name):
    return getattr(fdm_cfg, f"REG_{name}")


def sel_mask(sel):
    return sum(0xFF << 8 * b for b in range(4) if sel >> b & 1)


async def expect_glb(env, name, want, errors):
    got, err = await env.reg_read(glb_addr(name))
    if err or got != want:
        errors.append(f"{name}: read {got!r} err={err}, expected {want:#x}")


def report(errors):
    for line in errors[:30]:
        cocotb.log.error("%s", line)
    assert not errors, f"{len(errors)} register mismatches, first: {errors[0]}"


@cocotb.test()
async def reset_values_and_access(dut):
    """Every register's reset value; RO writes ignored with ACK; RW registers take all
    ones and all zeros as the specification clamps them."""
    env = FdmEnv(dut, test_seed(7101))
    await env.start()
    cfg, model = env.cfg, env.model
    errors = []
    glb = glb_reset_values(cfg)
    for name, want in glb.items():
        await expect_glb(env, name, want, errors)
    for ch in range(cfg.num_ch):
        for name in CH_REGS:
            got, err = await env.reg_read(ch_reg(ch, name))
            want = model.reg_read(ch, name)
            if err or got != want:
                errors.append(f"ch{ch} {name}: reset value {got!r} err={err}, expected {want:#x}")

    # Read-only: a write is ACKed and changes nothing.
    for name in GLB_RO:
        err = await env.reg_write(glb_addr(name), 0xFFFF_FFFF)
        if err:
            errors.append(f"write to read-only {name}: ERR, expected ACK")
        await expect_glb(env, name, glb[name], errors)
    for ch in range(cfg.num_ch):
        for name in RO_CH:
            err = await env.reg_write(ch_reg(ch, name), 0xFFFF_FFFF)
            got, rerr = await env.reg_read(ch_reg(ch, name))
            if err or rerr or got != model.reg_read(ch, name):
                errors.append(f"ch{ch} write to read-only {name}: err={err}, reads {got!r}")

    # Read-write: all ones, then all zeros, read back as the model clamps them.
    for value in (0xFFFF_FFFF, 0):
        for ch in range(cfg.num_ch):
            for name in RW_CH:
                await env.ch_write(ch, name, value)
            await env.ch_write(ch, "CTRL", value & ~(CTRL_SOFT_RESET | CTRL_ENABLE))
        for name, want in (("IRQ_ENABLE", model.irq.write_enable(value)),
                           ("TIME_PRE", model.irq.write_time_pre(value))):
            err = await env.reg_write(glb_addr(name), value)
            if err:
                errors.append(f"{name} <= {value:#x}: ERR")
            await expect_glb(env, name, want, errors)
    if await env.reg_write(glb_addr("IRQ_STATUS"), 0xFFFF_FFFF):   # W1C of nothing
        errors.append("IRQ_STATUS write: ERR")
    await expect_glb(env, "IRQ_STATUS", 0, errors)
    report(errors)


@cocotb.test()
async def unmapped_and_misaligned(dut):
    """ERR on unmapped and misaligned addresses, reads and writes; an ERR write changes
    nothing."""
    env = FdmEnv(dut, test_seed(7102))
    await env.start()
    cfg, model = env.cfg, env.model
    errors = []
    top = 1 << 12
    last_reg = max(CH_REGS.values())
    holes = list(range(0x20, CH_BASE, 4))
    for ch in range(cfg.num_ch):
        page = CH_BASE + CH_STRIDE * ch
        holes += [page + off for off in range(last_reg + 4, CH_STRIDE, 4)]
    for page in range(CH_BASE + CH_STRIDE * cfg.num_ch, top, CH_STRIDE):
        holes += [page + off for off in (0x00, 0x04, 0x18, 0x28, last_reg, CH_STRIDE - 4)]
    for addr in holes:
        _, rerr = await env.reg_read(addr)
        werr = await env.reg_write(addr, 0xFFFF_FFFF)
        if not (rerr and werr):
            errors.append(f"unmapped {addr:#05x}: read err={rerr}, write err={werr}")
    report(errors)

    await env.ch_write(0, "RUNT_MIN", 40)
    await env.ch_write(cfg.num_ch - 1, "TAIL", 3)
    targets = [(glb_addr("ID"), None), (glb_addr("IRQ_ENABLE"), None), (glb_addr("TIME_PRE"), None),
               (ch_reg(0, "CTRL"), (0, "CTRL")), (ch_reg(0, "RUNT_MIN"), (0, "RUNT_MIN")),
               (ch_reg(cfg.num_ch - 1, "TAIL"), (cfg.num_ch - 1, "TAIL"))]
    for addr, chan_reg in targets:
        before, _ = await env.reg_read(addr)
        for low in (1, 2, 3):
            _, rerr = await env.reg_read(addr + low)
            werr = await env.reg_write(addr + low, 0x0000_0F03)  # would enable channel 0
            if not (rerr and werr):
                errors.append(f"misaligned {addr + low:#05x}: read err={rerr}, write err={werr}")
        after, _ = await env.reg_read(addr)
        if after != before:
            errors.append(f"{addr:#05x} changed by ERR writes: {before:#x} -> {after:#x}")
        if chan_reg is not None and after != model.reg_read(*chan_reg):
            errors.append(f"ch{chan_reg[0]} {chan_reg[1]} reads {after:#x}, "
                          f"model {model.reg_read(*chan_reg):#x}")
    status = await env.ch_read(0, "STATUS")
    if status & 7 != State.DISABLED:
        errors.append(f"ch0 left DISABLED by a misaligned CTRL write: STATUS {status:#x}")
    report(errors)


@cocotb.test()
async def byte_selects(dut):
    """SEL: only the selected bytes of a write change; the clamp applies to the merged word;
    SEL = 0 writes nothing."""
    env = FdmEnv(dut, test_seed(7103))
    await env.start()
    cfg, model, rng = env.cfg, env.model, env.rng
    errors = []
    ch = cfg.num_ch - 1
    sels = (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6, 0x0, 0xF)
    for name in RW_CH:
        for sel in sels:
            base = rng.getrandbits(32)
            await env.ch_write(ch, name, base)
            old = model.reg_read(ch, name)
            value = rng.getrandbits(32)
            mask = sel_mask(sel)
            err = await env.reg_write(ch_reg(ch, name), value, sel=sel)
            model.reg_write(ch, name, (old & ~mask) | (value & mask))
            got = await env.ch_read(ch, name)
            want = model.reg_read(ch, name)
            if err or got != want:
                errors.append(f"{name} {old:#x} <= {value:#010x} sel {sel:#x}: err={err} "
                              f"reads {got:#x}, expected {want:#x}")
    # CTRL: a write of byte 1 sets the weight and leaves enable, stall and soft reset alone.
    await env.ch_write(ch, "CTRL", CTRL_STALL | 3 << CTRL_WEIGHT_LSB, check=True)
    err = await env.reg_write(ch_reg(ch, "CTRL"), 0x0000_0A07, sel=0x2)
    model.reg_write(ch, "CTRL", CTRL_STALL | 0xA << CTRL_WEIGHT_LSB)
    got = await env.ch_read(ch, "CTRL")
    if err or got != model.reg_read(ch, "CTRL"):
        errors.append(f"CTRL byte-1 write: err={err} reads {got:#x}, "
                      f"expected {model.reg_read(ch, 'CTRL'):#x}")
    status = await env.ch_read(ch, "STATUS")
    if status & 7 != State.DISABLED:
        errors.append(f"CTRL byte-1 write changed the state: STATUS {status:#x}")
    for name, write in (("IRQ_ENABLE", model.irq.write_enable), ("TIME_PRE", model.irq.write_time_pre)):
        for sel in sels:
            await env.reg_write(glb_addr(name), 0xFFFF_FFFF)
            old = write(0xFFFF_FFFF)
            value = rng.getrandbits(32)
            mask = sel_mask(sel)
            err = await env.reg_write(glb_addr(name), value, sel=sel)
            want = write((old & ~mask) | (value & mask))
            got, rerr = await env.reg_read(glb_addr(name))
            if err or rerr or got != want:
                errors.append(f"{name} <= {value:#010x} sel {sel:#x}: err={err} reads {got!r}, "
                              f"expected {want:#x}")
    report(errors)


@cocotb.test()
async def saturating_writes(dut):
    """Extremes read back clamped (R9): MAX_BURST to [beat, CAPS1 limit] in whole beats,
    RUNT_MIN to [1, CAPS1 limit], RING_LOG2 to [1, 15], weight to [1, 15]; the 16-bit
    fields and RING_BASE keep only their bits."""
    env = FdmEnv(dut, test_seed(7104))
    await env.start()
    cfg = env.cfg
    beat, burst_lim, runt_lim = cfg.beat_bytes, cfg.max_burst_limit, cfg.runt_min_limit
    caps1, _ = await env.reg_read(glb_addr("CAPS1"))
    assert caps1 == burst_lim | runt_lim << 16, f"CAPS1 {caps1:#x}"
    values = {
        "MAX_BURST": (0, 1, beat - 1, beat, beat + 4, 3 * beat + 5, burst_lim - 1, burst_lim,
                      burst_lim + beat, 4096, 0xFFFF, 0x1_0000, 0xFFFF_FFFF),
        "RUNT_MIN": (0, 1, 2, runt_lim - 1, runt_lim, runt_lim + 1, 0xFFFF, 0x1_0000, 0xFFFF_FFFF),
        "RING_LOG2": (0, 1, 15, 16, 0x1_0001, 0xFFFF_FFFF),
        "IDLE_GAP": (0xFFFF, 0x1_0003, 0xFFFF_FFFF),
        "IRQ_COUNT": (0xFFFF, 0x1_0003, 0xFFFF_FFFF),
        "IRQ_TIME": (0xFFFF, 0x1_0003, 0xFFFF_FFFF),
        "TAIL": (0xFFFF, 0x1_2345, 0xFFFF_FFFF),
        "RING_BASE_LO": (0xFFFF_FFFF, 0x1234_5678),
        "RING_BASE_HI": (0xFFFF_FFFF, 0x1234_5678, 0),
    }
    for ch in range(cfg.num_ch):
        for name, seq in values.items():
            for value in seq:
                await env.ch_write(ch, name, value)
        for weight in (0, 1, 7, 15):
            await env.ch_write(ch, "CTRL", weight << CTRL_WEIGHT_LSB)
    for value in (0xFFFF_FFFF, 0x1_0005, 0):
        err = await env.reg_write(glb_addr("TIME_PRE"), value)
        got, _ = await env.reg_read(glb_addr("TIME_PRE"))
        assert not err and got == value & 0xFFFF, f"TIME_PRE <= {value:#x} reads {got:#x}"


@cocotb.test()
async def largest_burst_long_packets(dut):
    """MAX_BURST and RUNT_MIN at their limits, packets of up to three FIFOs on every channel:
    no deadlock, memory and records as the model says (R9)."""
    env = FdmEnv(dut, test_seed(7105))
    await env.start()
    cfg, rng = env.cfg, env.rng
    count = 8 if cfg.num_ch <= 2 else 3
    tasks = []
    for ch in range(cfg.num_ch):
        await env.setup_channel(ch, ring_log2=4, max_burst=0xFFFF_FFFF,
                                runt_min=0xFFFF_FFFF if ch % 2 else None)
        lengths = [rng.randint(cfg.runt_min_limit, 3 * cfg.fifo_bytes) for _ in range(count)]
        lengths[0] = cfg.runt_min_limit - 4    # odd channels: a runt at the largest RUNT_MIN
        lengths[1] = cfg.runt_min_limit        # exactly at it
        await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
        tasks.append(cocotb.start_soon(send_all(env, ch, lengths)))
    for task in tasks:
        await task
    await env.check()
    longest = max(entry["len"] for entry in env.mem.aw_log) + 1
    cocotb.log.info("longest burst %d beats, limit %d", longest, cfg.max_burst_limit // cfg.beat_bytes)
    assert longest == cfg.max_burst_limit // cfg.beat_bytes, "no burst reached the MAX_BURST limit"


async def send_all(env, ch, lengths):
    for length in lengths:
        await env.send(ch, env.rng.randbytes(length))


def records_outstanding(env, ch):
    """Completion records of ch issued on AW and not yet answered on B."""
    lo, hi = env.record_region(ch)
    answered = {entry["aw"] for entry in env.mem.b_log if entry["aw"] is not None}
    return [k for k, aw in enumerate(env.mem.aw_log)
            if aw["id"] == ch and lo <= aw["addr"] < hi and k not in answered]


async def try_ring_writes(env, ch, label):
    """Ring registers refused (ERR, value kept) outside DISABLED."""
    for name, value in (("RING_BASE_LO", 0x0BAD_0000), ("RING_BASE_HI", 1), ("RING_LOG2", 3)):
        err = await env.ch_write(ch, name, value)
        assert err, f"ch{ch} {name} write {label}: ACK, expected ERR"


@cocotb.test()
async def ring_registers_locked_outside_disabled(dut):
    """R5: ring writes get ERR while RUNNING, PAUSED or HALTED; records in flight at the
    attempt land in the old ring; after a soft reset the new ring is used."""
    env = FdmEnv(dut, test_seed(7106), mem_args={"b_latency": (150, 250)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    ch = 0
    count = 12
    await env.setup_channel(ch, ring_log2=4)
    lengths = [rng.randint(16, 300) for _ in range(count)]
    await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], range(0, cfg.beat_bytes, 4))
    for length in lengths[:count // 2]:
        await env.send(ch, rng.randbytes(length))
    await try_ring_writes(env, ch, "while RUNNING")
    await env.streams_idle()
    # Stream idle, bursts and records still waiting for B: pause, then try again. The last
    # packets' records follow their data Bs, so wait for one to be on the bus.
    for _ in range(2000):
        in_flight = records_outstanding(env, ch)
        if in_flight:
            break
        await RisingEdge(dut.aclk)
    env.ctrl[ch] &= ~CTRL_ENABLE
    await env.ch_write(ch, "CTRL", env.ctrl[ch])
    assert in_flight, "stimulus: no record in flight when the channel was paused"
    await try_ring_writes(env, ch, "while PAUSED")
    cocotb.log.info("paused with %d records in flight", len(in_flight))
    await env.wait_settled()
    status = await env.ch_read(ch, "STATUS")
    assert status & 7 == State.PAUSED, f"STATUS {status:#x}, expected PAUSED"
    await try_ring_writes(env, ch, "while PAUSED and idle")
    env.ctrl[ch] |= CTRL_ENABLE
    await env.ch_write(ch, "CTRL", env.ctrl[ch])
    for length in lengths[count // 2:]:
        await env.send(ch, rng.randbytes(length))
    await env.wait_settled()
    old_records = env.model.records(ch)
    assert len(old_records) == count

    # Soft reset: DISABLED, so a new ring is accepted and used from index 0.
    await env.soft_reset_request(ch)
    await env.soft_reset_wait(ch)
    new_base = RING_REGION + RING_STRIDE * cfg.num_ch
    await env.ch_write(ch, "RING_BASE_LO", new_base)
    await env.ch_write(ch, "RING_BASE_HI", 0)
    await env.ch_write(ch, "RING_LOG2", 5)
    env.ring_base[ch], env.ring_log2[ch] = new_base, 5
    env.buffers[ch] = []
    env.ctrl[ch] |= CTRL_ENABLE
    await env.ch_write(ch, "CTRL", env.ctrl[ch], check=False)
    await try_ring_writes(env, ch, "after re-enable")
    lengths = [rng.randint(16, 300) for _ in range(count)]
    await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths])
    await send_all(env, ch, lengths)

    # HALTED: an unowned descriptor at HEAD on the last channel.
    last = cfg.num_ch - 1
    await env.setup_channel(last, ring_log2=2)
    env.post(last, env.alloc(64), 64, own=False)
    await env.write_tail(last)
    await env.wait_settled()
    status = await env.ch_read(last, "STATUS")
    assert status & 7 == State.HALTED, f"ch{last} STATUS {status:#x}, expected HALTED"
    await try_ring_writes(env, last, "while HALTED")
    await env.check()   # memory holds the old ring's records and the new ring's
