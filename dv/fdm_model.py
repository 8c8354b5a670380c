"""Fafnir-DMA transaction-level model, written from the specification: fed events in the
order they happen, it predicts memory, completion records, HEAD, state, cause and counters."""
from collections import deque
from dataclasses import dataclass

from fdm_cfg import (CH_REGS, CTRL_ENABLE, CTRL_SOFT_RESET, CTRL_STALL, CTRL_WEIGHT_LSB, DEF_IDLE_GAP,
                     DEF_MAX_BURST, DEF_RING_LOG2, DEF_RUNT_MIN, DEF_WEIGHT, Cause, Flag, State)
from fdm_irq_model import IrqModel

IDX_MASK = 0xFFFF  # ring indices run modulo 2^16
OWN_BIT = 1 << 31
DONE_BIT = 1 << 30
COUNTERS = ("PROTO", "KEEP", "TRUNC", "NO_TLAST", "DROP_NODESC", "DROP_RUNT", "DROP_BEHIND")
PAGE = 4096


@dataclass
class RawPacket:
    """A packet as the input monitor framed it on the raw bus."""
    data: bytes
    proto: bool = False
    keep: bool = False
    no_tlast: bool = False
    ts: int = 0
    runt_min: int = None  # RUNT_MIN latched at the first beat; None: the model's register

    @property
    def flags(self):
        return ((Flag.PROTO if self.proto else 0) | (Flag.KEEP if self.keep else 0)
                | (Flag.NO_TLAST if self.no_tlast else 0))


@dataclass
class Desc:
    addr: int
    length: int
    own: bool
    cause: int  # Cause.NONE when valid, else the reject or read-error cause


class _Image:
    """Sparse byte image; each byte is untouched, known or unknown."""

    def __init__(self):
        self.pages = {}  # page number -> (data bytearray, state bytearray: 0 none, 1 known, 2 unknown)

    def _page(self, num):
        page = self.pages.get(num)
        if page is None:
            page = (bytearray(PAGE), bytearray(PAGE))
            self.pages[num] = page
        return page

    def write(self, addr, data):
        pos = 0
        while pos < len(data):
            num, off = divmod(addr + pos, PAGE)
            n = min(PAGE - off, len(data) - pos)
            page_data, page_state = self._page(num)
            page_data[off:off + n] = data[pos:pos + n]
            page_state[off:off + n] = b"\x01" * n
            pos += n

    def forget(self, lo, hi):
        addr = lo
        while addr < hi:
            num, off = divmod(addr, PAGE)
            n = min(PAGE - off, hi - addr)
            self._page(num)[1][off:off + n] = b"\x02" * n
            addr += n

    def read(self, addr, n):
        """Bytes and whether all of them are known."""
        out, known = bytearray(), True
        for a in range(addr, addr + n):
            page = self.pages.get(a // PAGE)
            if page is None or page[1][a % PAGE] != 1:
                known = False
                out.append(0)
            else:
                out.append(page[0][a % PAGE])
        return bytes(out), known

    def runs(self, state):
        """Maximal runs (lo, hi, data) of bytes in the given state, in address order."""
        runs = []
        for num in sorted(self.pages):
            page_data, page_state = self.pages[num]
            base = num * PAGE
            off = 0
            while off < PAGE:
                start = page_state.find(state, off)
                if start < 0:
                    break
                end = start
                while end < PAGE and page_state[end] == state:
                    end += 1
                lo, hi = base + start, base + end
                if runs and runs[-1][1] == lo:
                    prev = runs.pop()
                    runs.append((prev[0], hi, prev[2] + bytes(page_data[start:end])))
                else:
                    runs.append((lo, hi, bytes(page_data[start:end])))
                off = end
        return runs


class _Bounds:
    """Counter expectation: [lo, hi]; lo == hi when certain."""

    def __init__(self):
        self.lo = 0
        self.hi = 0

    def add(self, certain=True):
        self.hi += 1
        if certain:
            self.lo += 1


class _Chan:
    def __init__(self, cfg):
        self.cfg = cfg
        self.cnt = {k: _Bounds() for k in COUNTERS}
        self.pending = deque()  # stall policy: packets waiting for a descriptor
        self.records = []       # certain records, in index order
        self.maybe_records = [] # records that may or may not be in memory
        self.completions = 0    # OKAY records since the last re-baseline (interrupt coalescing)
        self.cause = Cause.NONE
        self.err_index = 0
        self.alt_causes = set()  # other first causes the timing could produce
        self.regs_default()
        self.restart()

    def regs_default(self):
        self.enable = False
        self.stall = False
        self.weight = DEF_WEIGHT
        self.ring_base = 0
        self.ring_log2 = DEF_RING_LOG2
        self.tail = 0
        self.runt_min = DEF_RUNT_MIN
        self.idle_gap = DEF_IDLE_GAP
        self.max_burst = DEF_MAX_BURST
        self.irq_count = 0
        self.irq_time = 0
        self.sr_pending = False

    def restart(self):
        """Indices, slots and halt tracking as after a soft reset."""
        self.state = State.DISABLED
        self.base = self.ring_base
        self.log2 = self.ring_log2
        # Sequence numbers restart at each reset; ring index = seq mod 2^16.
        self.head = 0          # seq of HEAD as the model expects it
        self.head_floor = 0    # HEAD is known to be at least this
        self.claim = 0         # seq of the descriptor the next packet takes
        self.descs = {}        # seq -> Desc once fetched (cached like the prefetch buffer)
        self.poison = None     # seq of the first poison slot
        self.halt_kind = None  # None, "certain", "data", "rec", "other": how later packets fare
        self.halt_seq = 0
        self.fragment_next = False
        self.inflight = []     # accepted packets since head_floor: dicts, see _accept
        self.uncertain = set()

    @property
    def ring_size(self):
        return 1 << self.log2

    def slot_addr(self, seq, base=None):
        base = self.base if base is None else base
        return base + 16 * (seq & (self.ring_size - 1))

    def tail_seq(self):
        return self.head + ((self.tail - self.head) & IDX_MASK)


class FdmModel:
    """Transaction-level model of the whole block.

    Feed it events in the order they happen: reg_write / desc_write as software does them,
    packet() as the input monitor reports them, error_range() before the traffic it
    affects, resets when they are applied. The model assumes the block keeps up: a packet
    finds a descriptor whenever a valid one has been posted for it, and descriptors are
    fetched after software wrote them (tests post descriptors, then wait, then send). A
    drop policy drop with nothing posted, or not RUNNING, counts DROP_NODESC; a test that
    lets the block fall behind reports its drops with drop_behind().

    Where the outcome depends on timing the test does not control, the model does not
    guess: counters become bounds (counter_bounds), records that may or may not have been
    written are listed by maybe_records() and their slots and buffers are in
    unknown_ranges(), and uncertain(ch) names the expectations that cannot be checked
    exactly ("head", "cause", "err_index", "state"). Calling settle(ch) or observe_head()
    after the test has seen the block idle, before a reset or error, keeps them certain.

    Memory check recipe: bytes of expected_bytes() must match; bytes in unknown_ranges()
    are skipped; every other byte must still hold what the test put there.
    """

    def __init__(self, cfg, flags_count_drops=True):
        """flags_count_drops: PROTO/KEEP/NO_TLAST also count packets dropped for want of
        a descriptor (the specification leaves it open; runts always count)."""
        self.cfg = cfg
        self.flags_count_drops = flags_count_drops  # flag counters count dropped packets too
        self.addr_top = 1 << cfg.addr_bits
        self.chans = [_Chan(cfg) for _ in range(cfg.num_ch)]
        self.image = _Image()
        self.err_ranges = {"write": [], "read": []}
        self.allowed = []
        self.allowed_version = 0  # bumps whenever allowed_ranges() grows
        self.irq = IrqModel(cfg.num_ch)  # coalescing; completions fed as HEAD with times

    # ------------------------------------------------------------------ registers

    def _clamp_ctrl_fields(self, name, value):
        cfg = self.cfg
        if name == "RING_LOG2":
            return min(max(value, 1), 15)
        if name == "RUNT_MIN":
            return min(max(value, 1), cfg.runt_min_limit)
        if name == "MAX_BURST":
            value = min(max(value, cfg.beat_bytes), cfg.max_burst_limit)
            return value - value % cfg.beat_bytes
        if name in ("IDLE_GAP", "IRQ_COUNT", "IRQ_TIME"):
            return value & 0xFFFF  # 16-bit fields
        if name == "RING_BASE_HI":
            return value & ((1 << max(cfg.addr_bits - 32, 0)) - 1)  # bits past the address width read 0
        if name == "TAIL":
            return value & IDX_MASK
        if name == "RING_BASE_LO":
            return value & 0xFFFF_FFF0  # ring is 16-byte aligned
        return value & 0xFFFF_FFFF

    def reg_read(self, ch, name):
        """What a read of CH_REGS name returns (counters: the lower bound)."""
        c = self.chans[ch]
        if name == "CTRL":
            return (int(c.enable) | int(c.stall) << 1 | int(c.sr_pending) << 2
                    | c.weight << CTRL_WEIGHT_LSB)
        if name == "STATUS":
            return int(c.state) | int(c.cause) << 8
        if name == "ERR_INDEX":
            return c.err_index & IDX_MASK
        if name == "RING_BASE_LO":
            return c.ring_base & 0xFFFF_FFFF
        if name == "RING_BASE_HI":
            return c.ring_base >> 32
        if name == "HEAD":
            return c.head & IDX_MASK
        if name.startswith("CNT_"):
            return c.cnt[name[4:]].lo & 0xFFFF_FFFF
        return {"RING_LOG2": c.ring_log2, "TAIL": c.tail, "RUNT_MIN": c.runt_min,
                "IDLE_GAP": c.idle_gap, "MAX_BURST": c.max_burst, "IRQ_COUNT": c.irq_count,
                "IRQ_TIME": c.irq_time}[name]

    def reg_write(self, ch, name, value):
        """Software write of CH_REGS name. Returns (err, readback).

        ERR: ring registers unless DISABLED; CTRL with enable set, and TAIL, while a soft
        reset is pending; CTRL with enable set while DISABLED when the ring passes the top
        of the address space (base + 16 x 2^RING_LOG2 > 2^AddrBits). An ERR write changes
        nothing. Writes to read-only registers are
        ignored without ERR (an assumption: the specification only names unmapped
        addresses). A CTRL write with soft reset set starts a soft reset that stays pending
        until reset_done(ch); enable in the same write is ignored.
        """
        c = self.chans[ch]
        if name not in CH_REGS:
            raise KeyError(name)
        if name in ("RING_BASE_LO", "RING_BASE_HI", "RING_LOG2") and c.state != State.DISABLED:
            return True, self.reg_read(ch, name)
        if name == "TAIL" and c.sr_pending:
            return True, self.reg_read(ch, name)
        if name == "CTRL":
            if c.sr_pending and value & CTRL_ENABLE:
                return True, self.reg_read(ch, name)
            if (value & CTRL_ENABLE and not value & CTRL_SOFT_RESET and c.state == State.DISABLED
                    and c.ring_base + 16 * (1 << c.ring_log2) > self.addr_top):
                return True, self.reg_read(ch, name)   # the ring would wrap past the top
            c.stall = bool(value & CTRL_STALL)
            c.weight = min(max((value >> CTRL_WEIGHT_LSB) & 0xF, 1), 15)
            if value & CTRL_SOFT_RESET:
                self._soft_reset_start(ch)
            else:
                self._set_enable(ch, bool(value & CTRL_ENABLE))
            self._service_pending(ch)
            return False, self.reg_read(ch, name)
        if name in ("STATUS", "ERR_INDEX", "HEAD") or name.startswith("CNT_"):
            return False, self.reg_read(ch, name)
        value = self._clamp_ctrl_fields(name, value)
        if name == "RING_BASE_LO":
            c.ring_base = (c.ring_base & ~0xFFFF_FFFF) | value
        elif name == "RING_BASE_HI":
            c.ring_base = (c.ring_base & 0xFFFF_FFFF) | value << 32
        elif name in ("IRQ_COUNT", "IRQ_TIME"):
            setattr(c, name.lower(), value)
            if name == "IRQ_COUNT":
                self.irq.write_count(ch, value)
            else:
                self.irq.write_time(ch, value)
        elif name == "TAIL":
            old_tail_seq = c.tail_seq()
            c.tail = value
            self._posted(ch, old_tail_seq)
            self._check_overrun(ch)
            self._service_pending(ch)
            self._advance(ch)
        else:
            setattr(c, name.lower(), value)
        return False, self.reg_read(ch, name)

    def _set_enable(self, ch, enable):
        c = self.chans[ch]
        c.enable = enable
        if enable and c.state == State.DISABLED:
            c.state = State.RUNNING
            c.base, c.log2 = c.ring_base, c.ring_log2  # latched at start
            c.cause, c.err_index, c.alt_causes = Cause.NONE, 0, set()
            c.uncertain = set()
            self._posted(ch, c.claim)
            self._check_overrun(ch)
            self._advance(ch)
        elif enable and c.state == State.PAUSED:
            c.state = State.RUNNING
            self._advance(ch)
        elif not enable and c.state == State.RUNNING:
            c.state = State.PAUSED

    # ------------------------------------------------------------------ descriptors

    @staticmethod
    def desc_bytes(addr, length, own=True):
        """The 16 bytes software writes for a descriptor."""
        flags = OWN_BIT if own else 0
        return (addr.to_bytes(8, "little") + length.to_bytes(4, "little")
                + flags.to_bytes(4, "little"))

    @staticmethod
    def record_bytes(ts, nbytes, flags):
        return (ts.to_bytes(8, "little") + nbytes.to_bytes(4, "little")
                + (DONE_BIT | flags).to_bytes(4, "little"))

    def slot_addr(self, ch, index):
        """Memory address of ring slot `index`: latched base once started, else RING_BASE."""
        c = self.chans[ch]
        if c.state == State.DISABLED:
            return c.ring_base + 16 * (index & ((1 << c.ring_log2) - 1))
        return c.slot_addr(index)

    def desc_write(self, ch, index, addr, length, own=True):
        """Software wrote a descriptor at ring index `index` (the test writes the same bytes
        to memory at slot_addr(ch, index)). Returns (slot address, bytes)."""
        data = self.desc_bytes(addr, length, own)
        slot = self.slot_addr(ch, index)
        self.image.write(slot, data)
        c = self.chans[ch]
        # Software reuses the slot: its record is gone. Only the last ring's worth of
        # records can still sit in a slot.
        size = 1 << c.ring_log2
        for rec in c.records[-size:] + c.maybe_records[-size:]:
            if self.slot_addr(ch, rec["index"]) == slot:
                rec["overwritten"] = True
        if c.state != State.DISABLED:
            seq = self._seq(c, index)
            if c.claim <= seq < c.tail_seq():
                self._allow_desc(ch, seq)
        return slot, data

    def _seq(self, c, index):
        """Sequence number of ring index `index` at or after HEAD."""
        return c.head + ((index - c.head) & IDX_MASK)

    def _parse_desc(self, ch, seq):
        """Descriptor at seq as the block would fetch it now (not cached)."""
        c = self.chans[ch]
        slot = c.slot_addr(seq)
        resp = self._err_resp("read", slot, slot + 16)
        if resp:
            cause = {"SLVERR": Cause.RD_SLVERR, "DECERR": Cause.RD_DECERR,
                     "RLAST": Cause.RD_LAST}[resp]
            return Desc(0, 0, False, cause)
        raw, known = self.image.read(slot, 16)
        if not known:
            raise ValueError(f"ch{ch} ring index {seq & IDX_MASK}: slot content is not known "
                             "(written by a packet of uncertain fate); rewrite the descriptor")
        addr = int.from_bytes(raw[0:8], "little")
        length = int.from_bytes(raw[8:12], "little")
        own = bool(int.from_bytes(raw[12:16], "little") & OWN_BIT)
        if not own:
            cause = Cause.DESC_UNOWNED
        elif length == 0:
            cause = Cause.DESC_ZERO_LEN
        elif addr % 4 or length % 4:
            cause = Cause.DESC_ALIGN
        elif addr + length > self.addr_top:
            cause = Cause.DESC_RANGE
        else:
            cause = Cause.NONE
        return Desc(addr, length, own, cause)

    def _desc(self, ch, seq):
        """Descriptor at seq, fetched once and then kept, as the prefetch buffer does."""
        c = self.chans[ch]
        if seq not in c.descs:
            c.descs[seq] = self._parse_desc(ch, seq)
            if c.descs[seq].cause != Cause.NONE and c.poison is None:
                c.poison = seq  # fetching stops here
        return c.descs[seq]

    def _allow_desc(self, ch, seq):
        c = self.chans[ch]
        try:
            d = self._parse_desc(ch, seq)
        except ValueError:
            return
        if d.cause == Cause.NONE:
            slot = c.slot_addr(seq)
            self.allowed += [(d.addr, d.addr + d.length), (slot, slot + 16)]
            self.allowed_version += 1

    def _posted(self, ch, from_seq):
        """Descriptors in [from_seq, TAIL) are posted: their buffers may be written."""
        c = self.chans[ch]
        if c.state == State.DISABLED:
            return
        for seq in range(max(from_seq, c.claim), c.tail_seq()):
            self._allow_desc(ch, seq)

    # ------------------------------------------------------------------ errors

    def error_range(self, lo, hi, resp, kind="write"):
        """Memory answers resp ("SLVERR"/"DECERR") for any write burst (kind "write") or
        descriptor read (kind "read") overlapping [lo, hi). Applies to later events.
        "RLAST" (reads only): RLAST on the wrong beat."""
        assert resp in ("SLVERR", "DECERR") or resp == "RLAST" and kind == "read"
        assert kind in ("write", "read")
        self.err_ranges[kind].append((lo, hi, resp))

    def _err_resp(self, kind, lo, hi):
        for elo, ehi, resp in self.err_ranges[kind]:
            if lo < ehi and elo < hi:
                return resp
        return None

    def _halt(self, ch, cause, seq, kind):
        c = self.chans[ch]
        if c.state == State.DRAINING:
            return
        if c.cause == Cause.NONE:
            c.cause, c.err_index = cause, seq & IDX_MASK
        if c.state != State.HALTED:
            self.irq.halted(ch)
        c.state = State.HALTED
        if c.halt_kind is None:
            c.halt_kind, c.halt_seq = kind, seq

    def _check_overrun(self, ch):
        c = self.chans[ch]
        if c.state not in (State.RUNNING, State.PAUSED):
            return
        if ((c.tail - c.head) & IDX_MASK) > c.ring_size:
            # HEAD may lag the model: packets not known complete may lose their records
            self._make_uncertain(ch)
            self._halt(ch, Cause.RING_OVERRUN, c.head, "other")
            c.uncertain.add("err_index")  # the specification does not say which index
        elif ((c.tail - c.head_floor) & IDX_MASK) > c.ring_size:
            c.uncertain |= {"state", "cause", "err_index"}

    # ------------------------------------------------------------------ packets

    def packet(self, ch, pkt):
        """A packet as the input monitor saw it end on the raw bus."""
        c = self.chans[ch]
        if c.fragment_next:
            # the packet open at a soft reset: discarded to its end, no record
            c.fragment_next = False
            self._count_flags(c, pkt, False)
            for name in ("DROP_NODESC", "DROP_RUNT", "DROP_BEHIND"):
                c.cnt[name].add(False)
            return
        if c.pending:
            c.pending.append(pkt)  # stall: it waits behind the one already waiting
            return
        if not self._try_packet(ch, pkt):
            if c.stall:
                c.pending.append(pkt)
            else:
                c.cnt["DROP_NODESC"].add()
                if self.flags_count_drops:
                    self._count_flags(c, pkt, True)

    def drop_behind(self, ch, pkt, near_post=False):
        """The block dropped pkt (drop policy) for want of a token while descriptors were
        posted beyond the tokens it had handed to the ingress: the model's keeps-up
        assumption does not hold, and the test has seen which packet it was. It counts
        DROP_BEHIND; the descriptor waits for the next packet. near_post: the drop came
        within a transfer of a TAIL write or a fetch, where the stream side may still
        have seen none posted, so it counts DROP_BEHIND or DROP_NODESC."""
        c = self.chans[ch]
        assert c.state == State.RUNNING and not c.stall and not c.pending, \
            f"ch{ch}: a drop behind needs a RUNNING channel under the drop policy"
        assert c.claim < c.tail_seq(), f"ch{ch}: nothing posted, so no drop behind"
        if near_post:
            c.cnt["DROP_BEHIND"].add(False)
            c.cnt["DROP_NODESC"].add(False)
        else:
            c.cnt["DROP_BEHIND"].add()
        if self.flags_count_drops:
            self._count_flags(c, pkt, True)

    @staticmethod
    def _count_flags(c, pkt, certain):
        for flag, name in ((pkt.proto, "PROTO"), (pkt.keep, "KEEP"), (pkt.no_tlast, "NO_TLAST")):
            if flag:
                c.cnt[name].add(certain)

    def _try_packet(self, ch, pkt):
        """Handle pkt if it can have a descriptor; False when it certainly has none."""
        c = self.chans[ch]
        if c.state not in (State.RUNNING, State.HALTED) or c.halt_kind in (None, "certain") \
                and c.state == State.HALTED:
            return False
        seq = c.claim
        if seq >= c.tail_seq() or seq - c.head >= c.ring_size:
            return False
        desc = self._desc(ch, seq)
        if desc.cause != Cause.NONE:
            self._advance(ch)
            return False
        maybe = c.halt_kind is not None  # an error halt is on its way
        # Under the stall policy a packet the monitor saw end had a token; under drop
        # policy it may have been dropped by the halted channel instead.
        maybe_drop = maybe and not c.stall
        if maybe_drop:
            c.cnt["DROP_NODESC"].add(False)
        self._count_flags(c, pkt, not maybe_drop or self.flags_count_drops)
        nbytes = len(pkt.data)
        runt_min = c.runt_min if pkt.runt_min is None else pkt.runt_min
        trunc = nbytes > desc.length
        if trunc:
            c.cnt["TRUNC"].add(not maybe_drop)  # a runt longer than its buffer counts it too
        # RUNT_MIN against every kept byte the packet brought, truncated ones included
        if nbytes == 0 or nbytes < runt_min:
            c.cnt["DROP_RUNT"].add(not maybe_drop)
            return True  # keeps its descriptor
        n = min(nbytes, desc.length)
        flags = pkt.flags | (Flag.TRUNC if trunc else 0)
        c.claim += 1
        self._accept(ch, seq, desc, pkt.data[:n], flags, pkt.ts, maybe)
        return True

    def _accept(self, ch, seq, desc, data, flags, ts, maybe):
        c = self.chans[ch]
        slot = c.slot_addr(seq)
        n = len(data)
        rec = {"index": seq & IDX_MASK, "ts": ts, "bytes": n, "flags": flags}
        span_lo = desc.addr - desc.addr % self.cfg.beat_bytes
        span_hi = -(-(desc.addr + n) // self.cfg.beat_bytes) * self.cfg.beat_bytes
        if maybe:
            self.image.forget(desc.addr, desc.addr + n)
            if c.halt_kind != "data":  # after a data error no later record is written
                c.maybe_records.append(rec)
                self.image.forget(slot, slot + 16)
            if c.halt_kind == "rec" and seq - c.halt_seq <= self.cfg.prefetch:
                data_err = self._err_resp("write", span_lo, span_hi)
                if data_err:  # its B may beat the record's B
                    c.alt_causes.add(Cause.DATA_SLVERR if data_err == "SLVERR"
                                     else Cause.DATA_DECERR)
                    c.uncertain |= {"cause", "err_index"}
            return
        data_err = self._err_resp("write", span_lo, span_hi)
        if data_err:
            self.image.forget(desc.addr, desc.addr + n)
            self._halt(ch, Cause.DATA_SLVERR if data_err == "SLVERR" else Cause.DATA_DECERR,
                       seq, "data")
            return
        self.image.write(desc.addr, data)
        entry = {"seq": seq, "desc": desc, "rec": rec, "slot": slot}
        rec_err = self._err_resp("write", slot, slot + 16)
        if rec_err:
            self.image.forget(slot, slot + 16)
            self._halt(ch, Cause.REC_SLVERR if rec_err == "SLVERR" else Cause.REC_DECERR,
                       seq, "rec")
            return
        self.image.write(slot, self.record_bytes(ts, n, flags))
        c.records.append(rec)
        c.inflight.append(entry)
        if c.head == seq:
            c.head += 1
            self._on_complete(ch)
        self._advance(ch)

    def _advance(self, ch):
        """An idle channel fetches the slot at HEAD; poison there halts it."""
        c = self.chans[ch]
        if c.state not in (State.RUNNING, State.PAUSED) or c.halt_kind is not None:
            return
        if c.claim == c.head and c.head < c.tail_seq() and c.state == State.RUNNING:
            self._desc(ch, c.head)
        if c.poison is not None and c.head == c.poison:
            self._halt(ch, c.descs[c.poison].cause, c.poison, "certain")

    def _service_pending(self, ch):
        c = self.chans[ch]
        while c.pending and self._try_packet(ch, c.pending[0]):
            c.pending.popleft()

    def _on_complete(self, ch):
        """HEAD advanced by one: hook for interrupt coalescing by count and time."""
        self.chans[ch].completions += 1

    # ------------------------------------------------------------------ resets

    def settle(self, ch=None):
        """The test has seen the block idle: every packet fed so far has completed."""
        for i in range(self.cfg.num_ch) if ch is None else [ch]:
            c = self.chans[i]
            c.head_floor = c.head
            c.inflight = []

    def observe_head(self, ch, head):
        """The test read HEAD = head: packets before it are complete."""
        c = self.chans[ch]
        seq = c.head - ((c.head - head) & IDX_MASK)
        if seq > c.head_floor:
            c.head_floor = seq
            c.inflight = [e for e in c.inflight if e["seq"] >= seq]

    def _make_uncertain(self, ch):
        """Packets not known complete may or may not get their records now."""
        c = self.chans[ch]
        moved = {id(e["rec"]) for e in c.inflight}
        c.records = [r for r in c.records if id(r) not in moved]
        for e in c.inflight:
            c.maybe_records.append(e["rec"])
            self.image.forget(e["slot"], e["slot"] + 16)
            self.image.forget(e["desc"].addr, e["desc"].addr + e["rec"]["bytes"])
        if c.inflight:
            c.uncertain.add("head")
        c.inflight = []

    def _soft_reset_start(self, ch, mid_packet=False):
        c = self.chans[ch]
        self._make_uncertain(ch)
        has_token = c.state == State.RUNNING or (c.state == State.HALTED
                                                 and c.halt_kind not in (None, "certain"))
        if mid_packet and has_token and c.claim < c.tail_seq():
            try:  # the open packet holds the next descriptor: its fragment may be in memory
                d = self._desc(ch, c.claim)
                if d.cause == Cause.NONE:
                    self.image.forget(d.addr, d.addr + d.length)
            except ValueError:
                pass
        c.sr_pending = True
        c.enable = False
        c.state = State.DRAINING
        c.fragment_next = mid_packet

    def reset_done(self, ch):
        """The soft reset finished (CTRL.soft_reset reads 0): DISABLED, HEAD = TAIL = 0."""
        c = self.chans[ch]
        c.sr_pending = False
        c.tail = 0
        uncertain = c.uncertain & {"cause", "err_index"}  # readable until the next start
        fragment_next = c.fragment_next
        c.restart()
        c.uncertain, c.fragment_next = uncertain, fragment_next
        c.completions = 0  # the coalescer re-baselines
        self.irq.rebaseline(ch)

    def soft_reset_request(self, ch, mid_packet=False):
        """CTRL.soft_reset was written (other CTRL fields unchanged); call reset_done(ch)
        once it reads 0. mid_packet: as for soft_reset()."""
        self._soft_reset_start(ch, mid_packet)

    def soft_reset(self, ch, mid_packet=False):
        """Soft reset of ch, start to finish. mid_packet: a packet was open at the ingress;
        the next packet() on ch is its fragment (discarded, no record)."""
        self._soft_reset_start(ch, mid_packet)
        self.reset_done(ch)

    def stream_reset(self, ch, mid_packet=False):
        """s_rstn pulse: framing reset and a soft reset. The monitor drops the open packet
        (mid_packet: one was open; its fragment may be in memory); the rest of it is a new
        packet to the ingress."""
        self._soft_reset_start(ch, mid_packet)
        self.chans[ch].fragment_next = False
        self.reset_done(ch)

    def wb_reset(self, mid_packet=()):
        """wb_rstn pulse: registers to defaults and a soft reset of every channel.
        mid_packet: channels with a packet open at the ingress (framing is kept, so the
        next packet() on each is its fragment)."""
        for ch, c in enumerate(self.chans):
            self._soft_reset_start(ch, ch in mid_packet)
            c.regs_default()
            self.reset_done(ch)
        self.irq.reset()

    def block_reset(self, pending=False):
        """aresetn: the core comes up with every channel DISABLED and HEAD, cause, ERR_INDEX
        and counters 0; the control domain clears only enable, TAIL and the soft-reset
        request and re-baselines the coalescer, as software sees it once CTRL.soft_reset
        reads 0 again. Writes in flight may or may not have landed. Packets open or waiting
        at the ingress are discarded and count nothing; the caller keeps the open one from
        packet(). pending: the caller writes before CTRL.soft_reset reads 0 again, so the
        soft reset stays pending (enable and TAIL writes get ERR) until reset_done(ch)."""
        for ch, c in enumerate(self.chans):
            self._soft_reset_start(ch)
            c.pending.clear()
            self.reset_done(ch)
            c.sr_pending = pending
            c.cnt = {k: _Bounds() for k in COUNTERS}
            c.cause, c.err_index, c.alt_causes = Cause.NONE, 0, set()
            c.uncertain = set()  # the core's state is reset, so known again

    # ------------------------------------------------------------------ results

    def expected_bytes(self):
        """addr -> byte for every byte that must be in memory."""
        out = {}
        for lo, _, data in self.image.runs(1):
            for i, b in enumerate(data):
                out[lo + i] = b
        return out

    def expected_runs(self):
        """The same as expected_bytes() as (addr, bytes) runs, cheaper to compare."""
        return [(lo, data) for lo, _, data in self.image.runs(1)]

    def unknown_ranges(self):
        """(lo, hi) ranges whose content cannot be predicted."""
        return [(lo, hi) for lo, hi, _ in self.image.runs(2)]

    def allowed_ranges(self):
        """Every byte the block may ever write: posted buffers and their ring slots."""
        return merge_ranges(self.allowed)

    def compare(self, read):
        """Check memory through read(addr, n) -> bytes; returns [(addr, expected, actual)]."""
        bad = []
        for addr, data in self.expected_runs():
            actual = read(addr, len(data))
            if actual != data:
                bad += [(addr + i, e, a) for i, (e, a) in enumerate(zip(data, actual)) if e != a]
        return bad

    def records(self, ch):
        """Records certain to be written: dicts {index, ts, bytes, flags}, in index order."""
        return list(self.chans[ch].records)

    def maybe_records(self, ch):
        """Records whose writing depends on timing (their slot is in unknown_ranges())."""
        return list(self.chans[ch].maybe_records)

    def head(self, ch):
        return self.chans[ch].head & IDX_MASK

    def head_bounds(self, ch):
        c = self.chans[ch]
        lo = c.head_floor if "head" in c.uncertain else c.head
        return lo & IDX_MASK, c.head & IDX_MASK

    def state(self, ch):
        return self.chans[ch].state

    def cause(self, ch):
        return self.chans[ch].cause

    def causes(self, ch):
        """Every first cause the timing allows."""
        c = self.chans[ch]
        return {c.cause} | c.alt_causes

    def err_index(self, ch):
        return self.chans[ch].err_index

    def counters(self, ch):
        """Counter expectations; the lower bound where uncertain (see counter_bounds)."""
        return {k: b.lo for k, b in self.chans[ch].cnt.items()}

    def counter_bounds(self, ch):
        """{name: (lo, hi)}; the counters are 32-bit and wrap, so a read value v matches
        when (v - lo) mod 2^32 <= hi - lo (counter_matches)."""
        return {k: (b.lo, b.hi) for k, b in self.chans[ch].cnt.items()}

    def counter_deposit(self, ch, name, value):
        """The testbench forced counter name to value (backdoor): count on from there."""
        b = self.chans[ch].cnt[name]
        b.lo = b.hi = value

    def index_deposit(self, ch, index):
        """The testbench forced the core's ring indices of a DISABLED, idle channel to
        index (backdoor): HEAD and the next descriptor count on from there."""
        c = self.chans[ch]
        assert c.state == State.DISABLED and not c.inflight and not c.pending
        c.head = c.head_floor = c.claim = index
        c.descs = {}

    def uncertain(self, ch):
        """Names of expectations the model cannot give exactly: subset of
        {"head", "cause", "err_index", "state"}; counters: see counter_bounds."""
        return set(self.chans[ch].uncertain)

    def pending(self, ch):
        """Packets waiting for a descriptor under the stall policy."""
        return len(self.chans[ch].pending)


def merge_ranges(ranges):
    out = []
    for lo, hi in sorted(ranges):
        if out and lo <= out[-1][1]:
            out[-1] = (out[-1][0], max(out[-1][1], hi))
        else:
            out.append((lo, hi))
    return out


def counter_matches(value, lo, hi):
    return (value - lo) % (1 << 32) <= hi - lo
