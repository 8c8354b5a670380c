"""Every register of regs/fdm.rdl through Wishbone: reset values, access types and
saturation as the description gives them, unmapped offsets of the channel page; expected
values come from the generated fdm_regs, not from the model."""
import cocotb

import fdm_regs
from fdm_env import FdmEnv, test_seed


# Fields the write pass leaves at 0: enable starts the channel (and locks the ring
# registers), soft_reset starts a drain; both are exercised by top_reset and top_errors.
ACTION_FIELDS = {("CTRL", "enable"), ("CTRL", "soft_reset")}


def registers(cfg):
    """(name, address, fields) of every register in the map of configuration cfg."""
    fields = fdm_regs.FIELDS[cfg.name]
    regs = [(name, addr, fields[name]) for name, addr in fdm_regs.GLB_REGS.items()]
    for ch in range(cfg.num_ch):
        page = fdm_regs.CH_BASE + fdm_regs.CH_STRIDE * ch
        regs += [(f"ch{ch} {name}", page + off, fields[name]) for name, off in fdm_regs.CH_REGS.items()]
    return regs


def reset_value(fields):
    return sum(reset << lsb for _, lsb, _, _, _, reset, _ in fields)


def written(fields, word, old):
    """What a register holds after a full-word write of word, by the description: RO and
    W1C fields keep their value (no event sets W1C here), RW fields take their bits, and a
    saturating field clamps the written value (the whole word when it is the register's
    only field, as the register chapter says) and rounds it down to its step."""
    value = 0
    for name, lsb, width, sw, w1c, _, clamp in fields:
        mask = (1 << width) - 1
        field_old = old >> lsb & mask
        if sw != "rw" or w1c:
            new = field_old
        else:
            new = word >> lsb & mask
            if clamp:
                low, high, step = clamp
                raw = word if len(fields) == 1 else new
                new = low if raw < low else high if raw > high else raw - raw % step
        value |= new << lsb
    return value


def action_mask(reg_name, fields):
    base = reg_name.split(" ")[-1]
    return sum(((1 << width) - 1) << lsb for name, lsb, width, *_ in fields
               if (base, name) in ACTION_FIELDS)


@cocotb.test()
async def reset_values_and_access(dut):
    """Reset value of every register; all-ones, random and all-zeros writes read back as
    the access types and clamps of the description say; unused bits read 0."""
    env = FdmEnv(dut, test_seed(7201))
    await env.start()
    cfg, rng = env.cfg, env.rng
    regs = registers(cfg)
    errors = []
    held = {}
    for name, addr, fields in regs:
        got, err = await env.reg_read(addr)
        held[name] = reset_value(fields)
        if err or got != held[name]:
            errors.append(f"{name} @ {addr:#05x}: reset value {got!r} err={err}, "
                          f"expected {held[name]:#010x}")
    for word in (0xFFFF_FFFF, rng.getrandbits(32), 0, None):
        for name, addr, fields in regs:
            if word is None:   # a saturating register at and around its bounds
                if len(fields) != 1 or not fields[0][-1]:
                    continue
                low, high, step = fields[0][-1]
                for data in (low - 1, low, low + step, high - 1, high, high + 1):
                    await env.reg_write(addr, data)
                    held[name] = written(fields, data, held[name])
                    got, _ = await env.reg_read(addr)
                    if got != held[name]:
                        errors.append(f"{name} <= {data:#x}: reads {got!r}, expected {held[name]:#x}")
                continue
            data = word & ~action_mask(name, fields)
            err = await env.reg_write(addr, data)
            held[name] = written(fields, data, held[name])
            got, rerr = await env.reg_read(addr)
            if err or rerr or got != held[name]:
                errors.append(f"{name} <= {data:#010x}: write err={err}, reads {got!r} "
                              f"err={rerr}, expected {held[name]:#010x}")
    for line in errors[:40]:
        cocotb.log.error("%s", line)
    assert not errors, f"{len(errors)} register mismatches, first: {errors[0]}"


@cocotb.test()
async def unmapped_channel_offsets(dut):
    """Every word of each channel page past the last register of the description gets
    ERR on read and write."""
    env = FdmEnv(dut, test_seed(7202))
    await env.start()
    errors = []
    end = max(fdm_regs.CH_REGS.values()) + 4
    for ch in range(env.cfg.num_ch):
        page = fdm_regs.CH_BASE + fdm_regs.CH_STRIDE * ch
        for off in range(end, fdm_regs.CH_STRIDE, 4):
            _, rerr = await env.reg_read(page + off)
            werr = await env.reg_write(page + off, 0xFFFF_FFFF)
            if not (rerr and werr):
                errors.append(f"ch{ch} offset {off:#04x}: read err={rerr}, write err={werr}")
    assert not errors, f"{len(errors)} mapped holes, first: {errors[0]}"
