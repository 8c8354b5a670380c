"""AXI4 memory for the DMA master port: cocotbext-axi AxiRam behind a wrapper that adds
response latency, READY back-pressure, error responses on chosen ranges, master-side
protocol and containment checks, and event logs for the measurements."""
import bisect
import heapq
import logging
import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiRam

RESP = {"OKAY": 0, "SLVERR": 2, "DECERR": 3}
RESP_NAME = {2: "slverr", 3: "decerr"}
PIPE = 2  # cycles AxiRam and its B/R source add on their own


def _int(value):
    try:
        return int(value)
    except ValueError:  # X or Z
        return -1


class _Delay:
    """Stands in for AxiRam's B or R source: holds each response for a random latency,
    keeps same-ID order, lets different IDs overtake each other."""

    def __init__(self, mem, out, kind):
        self.mem = mem
        self.out = out
        self.kind = kind
        self.heap = []
        self.seq = 0
        self.last_due = {}
        self.bursts = 0    # B: responses emitted; R: bursts emitted, since reset
        self.burst_due = None
        self.beat = 0      # R: beat number within the current burst

    def __getattr__(self, name):
        return getattr(self.out, name)  # _transaction_obj and the like come from the source

    def clear(self):
        self.heap.clear()
        self.last_due.clear()
        self.bursts = 0
        self.burst_due = None
        self.beat = 0
        self.out.clear()

    async def send(self, item):
        mem = self.mem
        if self.kind == "b":
            ident = int(item.bid)
            due = mem.cycle + mem.rng.randint(*mem.b_latency) - PIPE
            index = self.bursts
            beat = 0
            self.bursts += 1
        else:
            ident = int(item.rid)
            if self.burst_due is None:  # first beat of a burst
                self.burst_due = mem.cycle + mem.rng.randint(*mem.r_latency) - PIPE
            due = self.burst_due
            index = self.bursts
            beat = self.beat
            self.beat += 1
            if item.rlast:
                self.bursts += 1
                self.burst_due = None
                self.beat = 0
        due = max(due, self.last_due.get(ident, 0))
        self.last_due[ident] = due
        heapq.heappush(self.heap, (due, self.seq, index, beat, item))
        self.seq += 1

    def release(self, cycle):
        mem = self.mem
        while self.heap and self.heap[0][0] <= cycle:
            _, _, index, beat, item = heapq.heappop(self.heap)
            if self.kind == "b":
                resp = mem._error_resp("write", mem._aw_since_reset[index])
                if resp:
                    item.bresp = resp
                    mem._count_fault(f"b_{RESP_NAME[resp]}")
            else:
                burst = mem._ar_since_reset[index]
                resp = mem._error_resp("read", burst)
                if resp:
                    item.rresp = resp
                    if item.rlast:
                        mem._count_fault(f"r_{RESP_NAME[resp]}")
                mem._corrupt_rlast(burst, beat, item)
            self.out.send_nowait(item)


class _GatedReady:
    """Stands in for AWREADY in AxiRam's AW sink: the sink's own ready (queue room, pauses)
    reaches the pin only while the memory's W backlog is under its limit."""

    def __init__(self, pin):
        self.pin = pin
        self.want = 0
        self.open = True

    @property
    def value(self):
        return self.pin.value

    @value.setter
    def value(self, value):
        self.want = int(value)
        self.drive()

    def setimmediatevalue(self, value):
        self.want = int(value)
        self.pin.setimmediatevalue(int(self.want and self.open))

    def drive(self):
        self.pin.value = int(self.want and self.open)


class _RInterleave:
    """Optional stage after the R delay: holds whole read bursts and sends the beats of
    two IDs' bursts alternately (a0 b0 a1 b1 ...); a burst with no partner of another ID
    within `hold` cycles goes out alone. Bursts end at RLAST, so not for corrupt_rlast."""

    def __init__(self, out, hold):
        self.out = out
        self.hold = hold
        self.open = {}     # id -> beats of the burst being collected
        self.ready = []    # [cycle complete, id, beats], oldest first
        self.cycle = 0
        self.pairs = 0     # burst pairs sent with their beats alternating
        self.alone = 0

    def __getattr__(self, name):
        return getattr(self.out, name)

    def clear(self):
        self.open.clear()
        self.ready.clear()
        self.out.clear()

    def send_nowait(self, item):
        ident = int(item.rid)
        self.open.setdefault(ident, []).append(item)
        if item.rlast:
            self.ready.append([self.cycle, ident, self.open.pop(ident)])

    def tick(self, cycle):
        self.cycle = cycle
        while self.ready:
            first = self.ready[0]
            # oldest burst of another ID; bursts of one ID keep their order
            partner = next((b for b in self.ready[1:] if b[1] != first[1]), None)
            if partner is None:
                if cycle - first[0] < self.hold:
                    return
                self.ready.pop(0)
                for item in first[2]:
                    self.out.send_nowait(item)
                self.alone += 1
                continue
            self.ready.remove(first)
            self.ready.remove(partner)
            a, b = first[2], partner[2]
            for k in range(max(len(a), len(b))):
                for beats in (a, b):
                    if k < len(beats):
                        self.out.send_nowait(beats[k])
            if min(len(a), len(b)) > 1:
                self.pairs += 1


class FdmMemory:
    """AxiRam on the m_axi_* port with latency, back-pressure, errors and checks.

    Addresses alias modulo `size` in the RAM (robot-main's 40-bit buffers map into a small
    RAM; keep buffers distinct modulo size); checks, error ranges and allowed ranges use
    the full bus address. B latency counts aclk cycles from the last W handshake to the B
    handshake, R latency from the AR handshake to the first R handshake (BREADY/RREADY
    high), to within a cycle; the least is 2.

    Logs (lists of dicts, cycles counted on aclk since start):
      aw_log  {cycle_valid, cycle, id, addr, len, w_first, w_last}
      b_log   {cycle, id, resp, aw}   aw: index into aw_log answered (same-ID order)
      ar_log  {cycle_valid, cycle, id, addr, len}
    aw_backlog (set_aw_backlog): AWREADY is high only while fewer than that many accepted
    AWs wait for their last W beat, as a memory with an AW queue that W drains does.
    Counters: max_in_flight (AW handshakes minus B handshakes), w_beats, w_stall (WVALID
    and not WREADY), w_bubble (no WVALID while an accepted AW still owes W beats).
    violations: list of strings; outside: bytes written outside allowed ranges;
    w_unmatched(): W beats without an AW, AWs without all their W beats.
    faults: error responses and RLAST corruptions actually returned, by kind."""

    def __init__(self, dut, cfg, clock, reset, seed=0, size=16 << 20, prefix="m_axi"):
        self.cfg = cfg
        self.clock = clock
        self.reset = reset
        self.size = size
        self.beat = cfg.beat_bytes
        self.rng = random.Random(seed)
        self.ram = AxiRam(AxiBus.from_prefix(dut, prefix), clock, reset,
                          reset_active_level=False, size=size)
        wr, rd = self.ram.write_if, self.ram.read_if
        for log in (wr.log, rd.log, wr.aw_channel.log, wr.w_channel.log, wr.b_channel.log,
                    rd.ar_channel.log, rd.r_channel.log):
            log.setLevel(logging.WARNING)  # AxiRam logs every burst at INFO
        wr.aw_channel.queue_occupancy_limit = 8
        wr.b_channel.queue_occupancy_limit = -1
        rd.r_channel.queue_occupancy_limit = -1
        self._b = _Delay(self, wr.b_channel, "b")
        self._r = _Delay(self, rd.r_channel, "r")
        wr.b_channel = self._b  # AxiRam sends its responses through the delay stages
        rd.r_channel = self._r

        sig = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "awid", "awaddr", "awlen", "awsize", "awburst", "awvalid", "awready",
            "wdata", "wstrb", "wlast", "wvalid", "wready", "bid", "bresp", "bvalid", "bready",
            "arid", "araddr", "arlen", "arsize", "arburst", "arvalid", "arready",
            "rvalid", "rready")}
        self.sig = sig
        self.b_latency = (1, 1)
        self.r_latency = (1, 1)
        self.err_ranges = {"write": [], "read": []}
        self.rlast_ranges = []  # [lo, hi, mode, bursts left or None]
        self.faults = {}
        self._allowed = None
        self._allowed_lo = []
        self._allowed_hi = []
        self.aw_backlog = None
        self._aw_gate = None

        self.cycle = 0
        self.aw_log = []
        self.b_log = []
        self.ar_log = []
        self.violations = []
        self.outside = 0
        self.outside_log = []   # (cycle, lo, hi, awid) of writes not inside allowed ranges
        self.written = []       # (lo, hi) of every strobed run, for a final check
        self.max_in_flight = 0
        self.max_aw_backlog = 0   # most accepted AWs waiting for their last W, this AW counted
        self.in_flight = 0
        self.w_beats = 0
        self.w_stall = 0
        self.w_bubble = 0
        self._reset_logs()
        self._task = cocotb.start_soon(self._run())

    # ------------------------------------------------------------------ configuration

    def set_latency(self, b=None, r=None):
        """(min, max) aclk cycles for B and R."""
        if b is not None:
            self.b_latency = (max(1, b[0]), max(1, b[0], b[1]))
        if r is not None:
            self.r_latency = (max(1, r[0]), max(1, r[0], r[1]))

    def set_backpressure(self, aw=0.0, w=0.0, ar=0.0):
        """Probability per cycle that AWREADY, WREADY, ARREADY are held low."""
        channels = (self.ram.write_if.aw_channel, self.ram.write_if.w_channel,
                    self.ram.read_if.ar_channel)
        for channel, prob in zip(channels, (aw, w, ar)):
            if prob > 0:
                channel.set_pause_generator(self._pauses(prob))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def set_aw_backlog(self, limit):
        """Accept an AW only while fewer than `limit` accepted AWs wait for their last W
        beat (None: only AxiRam's queue of 8 bursts not yet started limits AW; it does not
        count the burst being written, so 9 can wait)."""
        self.aw_backlog = limit
        if limit is not None and self._aw_gate is None:
            self._aw_gate = _GatedReady(self.sig["awready"])
            cocotb.start_soon(self._install_aw_gate())

    async def _install_aw_gate(self):
        # after a clock edge: AxiRam's READY monitor has armed its RisingEdge on the pin
        await RisingEdge(self.clock)
        self.ram.write_if.aw_channel.ready = self._aw_gate

    def hold_reset(self, held):
        """Keep AxiRam's channels idle while held. AxiRam sees aresetn only from its next
        edge, so one made during a reset would sample outputs that may still be X."""
        wr, rd = self.ram.write_if, self.ram.read_if
        for part in (wr, rd, wr.aw_channel, wr.w_channel, wr.b_channel, rd.ar_channel,
                     rd.r_channel):
            part.assert_reset(held)

    def _pauses(self, prob):
        rng = random.Random(self.rng.getrandbits(32))
        while True:
            yield rng.random() < prob

    def error_range(self, lo, hi, resp, kind="write"):
        """Answer resp ("SLVERR"/"DECERR") to any write burst (or read burst, kind "read")
        overlapping [lo, hi). The write data still lands in the RAM."""
        self.err_ranges[kind].append((lo, hi, RESP[resp]))

    def corrupt_rlast(self, lo, hi, mode="missing", count=None):
        """Read bursts overlapping [lo, hi) get RLAST on the wrong beat: "missing" drops it
        from the final beat, "early" sets it on the first beat of a multi-beat burst
        (robot-min descriptors). count: bursts to corrupt, None for all."""
        assert mode in ("missing", "early")
        self.rlast_ranges.append([lo, hi, mode, count])

    def clear_errors(self):
        """Drop every error range and RLAST corruption; responses from now on are OKAY."""
        self.err_ranges = {"write": [], "read": []}
        self.rlast_ranges = []

    def interleave_r(self, hold=64):
        """From now on, alternate the beats of read bursts of two IDs (see _RInterleave);
        returns the stage, whose pairs and alone count what it sent."""
        stage = _RInterleave(self._r.out, hold)
        self._r.out = stage
        cocotb.start_soon(self._tick_stage(stage))
        return stage

    async def _tick_stage(self, stage):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            stage.tick(self.cycle)

    def hold_awready(self):
        """Hold AWREADY low from the next cycle until release_awready(); the random
        back-pressure is suspended meanwhile."""
        channel = self.ram.write_if.aw_channel
        self._aw_pauses = channel._pause_generator
        channel.clear_pause_generator()
        channel.pause = True

    def release_awready(self):
        channel = self.ram.write_if.aw_channel
        channel.pause = False
        if getattr(self, "_aw_pauses", None) is not None:
            channel.set_pause_generator(self._aw_pauses)
        self._aw_pauses = None

    def stray_b(self, bid, resp="OKAY"):
        """Queue one B on bid that answers no AW; the caller picks an ID with nothing
        outstanding. in_flight is raised here so the monitor's decrement at the B
        handshake leaves it balanced; b_log shows the B with aw None."""
        item = self._b.out._transaction_obj()
        item.bid = bid
        item.bresp = RESP[resp]
        self.in_flight += 1
        self._b.out.send_nowait(item)

    def stray_r(self, rid, data=0, resp="OKAY", last=True):
        """Queue one R beat on rid that answers no AR; the caller picks an ID with no read
        outstanding."""
        item = self._r.out._transaction_obj()
        item.rid = rid
        item.rdata = data
        item.rresp = RESP[resp]
        item.rlast = int(last)
        self._r.out.send_nowait(item)

    @property
    def fault_count(self):
        return sum(self.faults.values())

    def _count_fault(self, kind):
        self.faults[kind] = self.faults.get(kind, 0) + 1

    def _corrupt_rlast(self, burst, beat, item):
        if burst is None:
            return
        lo = burst["addr"] - burst["addr"] % self.beat
        hi = lo + (burst["len"] + 1) * self.beat
        for entry in self.rlast_ranges:
            elo, ehi, mode, left = entry
            if not (lo < ehi and elo < hi) or left == 0:
                continue
            if mode == "missing" and beat == burst["len"]:
                item.rlast = 0
            elif mode == "early" and beat == 0 and burst["len"] > 0:
                item.rlast = 1
            else:
                return
            self._count_fault("r_last")
            if left is not None:
                entry[3] = left - 1
            return

    def set_allowed(self, ranges):
        """Ranges the master may write: a list of (lo, hi), or a callable returning one
        (e.g. model.allowed_ranges), called again whenever a write falls outside."""
        self._allowed = ranges
        self._load_allowed()

    def _load_allowed(self):
        ranges = self._allowed() if callable(self._allowed) else self._allowed
        merged = []
        for lo, hi in sorted(ranges or []):
            if merged and lo <= merged[-1][1]:
                merged[-1][1] = max(merged[-1][1], hi)
            else:
                merged.append([lo, hi])
        self._allowed_lo = [r[0] for r in merged]
        self._allowed_hi = [r[1] for r in merged]

    # ------------------------------------------------------------------ backdoor

    def write(self, addr, data):
        self.ram.write(addr % self.size, bytes(data))

    def read(self, addr, n):
        return bytes(self.ram.read(addr % self.size, n))

    def fill(self, lo, hi, byte):
        self.write(lo, bytes([byte]) * (hi - lo))

    # ------------------------------------------------------------------ checks

    def _error_resp(self, kind, burst):
        if burst is None:
            return 0
        lo = burst["addr"] - burst["addr"] % self.beat
        hi = lo + (burst["len"] + 1) * self.beat
        for elo, ehi, resp in self.err_ranges[kind]:
            if lo < ehi and elo < hi:
                return resp
        return 0

    def _inside(self, lo, hi):
        i = bisect.bisect_right(self._allowed_lo, lo) - 1
        return i >= 0 and self._allowed_hi[i] >= hi

    def _outside_bytes(self, lo, hi):
        covered = 0
        for alo, ahi in zip(self._allowed_lo, self._allowed_hi):
            covered += max(0, min(hi, ahi) - max(lo, alo))
        return hi - lo - covered

    def outside_of(self, ranges):
        """Bytes of every write so far that fall outside `ranges`: (count, [(lo, hi)])."""
        saved = self._allowed
        self.set_allowed(ranges)
        bad = [(lo, hi) for lo, hi in self.written if not self._inside(lo, hi)]
        count = sum(self._outside_bytes(lo, hi) for lo, hi in bad)
        self.set_allowed(saved)
        return count, bad

    def _violation(self, text):
        self.violations.append(f"cycle {self.cycle}: {text}")
        cocotb.log.error("m_axi: %s", text)

    def w_unmatched(self):
        """Errors for W beats still waiting for an AW and AWs still owed W beats; call once
        the master is idle (AxiRam would hand leftover beats to the next AW)."""
        errors = []
        if self._w_early:
            errors.append(f"{len(self._w_early)} W beats never got an AW")
        if self._w_owed:
            aw, seen = self._w_owed[0]
            errors.append(f"{len(self._w_owed)} AWs short of W beats, first AWID {aw['id']} "
                          f"AWADDR 0x{aw['addr']:x}: {seen} of {aw['len'] + 1} beats")
        return errors

    def check(self):
        """Raise if any protocol violation, out-of-range byte or unmatched W was seen."""
        assert not self.violations, "AXI violations:\n" + "\n".join(self.violations[:20])
        unmatched = self.w_unmatched()
        assert not unmatched, "; ".join(unmatched)
        assert self.outside == 0, f"{self.outside} bytes written outside allowed ranges: " \
            f"{self.outside_log[:10]}"

    # ------------------------------------------------------------------ bus monitor

    def _reset_logs(self):
        self._aw_since_reset = []
        self._ar_since_reset = []
        self._w_owed = []          # AWs whose W beats are not all seen: [aw, beats seen]
        self._w_early = []         # W beats seen before their AW
        self._b_wait = {}          # id -> aw_log indices awaiting B
        self._aw_hold = None       # payload offered and not taken last cycle
        self._w_hold = None
        self._ar_hold = None
        self._aw_rise = None
        self._ar_rise = None
        self.in_flight = 0

    def _check_burst(self, name, addr, length, size, burst):
        if size != (self.beat - 1).bit_length():
            self._violation(f"{name}SIZE {size} is not the bus width")
        if burst != 1:
            self._violation(f"{name}BURST {burst} is not INCR")
        start = addr - addr % self.beat
        if (start & 0xFFF) + (length + 1) * self.beat > 0x1000:
            self._violation(f"{name} 0x{addr:x} len {length} crosses 4 KiB")
        if addr >= 1 << self.cfg.addr_bits:
            self._violation(f"{name}ADDR 0x{addr:x} past the address space")

    def _w_beat(self, entry, data, strb, last):
        aw, seen = entry
        base = aw["addr"] - aw["addr"] % self.beat + seen * self.beat
        if seen == 0:
            aw["w_first"] = self.cycle
            if strb & ((1 << aw["addr"] % self.beat) - 1):
                self._violation(f"WSTRB 0x{strb:x} below AWADDR 0x{aw['addr']:x}")
        if last != (seen == aw["len"]):
            self._violation(f"WLAST={last} on beat {seen} of AWLEN {aw['len']}")
        lane = 0
        while strb >> lane:
            if not strb >> lane & 1:
                lane += 1
                continue
            run = lane
            while strb >> run & 1:
                run += 1
            lo, hi = base + lane, base + run
            self.written.append((lo, hi))
            if self._allowed is not None and not self._inside(lo, hi):
                if callable(self._allowed):
                    self._load_allowed()
                if not self._inside(lo, hi):
                    n = self._outside_bytes(lo, hi)
                    self.outside += n
                    self.outside_log.append((self.cycle, lo, hi, aw["id"]))
                    cocotb.log.error("m_axi: %d bytes written outside allowed ranges at "
                                     "0x%x..0x%x (AWID %d)", n, lo, hi, aw["id"])
            lane = run
        entry[1] = seen + 1
        if seen == aw["len"]:
            aw["w_last"] = self.cycle
            self._w_owed.pop(0)

    async def _run(self):
        s = self.sig
        edge = RisingEdge(self.clock)
        was_reset = False
        while True:
            await edge
            self.cycle += 1
            if _int(self.reset.value) != 1:
                if not was_reset:
                    self._reset_logs()
                    self._b.clear()
                    self._r.clear()
                was_reset = True
                continue
            was_reset = False

            # a B retires its write before an AW in the same cycle counts: a true count
            b_hs = _int(s["bvalid"].value) == 1 and _int(s["bready"].value) == 1
            if b_hs:
                self.in_flight -= 1

            aw_valid = _int(s["awvalid"].value) == 1
            if aw_valid:
                aw = (_int(s["awid"].value), _int(s["awaddr"].value), _int(s["awlen"].value),
                      _int(s["awsize"].value), _int(s["awburst"].value))
                if self._aw_rise is None:
                    self._aw_rise = self.cycle
                if self._aw_hold is not None and aw != self._aw_hold:
                    self._violation("AW payload changed before AWREADY")
                if _int(s["awready"].value) == 1:
                    self._aw_hold = None
                    self._check_burst("AW", aw[1], aw[2], aw[3], aw[4])
                    entry = {"cycle_valid": self._aw_rise, "cycle": self.cycle, "id": aw[0],
                             "addr": aw[1], "len": aw[2], "w_first": None, "w_last": None}
                    self._aw_rise = None
                    self._b_wait.setdefault(aw[0], []).append(len(self.aw_log))
                    self.aw_log.append(entry)
                    self._aw_since_reset.append(entry)
                    self._w_owed.append([entry, 0])
                    self.max_aw_backlog = max(self.max_aw_backlog, len(self._w_owed))
                    self.in_flight += 1
                    self.max_in_flight = max(self.max_in_flight, self.in_flight)
                    while self._w_early and self._w_owed:
                        self._w_beat(self._w_owed[0], *self._w_early.pop(0))
                else:
                    self._aw_hold = aw
            elif self._aw_hold is not None:
                self._violation("AWVALID dropped before AWREADY")
                self._aw_hold = self._aw_rise = None

            w_valid = _int(s["wvalid"].value) == 1
            if w_valid:
                w = (_int(s["wdata"].value), _int(s["wstrb"].value), _int(s["wlast"].value))
                if self._w_hold is not None and w != self._w_hold:
                    self._violation("W payload changed before WREADY")
                if _int(s["wready"].value) == 1:
                    self._w_hold = None
                    self.w_beats += 1
                    if self._w_owed:
                        self._w_beat(self._w_owed[0], w[0], w[1], w[2] == 1)
                    else:
                        self._w_early.append((w[0], w[1], w[2] == 1))
                else:
                    self._w_hold = w
                    self.w_stall += 1
            else:
                if self._w_hold is not None:
                    self._violation("WVALID dropped before WREADY")
                    self._w_hold = None
                if self._w_owed:
                    self.w_bubble += 1

            if self._aw_gate is not None:   # backlog after this edge sets AWREADY for the next
                self._aw_gate.open = len(self._w_owed) < self.aw_backlog
                self._aw_gate.drive()

            if b_hs:
                bid = _int(s["bid"].value)
                waiting = self._b_wait.get(bid)
                index = waiting.pop(0) if waiting else None
                self.b_log.append({"cycle": self.cycle, "id": bid,
                                   "resp": _int(s["bresp"].value), "aw": index})

            if _int(s["arvalid"].value) == 1:
                ar = (_int(s["arid"].value), _int(s["araddr"].value), _int(s["arlen"].value),
                      _int(s["arsize"].value), _int(s["arburst"].value))
                if self._ar_rise is None:
                    self._ar_rise = self.cycle
                if self._ar_hold is not None and ar != self._ar_hold:
                    self._violation("AR payload changed before ARREADY")
                if _int(s["arready"].value) == 1:
                    self._ar_hold = None
                    self._check_burst("AR", ar[1], ar[2], ar[3], ar[4])
                    entry = {"cycle_valid": self._ar_rise, "cycle": self.cycle, "id": ar[0],
                             "addr": ar[1], "len": ar[2]}
                    self._ar_rise = None
                    self.ar_log.append(entry)
                    self._ar_since_reset.append(entry)
                else:
                    self._ar_hold = ar
            elif self._ar_hold is not None:
                self._violation("ARVALID dropped before ARREADY")
                self._ar_hold = self._ar_rise = None

            self._b.release(self.cycle)
            self._r.release(self.cycle)
