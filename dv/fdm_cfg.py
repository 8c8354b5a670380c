"""Fafnir-DMA configurations, encodings and the register map (from the generated fdm_regs)."""
from dataclasses import dataclass
from enum import IntEnum

import fdm_regs


@dataclass(frozen=True)
class Cfg:
    name: str
    num_ch: int
    data_bits: int
    addr_bits: int
    fifo_bytes: int
    wr_slots: int
    prefetch: int
    id_bits: int

    @property
    def beat_bytes(self):
        return self.data_bits // 8

    @property
    def rows(self):
        return self.fifo_bytes // self.beat_bytes

    @property
    def max_burst_limit(self):
        return min(4096, 256 * self.beat_bytes, self.fifo_bytes // 2)

    @property
    def runt_min_limit(self):
        return self.fifo_bytes - 2 * self.beat_bytes


CFGS = {
    "main": Cfg("main", 8, 128, 40, 4096, 16, 4, 3),
    "min": Cfg("min", 2, 64, 32, 1024, 4, 4, 1),
}


State = IntEnum("State", fdm_regs.STATES)
Cause = IntEnum("Cause", fdm_regs.CAUSES)


class Flag(IntEnum):
    PROTO = 1 << 0
    KEEP = 1 << 1
    TRUNC = 1 << 2
    NO_TLAST = 1 << 3


# Register map, from the generated fdm_regs (regs/fdm.rdl)
CH_BASE = fdm_regs.CH_BASE
CH_STRIDE = fdm_regs.CH_STRIDE
CH_REGS = fdm_regs.CH_REGS
REG_ID = fdm_regs.GLB_REGS["ID"]
REG_VERSION = fdm_regs.GLB_REGS["VERSION"]
REG_CAPS0 = fdm_regs.GLB_REGS["CAPS0"]
REG_CAPS1 = fdm_regs.GLB_REGS["CAPS1"]
REG_IRQ_STATUS = fdm_regs.GLB_REGS["IRQ_STATUS"]
REG_IRQ_ENABLE = fdm_regs.GLB_REGS["IRQ_ENABLE"]
REG_TIME_PRE = fdm_regs.GLB_REGS["TIME_PRE"]
REG_GLB_ERR = fdm_regs.GLB_REGS["GLB_ERR"]


def field(reg, name, cfg="main"):
    """(lsb, width, sw access, W1C, reset, clamp) of a register field."""
    for row in fdm_regs.FIELDS[cfg][reg]:
        if row[0] == name:
            return row[1:]
    raise KeyError(f"{reg}.{name}")


def reg_reset(reg, cfg="main"):
    return sum(row[5] << row[1] for row in fdm_regs.FIELDS[cfg][reg])


ID_VALUE = reg_reset("ID")
VERSION_VALUE = reg_reset("VERSION")
CTRL_ENABLE = 1 << field("CTRL", "enable")[0]
CTRL_STALL = 1 << field("CTRL", "stall")[0]
CTRL_SOFT_RESET = 1 << field("CTRL", "soft_reset")[0]
CTRL_WEIGHT_LSB = field("CTRL", "weight")[0]

DEF_MAX_BURST = field("MAX_BURST", "bytes")[4]
DEF_WEIGHT = field("CTRL", "weight")[4]
DEF_RUNT_MIN = field("RUNT_MIN", "bytes")[4]
DEF_IDLE_GAP = field("IDLE_GAP", "cycles")[4]
DEF_RING_LOG2 = field("RING_LOG2", "log2")[4]


def ch_reg(ch, name):
    return CH_BASE + CH_STRIDE * ch + CH_REGS[name]
