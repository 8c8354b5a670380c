"""Fafnir-DMA configurations, register map and encodings, as the specification gives them."""
from dataclasses import dataclass
from enum import IntEnum


@dataclass(frozen=True)
class Cfg:
    name: str
    num_ch: int
    data_bits: int
    addr_bits: int
    fifo_bytes: int
    wr_slots: int
    cpl_reserve: int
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
    "main": Cfg("main", 8, 128, 40, 4096, 16, 2, 4, 3),
    "min": Cfg("min", 2, 64, 32, 1024, 4, 1, 4, 1),
}


class State(IntEnum):
    DISABLED = 0
    RUNNING = 1
    PAUSED = 2
    HALTED = 3
    DRAINING = 4


class Cause(IntEnum):
    NONE = 0
    DATA_SLVERR = 1
    DATA_DECERR = 2
    REC_SLVERR = 3
    REC_DECERR = 4
    RD_SLVERR = 5
    RD_DECERR = 6
    RD_LAST = 7
    DESC_UNOWNED = 8
    DESC_ZERO_LEN = 9
    DESC_ALIGN = 10
    DESC_RANGE = 11
    RING_OVERRUN = 12


class Flag(IntEnum):
    PROTO = 1 << 0
    KEEP = 1 << 1
    TRUNC = 1 << 2
    NO_TLAST = 1 << 3


# Register map, byte offsets
ID_VALUE = 0x4644_4D41
VERSION_VALUE = 0x0001_0000
REG_ID = 0x000
REG_VERSION = 0x004
REG_CAPS0 = 0x008
REG_CAPS1 = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_TIME_PRE = 0x018
REG_GLB_ERR = 0x01C

CH_BASE = 0x100
CH_STRIDE = 0x080
CH_REGS = {
    "CTRL": 0x00,
    "STATUS": 0x04,
    "ERR_INDEX": 0x08,
    "RING_BASE_LO": 0x0C,
    "RING_BASE_HI": 0x10,
    "RING_LOG2": 0x14,
    "TAIL": 0x18,
    "HEAD": 0x1C,
    "RUNT_MIN": 0x20,
    "IDLE_GAP": 0x24,
    "MAX_BURST": 0x28,
    "IRQ_COUNT": 0x2C,
    "IRQ_TIME": 0x30,
    "CNT_PROTO": 0x34,
    "CNT_KEEP": 0x38,
    "CNT_TRUNC": 0x3C,
    "CNT_NO_TLAST": 0x40,
    "CNT_DROP_NODESC": 0x44,
    "CNT_DROP_RUNT": 0x48,
    "CNT_DROP_BEHIND": 0x4C,
}

CTRL_ENABLE = 1 << 0
CTRL_STALL = 1 << 1
CTRL_SOFT_RESET = 1 << 2
CTRL_WEIGHT_LSB = 8

DEF_MAX_BURST = 256
DEF_WEIGHT = 1
DEF_RUNT_MIN = 1
DEF_IDLE_GAP = 0
DEF_RING_LOG2 = 1


def ch_reg(ch, name):
    return CH_BASE + CH_STRIDE * ch + CH_REGS[name]
