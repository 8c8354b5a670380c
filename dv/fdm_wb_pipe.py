"""Wishbone B4 pipelined master for the testbench: CYC held over a list of requests, a new
STB in every cycle that STALL is low, responses matched to requests in order."""
from dataclasses import dataclass

from cocotb.triggers import FallingEdge


@dataclass
class WbOp:
    addr: int
    data: int | None = None   # None: read
    sel: int = 0xF
    gap: int = 0              # idle cycles (STB low, CYC high) before this request


@dataclass
class WbResult:
    op: WbOp
    ack: bool
    err: bool
    data: int | None          # read data with ACK, else None
    accept_cycle: int         # wb_clk cycle count of the accepting edge
    rsp_cycle: int


def _int(signal):
    try:
        return int(signal.value)
    except ValueError:
        return None


class WbPipeMaster:
    """Drives and samples on the falling edge of wb_clk, so the slave sees stable inputs at
    the rising edge and its registered outputs are read half a cycle later. Shares the
    bus with the cocotbext master through its lock."""

    def __init__(self, dut, lock, max_wait=4):
        self.dut = dut
        self.lock = lock
        self.max_wait = max_wait   # cycles from the accepting edge to ACK or ERR
        self.cycle = 0

    def _drive(self, op):
        dut = self.dut
        dut.wb_stb.value = 1 if op else 0
        if op:
            dut.wb_adr.value = op.addr
            dut.wb_we.value = 0 if op.data is None else 1
            dut.wb_dat_w.value = 0 if op.data is None else op.data
            dut.wb_sel.value = op.sel

    async def run(self, ops, on_accept=None):
        """Issue ops in one bus cycle; on_accept(index) is called at the falling edge
        after the edge that accepted request index. Returns one WbResult per op."""
        dut = self.dut
        results = []
        async with self.lock:
            await FallingEdge(dut.wb_clk)
            dut.wb_cyc.value = 1
            nxt, gap_left = 0, ops[0].gap if ops else 0
            driven = None               # index of the request on the bus this cycle
            stall = _int(dut.wb_stall) != 0
            waiting = []                # (index, accept cycle), oldest first
            while nxt < len(ops) or waiting or driven is not None:
                if driven is None and nxt < len(ops):
                    if gap_left:
                        gap_left -= 1
                    else:
                        driven = nxt
                self._drive(ops[driven] if driven is not None else None)
                stall_seen = stall
                await FallingEdge(dut.wb_clk)
                self.cycle += 1
                if driven is not None and not stall_seen:
                    waiting.append((driven, self.cycle))
                    if on_accept:
                        on_accept(driven)
                    nxt = driven + 1
                    gap_left = ops[nxt].gap if nxt < len(ops) else 0
                    driven = None
                ack, err = _int(dut.wb_ack) == 1, _int(dut.wb_err) == 1
                if ack or err:
                    assert waiting, f"Wishbone: ACK={ack} ERR={err} with no request outstanding"
                    index, accepted = waiting.pop(0)
                    op = ops[index]
                    data = _int(dut.wb_dat_r) if ack and op.data is None else None
                    results.append(WbResult(op, ack, err, data, accepted, self.cycle))
                assert not (ack and err), "Wishbone: ACK and ERR together"
                if waiting:
                    assert self.cycle - waiting[0][1] < self.max_wait, \
                        f"Wishbone: request {waiting[0][0]} unanswered after {self.max_wait} cycles"
                stall = _int(dut.wb_stall) != 0
            self._drive(None)
            dut.wb_cyc.value = 0
        return results
