"""Directed unit tests of the transaction model alone, expected values worked out by hand
from the specification."""
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from fdm_cfg import CFGS, CTRL_ENABLE, CTRL_SOFT_RESET, CTRL_STALL, Cause, Flag, State  # noqa: E402
from fdm_irq_model import IrqModel  # noqa: E402
from fdm_model import FdmModel, RawPacket, counter_matches  # noqa: E402

RING = 0x1000
BUF = 0x10000


def payload(n, seed=1):
    return bytes((seed * 7 + 13 * i) & 0xFF for i in range(n))


def rec(ts, nbytes, flags=0):
    return (ts.to_bytes(8, "little") + nbytes.to_bytes(4, "little")
            + ((1 << 30) | flags).to_bytes(4, "little"))


def setup(cfg="main", log2=2, descs=((BUF, 256),), stall=False, runt_min=None):
    """Ring at RING with the given descriptors posted and the channel enabled."""
    m = FdmModel(CFGS[cfg])
    assert m.reg_write(0, "RING_BASE_LO", RING) == (False, RING)
    assert m.reg_write(0, "RING_LOG2", log2) == (False, log2)
    if runt_min is not None:
        m.reg_write(0, "RUNT_MIN", runt_min)
    for i, (addr, length) in enumerate(descs):
        m.desc_write(0, i, addr, length)
    m.reg_write(0, "TAIL", len(descs))
    m.reg_write(0, "CTRL", CTRL_ENABLE | (CTRL_STALL if stall else 0))
    return m


def covered(ranges, lo, hi):
    return any(a <= lo and hi <= b for a, b in ranges)


def image_at(m, addr, n):
    exp = m.expected_bytes()
    return bytes(exp[a] for a in range(addr, addr + n))


def test_single_packet_and_record():
    m = setup()
    data = payload(100)
    m.packet(0, RawPacket(data, ts=5))
    assert image_at(m, BUF, 100) == data
    assert BUF + 100 not in m.expected_bytes()  # rest of the buffer untouched
    assert image_at(m, RING, 16) == rec(5, 100)
    assert m.records(0) == [{"index": 0, "ts": 5, "bytes": 100, "flags": 0}]
    assert m.head(0) == 1 and m.state(0) == State.RUNNING and m.cause(0) == Cause.NONE
    assert all(v == 0 for v in m.counters(0).values())
    assert covered(m.allowed_ranges(), BUF, BUF + 256)
    assert covered(m.allowed_ranges(), RING, RING + 16)
    assert m.unknown_ranges() == []


def test_truncation():
    m = setup(descs=((BUF, 64),))
    data = payload(100)
    m.packet(0, RawPacket(data, ts=9))
    assert image_at(m, BUF, 64) == data[:64]
    assert BUF + 64 not in m.expected_bytes()
    assert m.records(0)[0]["bytes"] == 64 and m.records(0)[0]["flags"] == Flag.TRUNC
    assert image_at(m, RING, 16) == rec(9, 64, Flag.TRUNC)
    assert m.counters(0)["TRUNC"] == 1


def test_runt_keeps_descriptor():
    m = setup(descs=((BUF, 256), (BUF + 0x1000, 256)), runt_min=64)
    m.packet(0, RawPacket(payload(10), ts=1))   # runt
    m.packet(0, RawPacket(b"", ts=2))           # zero bytes: always a runt
    m.packet(0, RawPacket(payload(64), ts=3))   # exactly RUNT_MIN: kept, takes slot 0
    assert m.counters(0)["DROP_RUNT"] == 2
    assert m.records(0) == [{"index": 0, "ts": 3, "bytes": 64, "flags": 0}]
    assert image_at(m, BUF, 64) == payload(64)
    assert m.head(0) == 1


def test_runt_min_counts_truncated_bytes_with_short_buffers():
    bufs = [BUF + 0x100 * k for k in range(3)]
    m = setup(log2=3, descs=[(a, 64) for a in bufs], runt_min=128)
    m.packet(0, RawPacket(payload(1000, 1), ts=1))  # delivered, 64 bytes, TRUNC
    m.packet(0, RawPacket(payload(100, 2), ts=2))   # 100 < 128 kept bytes: runt, TRUNC counts
    m.packet(0, RawPacket(payload(128, 3), ts=3))   # exactly RUNT_MIN: into the runt's buffer
    m.packet(0, RawPacket(payload(127, 4), ts=4))   # runt
    m.packet(0, RawPacket(b"", ts=5))               # zero bytes: runt, not truncated
    m.packet(0, RawPacket(payload(300, 6), ts=6))   # into the buffer both runts left
    assert m.records(0) == [{"index": i, "ts": ts, "bytes": 64, "flags": Flag.TRUNC}
                            for i, ts in enumerate((1, 3, 6))]
    for addr, seed, ts in zip(bufs, (1, 3, 6), (1, 3, 6)):
        assert image_at(m, addr, 64) == payload(64, seed)
        assert addr + 64 not in m.expected_bytes()
    assert image_at(m, RING + 16, 16) == rec(3, 64, Flag.TRUNC)
    assert m.counters(0)["DROP_RUNT"] == 3 and m.counters(0)["TRUNC"] == 5
    assert m.head(0) == 3


def test_zero_byte_packet_is_runt_at_runt_min_1():
    m = setup()
    m.packet(0, RawPacket(b"", keep=True, ts=1))
    assert m.counters(0)["DROP_RUNT"] == 1 and m.counters(0)["KEEP"] == 1
    assert m.records(0) == []


def test_ring_wrap_onto_unowned_descriptor():
    descs = [(BUF + 0x1000 * i, 128) for i in range(4)]
    m = setup(log2=2, descs=descs)
    for i in range(4):
        m.packet(0, RawPacket(payload(50, i), ts=100 + i))
    assert m.head(0) == 4
    # Software posts index 4 without rewriting slot 0: it holds record 0, OWN = 0.
    m.reg_write(0, "TAIL", 5)
    assert m.state(0) == State.HALTED
    assert m.cause(0) == Cause.DESC_UNOWNED and m.err_index(0) == 4
    m.packet(0, RawPacket(payload(50, 9), ts=200))
    assert m.counters(0)["DROP_NODESC"] == 1
    assert image_at(m, RING, 16) == rec(100, 50)  # slot 0 keeps record 0
    assert [r["index"] for r in m.records(0)] == [0, 1, 2, 3]


def test_wrap_onto_rewritten_descriptor_runs_on():
    descs = [(BUF + 0x1000 * i, 128) for i in range(4)]
    m = setup(log2=2, descs=descs)
    for i in range(4):
        m.packet(0, RawPacket(payload(50, i), ts=i))
    m.desc_write(0, 4, BUF + 0x8000, 128)
    m.reg_write(0, "TAIL", 5)
    m.packet(0, RawPacket(payload(60, 4), ts=4))
    assert m.state(0) == State.RUNNING and m.head(0) == 5
    assert image_at(m, RING, 16) == rec(4, 60)
    assert image_at(m, BUF + 0x8000, 60) == payload(60, 4)


def test_unaligned_start_4_bytes_below_4k_boundary():
    m = setup(descs=((0x20FFC, 64),))
    data = payload(20)
    m.packet(0, RawPacket(data, ts=7))
    assert image_at(m, 0x20FFC, 20) == data
    assert 0x20FFB not in m.expected_bytes() and 0x21010 not in m.expected_bytes()
    assert covered(m.allowed_ranges(), 0x20FFC, 0x20FFC + 64)
    assert not covered(m.allowed_ranges(), 0x20FF8, 0x20FFC)


@pytest.mark.parametrize("addr,length,cause", [
    (BUF + 2, 64, Cause.DESC_ALIGN),
    (BUF, 66, Cause.DESC_ALIGN),
    (BUF, 0, Cause.DESC_ZERO_LEN),
    ((1 << 40) - 64, 128, Cause.DESC_RANGE),
])
def test_rejected_descriptor_halts_at_head(addr, length, cause):
    m = setup(descs=((BUF, 256), (addr, length)))
    assert m.state(0) == State.RUNNING
    m.packet(0, RawPacket(payload(30), ts=1))
    assert m.state(0) == State.HALTED and m.cause(0) == cause and m.err_index(0) == 1
    assert m.head(0) == 1 and len(m.records(0)) == 1


def test_descriptor_range_on_32_bit_config():
    m = setup(cfg="min", descs=(((1 << 32) - 16, 32),))
    assert m.state(0) == State.HALTED and m.cause(0) == Cause.DESC_RANGE


def test_unowned_descriptor_at_head_halts_at_once():
    m = FdmModel(CFGS["main"])
    m.reg_write(0, "RING_BASE_LO", RING)
    m.desc_write(0, 0, BUF, 64, own=False)
    m.reg_write(0, "TAIL", 1)
    m.reg_write(0, "CTRL", CTRL_ENABLE)
    assert m.state(0) == State.HALTED and m.cause(0) == Cause.DESC_UNOWNED
    assert m.err_index(0) == 0


def test_descriptor_read_error_is_poison_in_order():
    descs = [(BUF + 0x1000 * i, 128) for i in range(4)]
    m = FdmModel(CFGS["main"])
    m.error_range(RING + 32, RING + 48, "DECERR", kind="read")
    m.reg_write(0, "RING_BASE_LO", RING)
    m.reg_write(0, "RING_LOG2", 2)
    for i, (a, n) in enumerate(descs):
        m.desc_write(0, i, a, n)
    m.reg_write(0, "TAIL", 4)
    m.reg_write(0, "CTRL", CTRL_ENABLE)
    m.packet(0, RawPacket(payload(40), ts=1))
    assert m.state(0) == State.RUNNING  # the poison is at index 2, HEAD is 1
    m.packet(0, RawPacket(payload(40), ts=2))
    assert m.state(0) == State.HALTED and m.cause(0) == Cause.RD_DECERR
    assert m.err_index(0) == 2 and m.head(0) == 2
    m.packet(0, RawPacket(payload(40), ts=3))
    assert m.counters(0)["DROP_NODESC"] == 1 and len(m.records(0)) == 2


def test_data_error_halts_and_later_packets_are_uncertain():
    descs = [(BUF + 0x1000 * i, 1024) for i in range(4)]
    m = FdmModel(CFGS["main"])
    m.error_range(BUF + 0x2000 + 256, BUF + 0x2000 + 272, "DECERR")  # middle burst of packet 2
    m.reg_write(0, "RING_BASE_LO", RING)
    m.reg_write(0, "RING_LOG2", 3)
    for i, (a, n) in enumerate(descs):
        m.desc_write(0, i, a, n)
    m.reg_write(0, "TAIL", 4)
    m.reg_write(0, "CTRL", CTRL_ENABLE)
    for i in range(4):
        m.packet(0, RawPacket(payload(1000, i), ts=i))
    assert m.state(0) == State.HALTED and m.cause(0) == Cause.DATA_DECERR
    assert m.err_index(0) == 2 and m.head(0) == 2
    assert [r["index"] for r in m.records(0)] == [0, 1]
    assert m.maybe_records(0) == []  # no record after a data error
    unknown = m.unknown_ranges()
    assert covered(unknown, BUF + 0x2000, BUF + 0x2000 + 1000)
    assert covered(unknown, BUF + 0x3000, BUF + 0x3000 + 1000)
    assert image_at(m, RING + 32, 16) == FdmModel.desc_bytes(BUF + 0x2000, 1024)  # no record
    assert m.counter_bounds(0)["DROP_NODESC"] == (0, 1)


def test_record_error_freezes_head():
    descs = [(BUF + 0x1000 * i, 256) for i in range(3)]
    m = FdmModel(CFGS["main"])
    m.error_range(RING + 16, RING + 32, "SLVERR")  # slot 1
    m.reg_write(0, "RING_BASE_LO", RING)
    m.reg_write(0, "RING_LOG2", 2)
    for i, (a, n) in enumerate(descs):
        m.desc_write(0, i, a, n)
    m.reg_write(0, "TAIL", 3)
    m.reg_write(0, "CTRL", CTRL_ENABLE)
    for i in range(3):
        m.packet(0, RawPacket(payload(100, i), ts=i))
    assert m.cause(0) == Cause.REC_SLVERR and m.err_index(0) == 1 and m.head(0) == 1
    assert image_at(m, BUF + 0x1000, 100) == payload(100, 1)  # its data returned OKAY
    assert covered(m.unknown_ranges(), RING + 16, RING + 48)  # slot 1, and 2 (maybe record)
    assert covered(m.unknown_ranges(), BUF + 0x2000, BUF + 0x2000 + 100)
    assert [r["index"] for r in m.maybe_records(0)] == [2]


def test_stall_policy_waits_for_descriptor():
    m = FdmModel(CFGS["main"])
    m.reg_write(0, "RING_BASE_LO", RING)
    m.reg_write(0, "CTRL", CTRL_ENABLE | CTRL_STALL)
    m.packet(0, RawPacket(payload(80), ts=3))
    assert m.pending(0) == 1 and m.counters(0)["DROP_NODESC"] == 0
    m.desc_write(0, 0, BUF, 256)
    m.reg_write(0, "TAIL", 1)
    assert m.pending(0) == 0 and m.records(0)[0]["ts"] == 3


def test_drop_policy_when_disabled_or_paused():
    m = setup()
    m.reg_write(0, "CTRL", 0)
    assert m.state(0) == State.PAUSED
    m.packet(0, RawPacket(payload(80), proto=True, ts=3))
    assert m.counters(0)["DROP_NODESC"] == 1 and m.counters(0)["PROTO"] == 1
    m.reg_write(0, "CTRL", CTRL_ENABLE)
    assert m.state(0) == State.RUNNING
    m.packet(0, RawPacket(payload(80), ts=4))
    assert m.records(0)[0]["ts"] == 4


def test_flags_travel_to_record():
    m = setup()
    m.packet(0, RawPacket(payload(12), proto=True, keep=True, no_tlast=True, ts=11))
    flags = Flag.PROTO | Flag.KEEP | Flag.NO_TLAST
    assert m.records(0)[0]["flags"] == flags
    assert image_at(m, RING, 16) == rec(11, 12, flags)
    assert m.counters(0) == {"PROTO": 1, "KEEP": 1, "TRUNC": 0, "NO_TLAST": 1,
                             "DROP_NODESC": 0, "DROP_RUNT": 0, "DROP_BEHIND": 0}


def test_ring_overrun():
    m = setup(descs=((BUF, 256),))
    m.packet(0, RawPacket(payload(20), ts=1))
    m.settle(0)
    for i in range(1, 6):
        m.desc_write(0, i, BUF + 0x1000 * i, 256)
    m.reg_write(0, "TAIL", 6)  # TAIL - HEAD = 5 > 4
    assert m.state(0) == State.HALTED and m.cause(0) == Cause.RING_OVERRUN
    assert m.records(0)[0]["index"] == 0  # settled before: stays certain


def test_register_saturation_main():
    m = FdmModel(CFGS["main"])
    assert m.reg_write(0, "MAX_BURST", 5) == (False, 16)
    assert m.reg_write(0, "MAX_BURST", 100) == (False, 96)
    assert m.reg_write(0, "MAX_BURST", 100000) == (False, 2048)
    assert m.reg_write(0, "RUNT_MIN", 0) == (False, 1)
    assert m.reg_write(0, "RUNT_MIN", 99999) == (False, 4064)
    assert m.reg_write(0, "RING_LOG2", 0) == (False, 1)
    assert m.reg_write(0, "RING_LOG2", 16) == (False, 15)
    assert m.reg_write(0, "CTRL", 0) == (False, 1 << 8)  # weight 0 saturates to 1
    assert m.reg_write(0, "CTRL", 15 << 8 | CTRL_STALL) == (False, 15 << 8 | CTRL_STALL)


def test_register_saturation_min():
    m = FdmModel(CFGS["min"])
    assert m.reg_write(1, "MAX_BURST", 4096) == (False, 512)
    assert m.reg_write(1, "MAX_BURST", 4) == (False, 8)
    assert m.reg_write(1, "RUNT_MIN", 5000) == (False, 1008)


def test_err_rules_and_soft_reset():
    m = setup(descs=((BUF, 256), (BUF + 0x1000, 256)))
    assert m.reg_write(0, "RING_BASE_LO", 0x2000)[0] is True
    assert m.reg_write(0, "RING_LOG2", 3)[0] is True
    m.reg_write(0, "CTRL", 0)  # PAUSED: ring registers still refused
    assert m.state(0) == State.PAUSED and m.reg_write(0, "RING_BASE_HI", 1)[0] is True
    m.reg_write(0, "CTRL", CTRL_ENABLE)
    m.packet(0, RawPacket(payload(40), ts=1))
    m.settle(0)
    err, readback = m.reg_write(0, "CTRL", CTRL_SOFT_RESET)
    assert not err and readback & CTRL_SOFT_RESET and m.state(0) == State.DRAINING
    assert m.reg_write(0, "TAIL", 1)[0] is True
    assert m.reg_write(0, "CTRL", CTRL_ENABLE)[0] is True
    m.reset_done(0)
    assert m.state(0) == State.DISABLED and m.head(0) == 0
    assert m.reg_read(0, "TAIL") == 0 and m.reg_read(0, "CTRL") & CTRL_SOFT_RESET == 0
    assert m.reg_write(0, "RING_BASE_LO", 0x2000) == (False, 0x2000)
    assert m.records(0)[0]["index"] == 0  # settled before the reset: certain


def test_soft_reset_under_traffic_makes_inflight_uncertain():
    m = setup(descs=((BUF, 256), (BUF + 0x1000, 256)))
    m.packet(0, RawPacket(payload(40), ts=1))
    m.soft_reset(0, mid_packet=True)
    assert m.records(0) == [] and [r["index"] for r in m.maybe_records(0)] == [0]
    assert covered(m.unknown_ranges(), BUF + 0x1000, BUF + 0x1100)  # fragment, next buffer
    m.packet(0, RawPacket(payload(30), ts=2))  # the fragment's end: discarded
    assert m.counter_bounds(0)["DROP_NODESC"] == (0, 1)
    assert m.state(0) == State.DISABLED and "head" not in m.uncertain(0)


def test_observe_head_keeps_completed_records_certain():
    m = setup(descs=((BUF, 256), (BUF + 0x1000, 256), (BUF + 0x2000, 256)))
    for i in range(3):
        m.packet(0, RawPacket(payload(40, i), ts=i))
    m.observe_head(0, 2)
    m.soft_reset(0)
    assert [r["index"] for r in m.records(0)] == [0, 1]
    assert [r["index"] for r in m.maybe_records(0)] == [2]


def test_index_wraps_modulo_2_16():
    m = setup(log2=1, descs=((BUF, 64),))
    for i in range(70000):
        if i:
            m.desc_write(0, i, BUF, 64)
            m.reg_write(0, "TAIL", (i + 1) & 0xFFFF)
        m.packet(0, RawPacket(b"\x01\x02\x03\x04", ts=i))
    assert m.head(0) == 70000 & 0xFFFF and m.state(0) == State.RUNNING
    assert m.records(0)[-1]["index"] == 69999 & 0xFFFF


def test_runt_min_latched_at_first_beat():
    m = setup(runt_min=16)
    m.reg_write(0, "RUNT_MIN", 512)  # written after the packet's first beat
    m.packet(0, RawPacket(payload(100), ts=1, runt_min=16))
    assert m.counters(0)["DROP_RUNT"] == 0 and m.records(0)[0]["bytes"] == 100


def test_compare_reports_mismatching_bytes():
    m = setup()
    m.packet(0, RawPacket(payload(8), ts=1))
    memory = dict(m.expected_bytes())
    memory[BUF + 3] ^= 0xFF

    def read(addr, n):
        return bytes(memory.get(a, 0) for a in range(addr, addr + n))

    assert m.compare(read) == [(BUF + 3, payload(8)[3], payload(8)[3] ^ 0xFF)]


def test_counters_on_robot_min_second_channel():
    m = FdmModel(CFGS["min"])
    m.reg_write(1, "RING_BASE_LO", RING)
    m.desc_write(1, 0, 0x20FFC, 64)  # 4 bytes below a 4 KiB boundary, 64-bit beats
    m.reg_write(1, "TAIL", 1)
    m.reg_write(1, "CTRL", CTRL_ENABLE)
    m.packet(1, RawPacket(payload(70), no_tlast=True, ts=3))
    assert m.records(1) == [{"index": 0, "ts": 3, "bytes": 64,
                             "flags": Flag.TRUNC | Flag.NO_TLAST}]
    assert m.counters(1)["TRUNC"] == 1 and m.counters(1)["NO_TLAST"] == 1
    assert m.counters(0) == dict.fromkeys(m.counters(0), 0)


# ------------------------------------------------------------------ aresetn

# Ring bases with bits above 31 where the address width has them.
FAR_RING = {"main": 0x12_3456_7800, "min": 0x3456_7800}
WEIGHT = 7
KEPT = {"RING_LOG2": 3, "RUNT_MIN": 24, "IDLE_GAP": 200, "MAX_BURST": 512,
        "IRQ_COUNT": 3, "IRQ_TIME": 40}


def program(m, ch, ring, stall=True, descs=((BUF, 256),)):
    """Every RW register of ch off its reset value, descriptors posted, enabled."""
    assert m.reg_write(ch, "RING_BASE_LO", ring & 0xFFFF_FFFF)[0] is False
    assert m.reg_write(ch, "RING_BASE_HI", ring >> 32)[0] is False
    for name, value in KEPT.items():
        assert m.reg_write(ch, name, value) == (False, value)
    for i, (addr, length, *own) in enumerate(descs):
        m.desc_write(ch, i, addr, length, *own)
    m.reg_write(ch, "TAIL", len(descs))
    m.reg_write(ch, "CTRL", CTRL_ENABLE | (CTRL_STALL if stall else 0) | WEIGHT << 8)


@pytest.mark.parametrize("cfg", ["main", "min"])
def test_block_reset_keeps_control_domain(cfg):
    """aresetn with the channel HALTED, counters, a stalled packet and interrupt state:
    the core's side comes up reset, the control domain keeps all but enable and TAIL."""
    m = FdmModel(CFGS[cfg])
    ch = m.cfg.num_ch - 1
    ring = FAR_RING[cfg]
    program(m, ch, ring, descs=((BUF, 256), (BUF + 0x1000, 256, False)))
    m.irq.write_enable(1 << ch | 1 << (16 + ch))
    m.irq.write_time_pre(9)
    m.packet(ch, RawPacket(payload(10), ts=1))  # below RUNT_MIN 24: runt
    # record 0; HEAD 1 reaches the unowned slot 1 and halts
    m.packet(ch, RawPacket(payload(100), proto=True, ts=2))
    m.irq.head_seen(ch, 1, now=0)               # one completion pending of IRQ_COUNT 3
    m.packet(ch, RawPacket(payload(50), ts=3))  # stall policy, halted: waits
    m.settle(ch)
    assert m.state(ch) == State.HALTED and m.cause(ch) == Cause.DESC_UNOWNED
    assert m.err_index(ch) == 1 and m.head(ch) == 1 and m.pending(ch) == 1
    assert m.counters(ch)["DROP_RUNT"] == 1 and m.counters(ch)["PROTO"] == 1
    assert m.irq.status == 1 << (16 + ch)                    # error bit from the halt

    m.block_reset()

    expected = {
        "CTRL": CTRL_STALL | WEIGHT << 8,   # enable and soft reset clear, stall and weight kept
        "STATUS": 0,                        # DISABLED, cause NONE
        "ERR_INDEX": 0,
        "RING_BASE_LO": ring & 0xFFFF_FFFF,
        "RING_BASE_HI": ring >> 32,
        "RING_LOG2": 3,
        "TAIL": 0,
        "HEAD": 0,
        "RUNT_MIN": 24,
        "IDLE_GAP": 200,
        "MAX_BURST": 512,
        "IRQ_COUNT": 3,
        "IRQ_TIME": 40,
        "CNT_PROTO": 0,
        "CNT_KEEP": 0,
        "CNT_TRUNC": 0,
        "CNT_NO_TLAST": 0,
        "CNT_DROP_NODESC": 0,
        "CNT_DROP_RUNT": 0,
    }
    for name, want in expected.items():
        got = m.reg_read(ch, name)
        assert got == want, f"{name} reads {got:#x} after aresetn, expected {want:#x}"
    assert all(lo == hi == 0 for lo, hi in m.counter_bounds(ch).values())
    assert m.state(ch) == State.DISABLED and m.uncertain(ch) == set()
    assert m.causes(ch) == {Cause.NONE}
    assert m.pending(ch) == 0          # the waiting packet is discarded, counting nothing
    # global registers in the control domain kept
    assert m.irq.enable == 1 << ch | 1 << (16 + ch)
    assert m.irq.time_pre == 9
    assert m.irq.status == 1 << (16 + ch)
    coal = m.irq.chans[ch]
    assert (coal.count, coal.time) == (3, 40)
    assert (coal.last_head, coal.pending, coal.oldest) == (0, 0, None)  # re-baselined
    # memory keeps what was written before
    assert m.records(ch) == [{"index": 0, "ts": 2, "bytes": 100, "flags": Flag.PROTO}]
    assert image_at(m, ring, 16) == rec(2, 100, Flag.PROTO)
    assert image_at(m, BUF, 100) == payload(100)


@pytest.mark.parametrize("before", ["RUNNING", "PAUSED", "HALTED", "DRAINING"])
def test_block_reset_from_every_state(before):
    """Every channel ends DISABLED with HEAD 0 whatever it was doing; ring registers are
    writable again; the other channel keeps its own registers."""
    m = FdmModel(CFGS["min"])
    program(m, 0, RING, descs=((BUF, 256), (BUF + 0x1000, 256)))
    program(m, 1, RING + 0x1000, stall=False, descs=((BUF + 0x8000, 256),))
    m.packet(0, RawPacket(payload(40), ts=1))
    m.settle(0)
    if before == "PAUSED":
        m.reg_write(0, "CTRL", CTRL_STALL | WEIGHT << 8)
    elif before == "HALTED":
        m.reg_write(0, "TAIL", 10)  # TAIL - HEAD = 9 > 8 entries: RING_OVERRUN
    elif before == "DRAINING":
        m.reg_write(0, "CTRL", CTRL_SOFT_RESET | CTRL_STALL | WEIGHT << 8)
    assert m.state(0) == State[before]
    assert m.reg_write(0, "RING_BASE_LO", 0x2000)[0] is True  # refused outside DISABLED

    m.block_reset()

    for ch, ring in ((0, RING), (1, RING + 0x1000)):
        assert m.state(ch) == State.DISABLED and m.head(ch) == 0
        assert m.reg_read(ch, "TAIL") == 0
        assert m.reg_read(ch, "CTRL") & (CTRL_ENABLE | CTRL_SOFT_RESET) == 0
        assert m.reg_read(ch, "RING_BASE_LO") == ring
        assert m.reg_read(ch, "RUNT_MIN") == 24 and m.reg_read(ch, "MAX_BURST") == 512
        assert m.uncertain(ch) == set() and m.cause(ch) == Cause.NONE
    assert m.reg_read(1, "CTRL") == WEIGHT << 8   # drop policy kept as written
    assert m.reg_write(0, "RING_BASE_LO", 0x2000) == (False, 0x2000)
    assert m.reg_write(0, "RING_LOG2", 4) == (False, 4)


def test_block_reset_clears_pending_soft_reset_request():
    """A requested soft reset still draining at aresetn is gone: CTRL.soft_reset reads 0,
    TAIL and enable are accepted, and the channel starts on the kept ring."""
    m = FdmModel(CFGS["main"])
    program(m, 0, RING)
    m.reg_write(0, "CTRL", CTRL_SOFT_RESET | CTRL_STALL)
    assert m.state(0) == State.DRAINING and m.reg_write(0, "TAIL", 1)[0] is True
    m.block_reset()
    assert m.reg_read(0, "CTRL") & CTRL_SOFT_RESET == 0
    m.desc_write(0, 0, BUF + 0x2000, 256)
    assert m.reg_write(0, "TAIL", 1) == (False, 1)
    assert m.reg_write(0, "CTRL", CTRL_ENABLE | CTRL_STALL)[0] is False
    assert m.state(0) == State.RUNNING


def test_kept_registers_act_after_block_reset():
    """Without re-programming: the next descriptor sits in the kept ring, RUNT_MIN still
    makes runts, the stall policy still holds a packet for its descriptor."""
    m = FdmModel(CFGS["main"])
    ring = FAR_RING["main"]
    program(m, 0, ring)
    m.packet(0, RawPacket(payload(100), ts=1))
    m.settle(0)
    m.block_reset()
    slot, _ = m.desc_write(0, 0, BUF + 0x2000, 256)
    assert slot == ring                            # index 0 of the kept ring
    m.reg_write(0, "CTRL", CTRL_ENABLE | CTRL_STALL)
    m.packet(0, RawPacket(payload(80), ts=2))      # no descriptor posted: stall waits
    assert m.pending(0) == 1 and m.counters(0)["DROP_NODESC"] == 0
    m.reg_write(0, "TAIL", 1)
    assert m.pending(0) == 0 and m.head(0) == 1
    assert image_at(m, ring, 16) == rec(2, 80)
    assert image_at(m, BUF + 0x2000, 80) == payload(80)
    m.desc_write(0, 1, BUF + 0x3000, 256)
    m.reg_write(0, "TAIL", 2)
    m.packet(0, RawPacket(payload(23), ts=3))      # below the kept RUNT_MIN 24
    assert m.counters(0)["DROP_RUNT"] == 1 and m.head(0) == 1


def test_block_reset_under_traffic_leaves_inflight_uncertain():
    """A packet not known complete at aresetn may or may not have its data and record in
    memory; HEAD, state and cause are known: 0, DISABLED, NONE."""
    m = setup(descs=((BUF, 256), (BUF + 0x1000, 256)))
    m.packet(0, RawPacket(payload(40, 1), ts=1))
    m.settle(0)
    m.packet(0, RawPacket(payload(60, 2), ts=2))
    m.block_reset()
    assert [r["index"] for r in m.records(0)] == [0]
    assert [r["index"] for r in m.maybe_records(0)] == [1]
    assert covered(m.unknown_ranges(), RING + 16, RING + 32)
    assert covered(m.unknown_ranges(), BUF + 0x1000, BUF + 0x1000 + 60)
    assert image_at(m, BUF, 40) == payload(40, 1)
    assert m.uncertain(0) == set() and m.head_bounds(0) == (0, 0)


def test_block_reset_clears_uncertain_cause():
    """RING_OVERRUN with HEAD not settled leaves HEAD and ERR_INDEX open; after aresetn the
    core's state is reset, so both are known again."""
    m = setup(descs=((BUF, 256),))
    m.packet(0, RawPacket(payload(20), ts=1))
    for i in range(1, 6):
        m.desc_write(0, i, BUF + 0x1000 * i, 256)
    m.reg_write(0, "TAIL", 6)
    assert m.cause(0) == Cause.RING_OVERRUN and {"head", "err_index"} <= m.uncertain(0)
    m.block_reset()
    assert m.uncertain(0) == set() and m.causes(0) == {Cause.NONE}
    assert m.err_index(0) == 0 and m.head(0) == 0


def test_wb_reset_restores_register_defaults():
    """wb_rstn, unlike aresetn, puts the control domain to its reset values; counters
    (stream domain) are kept."""
    m = FdmModel(CFGS["main"])
    program(m, 0, FAR_RING["main"])
    m.packet(0, RawPacket(payload(10), ts=1))   # runt
    m.irq.write_enable(1)
    m.irq.write_time_pre(9)
    m.wb_reset()
    expected = {"CTRL": 1 << 8, "STATUS": 0, "RING_BASE_LO": 0, "RING_BASE_HI": 0,
                "RING_LOG2": 1, "TAIL": 0, "HEAD": 0, "RUNT_MIN": 1, "IDLE_GAP": 0,
                "MAX_BURST": 256, "IRQ_COUNT": 0, "IRQ_TIME": 0, "CNT_DROP_RUNT": 1}
    for name, want in expected.items():
        assert m.reg_read(0, name) == want, f"{name} after wb_rstn"
    assert (m.irq.enable, m.irq.time_pre, m.irq.status) == (0, 0, 0)


@pytest.mark.parametrize("cfg", ["main", "min"])
def test_ring_past_the_top_refused(cfg):
    m = FdmModel(CFGS[cfg])
    top = 1 << CFGS[cfg].addr_bits
    m.reg_write(0, "RING_BASE_LO", (top - 16) & 0xFFFF_FFFF)
    m.reg_write(0, "RING_BASE_HI", (top - 16) >> 32)
    m.reg_write(0, "RING_LOG2", 1)                     # slot 1 would be at the top
    assert m.reg_write(0, "CTRL", CTRL_ENABLE | 0x100) == (True, 0x100)
    assert m.state(0) == State.DISABLED
    m.reg_write(0, "RING_BASE_LO", (top - 32) & 0xFFFF_FFFF)   # ends exactly at the top
    assert m.reg_write(0, "CTRL", CTRL_ENABLE | 0x100) == (False, 0x101)
    assert m.state(0) == State.RUNNING


def test_drop_behind_and_nodesc():
    m = setup(descs=((BUF, 256), (BUF + 0x1000, 256)))
    m.drop_behind(0, RawPacket(payload(20), proto=True, ts=1))  # posted, no token yet
    m.packet(0, RawPacket(payload(30), ts=2))                   # takes index 0
    m.packet(0, RawPacket(payload(40), ts=3))                   # index 1
    m.packet(0, RawPacket(payload(50), ts=4))                   # nothing posted
    assert m.counters(0)["DROP_BEHIND"] == 1 and m.counters(0)["DROP_NODESC"] == 1
    assert m.counters(0)["PROTO"] == 1
    assert [r["ts"] for r in m.records(0)] == [2, 3]
    with pytest.raises(AssertionError):
        m.drop_behind(0, RawPacket(payload(10), ts=5))          # none posted: not behind
    m.desc_write(0, 2, BUF + 0x2000, 256)
    m.reg_write(0, "TAIL", 3)
    m.drop_behind(0, RawPacket(payload(10), ts=6), near_post=True)
    assert m.counter_bounds(0)["DROP_BEHIND"] == (1, 2)
    assert m.counter_bounds(0)["DROP_NODESC"] == (1, 2)


def test_block_reset_kept_pending():
    m = setup()
    m.block_reset(pending=True)
    assert m.reg_write(0, "CTRL", CTRL_ENABLE)[0] is True      # pending: ERR
    assert m.reg_write(0, "TAIL", 1)[0] is True
    m.reset_done(0)
    assert m.reg_write(0, "CTRL", CTRL_ENABLE)[0] is False
    assert m.state(0) == State.RUNNING


def test_irq_count_changed_mid_count():
    """Completions since the last interrupt reach a lowered IRQ_COUNT at the write; a
    raised one waits for more; IRQ_TIME lowered below the wait so far is due at once."""
    irq = IrqModel(2)
    irq.write_count(1, 8)
    irq.head_seen(1, 5, now=100)
    irq.write_count(1, 6)
    assert irq.status == 0 and irq.chans[1].pending == 5
    irq.write_count(1, 5)
    assert irq.status == 1 << 1 and irq.chans[1].pending == 0
    irq.write_status(0xFFFF_FFFF)
    irq.write_count(1, 0)
    irq.write_time_pre(9)                    # a tick every 10 cycles
    irq.write_time(1, 50)
    irq.head_seen(1, 6, now=200)
    assert irq.time_window(1) == (200 + 49 * 10, 200 + 50 * 10)
    irq.write_time(1, 3)
    assert irq.time_window(1) == (220, 230) and irq.advance(1, now=300)
    assert irq.status == 1 << 1


def test_counters_wrap():
    """Counters are 32-bit and wrapping: bounds carried past 2^32 still match."""
    m = FdmModel(CFGS["min"])
    m.counter_deposit(0, "DROP_RUNT", 0xFFFF_FFFE)
    for _ in range(3):
        m.chans[0].cnt["DROP_RUNT"].add()
    lo, hi = m.counter_bounds(0)["DROP_RUNT"]
    assert counter_matches(1, lo, hi) and not counter_matches(0xFFFF_FFFF, lo, hi)
    assert m.reg_read(0, "CNT_DROP_RUNT") == 1
