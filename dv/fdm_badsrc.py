"""Protocol-violating AXI4-Stream source for one stream port: clean packets and every fault
the ingress must contain (withdrawn TVALID, payload changed while stalled, bad TKEEP,
missing TLAST, runts, over-length packets, random gaps)."""
import random
from collections import deque
from dataclasses import dataclass, replace

import cocotb
from cocotb.triggers import Event, RisingEdge


@dataclass
class Beat:
    data: int = 0
    keep: int = 0xF
    last: bool = False
    gap: int = 0            # TVALID low cycles before the beat is offered
    withdraw: int = 0       # stalled: drop TVALID this many cycles, then offer it again
    change: tuple = None    # stalled: offer (data, keep, last) instead, once
    idle: bool = False      # no beat: only the gap (e.g. after a packet without TLAST)


def idle_cycles(n):
    return Beat(gap=n, idle=True)


def clean_beats(data, last=True):
    """Beats for bytes `data`, TKEEP low-aligned on the final beat; b"" is one empty beat."""
    if not data:
        return [Beat(0, 0, last)]
    beats = []
    for pos in range(0, len(data), 4):
        chunk = data[pos:pos + 4]
        beats.append(Beat(int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, False))
    beats[-1].last = last
    return beats


class BadStreamSource:
    """Drives s<ch>_axis_tdata/tkeep/tlast/tvalid and samples s<ch>_axis_tready.

    send(beats) queues Beat lists (build them with the helpers below or by hand) and
    returns when the last was accepted; send_nowait() only queues. Faults that need a stall
    (withdraw, change) happen only if TREADY is low while the beat is offered; the input
    monitor, not this source, decides what the ingress saw."""

    def __init__(self, dut, ch, clock=None, seed=0):
        self.ch = ch
        self.clock = clock if clock is not None else getattr(dut, f"s{ch}_clk")
        self.tvalid = getattr(dut, f"s{ch}_axis_tvalid")
        self.tready = getattr(dut, f"s{ch}_axis_tready")
        self.tdata = getattr(dut, f"s{ch}_axis_tdata")
        self.tkeep = getattr(dut, f"s{ch}_axis_tkeep")
        self.tlast = getattr(dut, f"s{ch}_axis_tlast")
        self.rng = random.Random(seed)
        self.queue = deque()
        self.accepted = 0        # beats handshaked
        self.stalls = 0          # cycles offered with TREADY low
        self.faults = {"withdraw": 0, "change": 0}  # stall faults actually applied
        self._wake = Event()
        self._done = Event()
        self._done.set()
        self.tvalid.value = 0
        self.tdata.value = 0
        self.tkeep.value = 0
        self.tlast.value = 0
        self._task = cocotb.start_soon(self._run())

    # ------------------------------------------------------------------ queueing

    def send_nowait(self, beats):
        self.queue.extend(replace(b) for b in beats)
        self._done.clear()
        self._wake.set()

    async def send(self, beats):
        self.send_nowait(beats)
        await self.wait()

    async def wait(self):
        await self._done.wait()

    @property
    def idle(self):
        return self._done.is_set()

    # ------------------------------------------------------------------ packet builders

    def good(self, data):
        return clean_beats(data)

    def no_tlast(self, data, gap):
        """Packet without TLAST, then `gap` idle cycles (choose gap >= IDLE_GAP + 2)."""
        return clean_beats(data, last=False) + [idle_cycles(gap)]

    def empty_keep(self, data, at):
        """Insert an empty-TKEEP beat before beat `at` (a non-final beat when at < beats)."""
        beats = clean_beats(data)
        beats.insert(at, Beat(self.rng.getrandbits(32), 0, False))
        return beats

    def holed_keep(self, data, at, keep=0b1011):
        """Beat `at` gets a non-contiguous TKEEP: its lanes outside `keep` are not kept."""
        beats = clean_beats(data)
        beats[at].keep = keep if beats[at].keep == 0xF else beats[at].keep & keep
        return beats

    def withdrawn(self, data, at, cycles=2):
        """Beat `at` drops TVALID for `cycles` if it is stalled."""
        beats = clean_beats(data)
        beats[at].withdraw = cycles
        return beats

    def changed(self, data, at, new_data=None, new_keep=None, new_last=None):
        """Beat `at` switches payload if it is stalled; the new payload is what is accepted."""
        beats = clean_beats(data)
        b = beats[at]
        b.change = (b.data ^ 0xA5A5A5A5 if new_data is None else new_data,
                    b.keep if new_keep is None else new_keep,
                    b.last if new_last is None else new_last)
        return beats

    def with_gaps(self, beats, prob=0.2, max_gap=3):
        """Random TVALID gaps of 1..max_gap cycles before beats; keep max_gap below
        IDLE_GAP - 1 so no gap closes the packet."""
        for b in beats:
            if self.rng.random() < prob:
                b.gap += self.rng.randint(1, max_gap)
        return beats

    def random_packet(self, data, p_fault=0.3, gap_prob=0.1, max_gap=3, idle_gap=0):
        """Clean or, with probability p_fault, one fault chosen at random. NO_TLAST is only
        chosen when idle_gap (the programmed IDLE_GAP) is non-zero."""
        n = max(1, (len(data) + 3) // 4)
        kinds = ["good"]
        if self.rng.random() < p_fault:
            kinds = ["empty", "holed", "withdraw", "change"] + (["no_tlast"] if idle_gap else [])
        kind = self.rng.choice(kinds)
        at = self.rng.randrange(n)
        if kind == "empty" and n > 1:
            beats = self.empty_keep(data, self.rng.randrange(1, n))
        elif kind == "holed" and data:
            beats = self.holed_keep(data, at, self.rng.choice([0b0101, 0b1001, 0b1011, 0b1101]))
        elif kind == "withdraw":
            beats = self.withdrawn(data, at, self.rng.randint(1, 3))
        elif kind == "change":
            beats = self.changed(data, at)
        elif kind == "no_tlast" and data:
            beats = clean_beats(data, last=False)
            beats = self.with_gaps(beats, gap_prob, max_gap)
            beats.append(idle_cycles(idle_gap + 2 + self.rng.randint(0, 4)))
            return beats
        else:
            beats = self.good(data)
        return self.with_gaps(beats, gap_prob, max_gap)

    # ------------------------------------------------------------------ driver

    def _drive(self, data, keep, last):
        self.tdata.value = data & 0xFFFF_FFFF
        self.tkeep.value = keep & 0xF
        self.tlast.value = int(bool(last))

    async def _run(self):
        edge = RisingEdge(self.clock)
        beat = None       # beat on offer or waiting to be offered
        wait = 0          # TVALID low cycles left before offering `beat`
        offered = False
        while True:
            if beat is None and not self.queue:
                self.tvalid.value = 0
                offered = False
                self._done.set()
                self._wake.clear()
                await self._wake.wait()
            await edge
            if offered:
                if self.tready.value == 1:
                    self.accepted += 1
                    beat, offered = None, False
                else:
                    self.stalls += 1
                    if beat.withdraw:
                        self.faults["withdraw"] += 1
                        wait, beat.withdraw = beat.withdraw - 1, 0  # this cycle is the first
                        offered = False
                        self.tvalid.value = 0
                        continue
                    if beat.change is not None:
                        self.faults["change"] += 1
                        beat.data, beat.keep, beat.last = beat.change
                        beat.change = None
                        self._drive(beat.data, beat.keep, beat.last)
                    continue
            while beat is None and self.queue:
                beat = self.queue.popleft()
                wait = beat.gap
                if beat.idle and wait == 0:
                    beat = None
            if beat is None:
                self.tvalid.value = 0
                continue
            if wait > 0:
                wait -= 1
                self.tvalid.value = 0
                if beat.idle and wait == 0:
                    beat = None
                continue
            self._drive(beat.data, beat.keep, beat.last)
            self.tvalid.value = 1
            offered = True

