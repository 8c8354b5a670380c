"""Input monitor for one stream port: rebuilds packets and their ingress flags from the raw
AXI4-Stream bus, framed as the specification's ingress frames them."""
import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from fdm_model import RawPacket


def _int(value):
    try:
        return int(value)
    except ValueError:  # X or Z
        return -1


def _contiguous(keep):
    """One run of set bits (an empty mask is not contiguous)."""
    if keep <= 0:
        return False
    run = keep // (keep & -keep)  # shift out trailing zeros
    return run & (run + 1) == 0


class StreamMonitor:
    """Watches s<ch>_axis_t* and s<ch>_ts in the s<ch>_clk domain and calls
    callback(ch, RawPacket) at each packet end: TLAST handshake, or NO_TLAST close when
    TVALID of an open packet stays low idle_gap_getter() cycles (latched at the first
    beat; 0 turns the check off). runt_min_getter, if given, is latched the same way into
    RawPacket.runt_min (for tests that change RUNT_MIN under traffic). s<ch>_rstn low drops the open packet without a report,
    as the ingress framing reset does.

    Sampling: values are read right after the rising edge, i.e. as the DUT's flops saw
    them at that edge (the cocotbext-axi convention)."""

    def __init__(self, dut, ch, clock=None, callback=None, idle_gap_getter=None,
                 runt_min_getter=None):
        self.ch = ch
        self.clock = clock if clock is not None else getattr(dut, f"s{ch}_clk")
        self.tvalid = getattr(dut, f"s{ch}_axis_tvalid")
        self.tready = getattr(dut, f"s{ch}_axis_tready")
        self.tdata = getattr(dut, f"s{ch}_axis_tdata")
        self.tkeep = getattr(dut, f"s{ch}_axis_tkeep")
        self.tlast = getattr(dut, f"s{ch}_axis_tlast")
        self.ts = getattr(dut, f"s{ch}_ts")
        self.rstn = getattr(dut, f"s{ch}_rstn")
        self.callback = callback
        self.idle_gap_getter = idle_gap_getter or (lambda: 0)
        self.runt_min_getter = runt_min_getter
        self.packets = []  # every RawPacket reported, also kept when a callback is set
        self.beats = 0
        self.stall_cycles = 0  # TVALID high, TREADY low: data a sensor would lose
        self.first_stall = None  # sim time (ns) of the first such cycle
        self.in_reset = False
        self._clear()
        self._tasks = [cocotb.start_soon(self._run()), cocotb.start_soon(self._watch_reset())]

    def _clear(self):
        self.open = False
        self.data = bytearray()
        self.proto = self.keep = False  # flags of the open packet, or of the next one
        self.stalled = False
        self.stall_payload = None
        self.idle = 0
        self.gap = 0
        self.first_ts = 0
        self.runt_min = None
        self.discard = False

    def stop(self):
        for task in self._tasks:
            task.cancel()

    async def _watch_reset(self):
        while True:
            await FallingEdge(self.rstn)
            self.in_reset = True
            self._clear()
            await RisingEdge(self.rstn)
            self.in_reset = False

    def discard_open(self):
        """The open packet, if any, ends unreported (a block reset discards it to its end);
        True if one was open."""
        self.discard = self.open
        return self.open

    def _close(self, no_tlast):
        discard, self.discard = self.discard, False
        if discard:
            self.open = False
            self.data = bytearray()
            self.proto = self.keep = False
            return
        pkt = RawPacket(bytes(self.data), self.proto, self.keep, no_tlast, self.first_ts,
                        self.runt_min)
        self.open = False
        self.data = bytearray()
        self.proto = self.keep = False
        self.packets.append(pkt)
        if self.callback is not None:
            self.callback(self.ch, pkt)

    async def _run(self):
        edge = RisingEdge(self.clock)
        valid_rise = RisingEdge(self.tvalid)
        while True:
            await edge
            if self.in_reset:
                self._clear()
                continue
            if _int(self.tvalid.value) != 1:
                if self.stalled:
                    self.proto = True  # TVALID withdrawn before the handshake
                    self.stalled = False
                if self.open and self.gap:
                    self.idle += 1
                    if self.idle >= self.gap:
                        self._close(no_tlast=True)
                    continue
                await valid_rise  # nothing to count until TVALID rises
                continue
            self.idle = 0
            payload = (_int(self.tdata.value), _int(self.tkeep.value), _int(self.tlast.value))
            if self.stalled and payload != self.stall_payload:
                self.proto = True  # payload changed before the handshake
            if _int(self.tready.value) != 1:
                self.stall_cycles += 1
                if self.first_stall is None:
                    self.first_stall = get_sim_time("ns")
                self.stalled = True
                self.stall_payload = payload
                continue
            self.stalled = False
            self._beat(*payload)

    def _beat(self, data, keep, last):
        self.beats += 1
        if not self.open:
            self.open = True
            self.first_ts = _int(self.ts.value)
            self.gap = self.idle_gap_getter()
            if self.runt_min_getter is not None:
                self.runt_min = self.runt_min_getter()
        keep = max(keep, 0)
        last = last == 1
        if not _contiguous(keep) and (not last or keep != 0):
            self.keep = True  # empty or holed on a non-final beat, holed on the final one
        for lane in range(4):
            if keep >> lane & 1:
                self.data.append((data >> 8 * lane) & 0xFF if data >= 0 else 0)
        if last:
            self._close(no_tlast=False)
