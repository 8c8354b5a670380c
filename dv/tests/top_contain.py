"""Containment target: random SLVERR/DECERR on data buffers, ring slots and descriptor
reads, wrong RLAST, rejected descriptors, ring overruns, random latency and back-pressure,
violating stream sources and soft resets; no byte may land outside a posted buffer or the
ring slot of a posted descriptor, and every completed packet's record and buffer must be
what its packet predicts. Prints one BENCH line; FDM_CONTAIN_SEEDS ("a-b" or "a,b,c")
replaces the CI seeds."""
import json
import os
import random

import cocotb
from cocotb.triggers import Timer, with_timeout

from fdm_cfg import CTRL_ENABLE, CTRL_SOFT_RESET, CTRL_STALL, CTRL_WEIGHT_LSB, Flag, State, ch_reg
from fdm_env import RING_REGION, RING_STRIDE, FdmEnv, cfg_from_env, test_seed
from fdm_model import FdmModel

SEEDS = (9101, 9102, 9103, 9104, 9105, 9106)


def seeds_from_env():
    text = os.environ.get("FDM_CONTAIN_SEEDS", "").strip()
    if not text:
        return SEEDS
    if "-" in text:
        lo, hi = (int(v) for v in text.split("-"))
        return tuple(range(lo, hi + 1))
    return tuple(int(v) for v in text.split(","))

IDLE_GAP = 40          # stream cycles; the violating sources close NO_TLAST packets with it
RING_SPACING = 0x100   # each ring generation of a channel gets its own place (<= 16 slots)
RESET_TIMEOUT_NS = 60_000
PHASE_TIMEOUT_NS = 300_000

# descriptor fault mix: kind -> weight
FAULTS = {"clean": 70, "data_err": 8, "rec_err": 5, "rd_err": 4, "rlast": 3, "unowned": 2,
          "zero_len": 2, "addr_align": 2, "len_align": 2, "range": 2}
REJECTS = ("unowned", "zero_len", "addr_align", "len_align", "range")


class Allowed:
    """Posted buffers and their ring slots, per channel and ring index, from the TAIL
    write that posts them until HEAD passes them or the channel's soft reset completes;
    the memory wrapper checks every strobed byte against them."""

    def __init__(self, mem):
        self.mem = mem
        self.active = {}   # ch -> {ring index: [(lo, hi)]}
        self.ever = []

    def add(self, ch, index, lo, hi):
        self.active.setdefault(ch, {}).setdefault(index, []).append((lo, hi))
        self.ever.append((lo, hi))

    def complete(self, ch, indices):
        """The records are written: buffers and slots are software's again."""
        for index in indices:
            self.active.get(ch, {}).pop(index, None)
        self.mem.set_allowed(self.ranges)   # reload: removed ranges are no longer inside

    def retire(self, ch):
        self.active.pop(ch, None)
        self.mem.set_allowed(self.ranges)

    def ranges(self):
        return [r for per_index in self.active.values() for ranges in per_index.values()
                for r in ranges]


class Driver:
    """Software for one channel: arms a ring, keeps it fed, injects descriptor faults,
    soft-resets on a halt or at random and re-arms on a fresh ring."""

    def __init__(self, env, ch, rng, allowed, stats):
        self.env, self.ch, self.rng, self.allowed, self.stats = env, ch, rng, allowed, stats
        self.cfg = env.cfg
        self.generation = 0
        self.stop = False
        self.tail = 0
        self.log2 = 1
        self.base = 0
        self.ctrl = 0
        self.head = 0   # HEAD as last read
        self.posted = {}   # ring index -> (addr, length) of a valid descriptor, this ring

    async def write(self, name, value):
        err = await self.env.reg_write(ch_reg(self.ch, name), value)
        assert not err, f"ch{self.ch} {name} <= {value:#x} got ERR"

    async def read(self, name):
        value, err = await self.env.reg_read(ch_reg(self.ch, name))
        assert not err and value is not None, f"ch{self.ch} {name}: read failed"
        return value

    async def arm(self):
        cfg, rng = self.cfg, self.rng
        self.generation += 1
        self.base = RING_REGION + RING_STRIDE * self.ch + RING_SPACING * self.generation
        assert RING_SPACING * self.generation < RING_STRIDE, "ring generations used up"
        self.log2 = rng.randint(1, 4)
        self.tail = 0
        self.head = 0
        self.posted = {}
        await self.write("RING_BASE_LO", self.base & 0xFFFF_FFFF)
        await self.write("RING_BASE_HI", self.base >> 32)
        await self.write("RING_LOG2", self.log2)
        await self.write("RUNT_MIN", rng.choice([1, 1, 16, 64]))
        await self.write("IDLE_GAP", IDLE_GAP)
        await self.write("MAX_BURST", rng.choice([cfg.beat_bytes, 64, 256, cfg.max_burst_limit]))
        self.ctrl = (CTRL_ENABLE | (CTRL_STALL if rng.random() < 0.5 else 0)
                     | rng.randint(1, 4) << CTRL_WEIGHT_LSB)
        await self.write("CTRL", self.ctrl)
        await self.post(1 << self.log2)

    def descriptor(self):
        """One descriptor with a fault drawn from FAULTS; returns (addr, length, own)."""
        env, cfg, rng = self.env, self.cfg, self.rng
        kind = rng.choices(list(FAULTS), weights=list(FAULTS.values()))[0]
        length = rng.randint(1, 400) * 4
        addr = env.alloc(length, rng.choice(range(0, cfg.beat_bytes, 4)))
        slot = self.base + 16 * (self.tail % (1 << self.log2))
        resp = rng.choice(["SLVERR", "DECERR"])
        if kind != "clean":
            self.stats["desc_faults"] += 1
        if kind == "data_err":
            lo = addr + rng.randrange(0, length, 4)
            env.mem.error_range(lo, lo + 4, resp)
        elif kind == "rec_err":
            env.mem.error_range(slot, slot + 16, resp)
        elif kind == "rd_err":
            env.mem.error_range(slot, slot + 16, resp, kind="read")
        elif kind == "rlast":
            env.mem.corrupt_rlast(slot, slot + 16,
                                  rng.choice(["missing", "early"]) if cfg.beat_bytes < 16
                                  else "missing")
        if kind in REJECTS:
            self.stats["rejects"].append((slot, env.mem.cycle))   # (slot, cycle posted)
        if kind == "unowned":
            return addr, length, False, False
        elif kind == "zero_len":
            return addr, 0, True, False
        elif kind == "addr_align":
            return addr + 2, length - 4, True, False
        elif kind == "len_align":
            return addr, length - 2, True, False
        elif kind == "range":
            return (1 << cfg.addr_bits) - 64, 128, True, False
        # a read error or wrong RLAST makes the slot poison: its buffer is never the DMA's
        return addr, length, True, kind not in ("rd_err", "rlast")

    async def post(self, count):
        for _ in range(count):
            slot = self.base + 16 * (self.tail % (1 << self.log2))
            addr, length, own, valid = self.descriptor()
            self.env.backdoor_write(slot, FdmModel.desc_bytes(addr, length, own))
            if valid:
                self.allowed.add(self.ch, self.tail, addr, addr + length)
                self.allowed.add(self.ch, self.tail, slot, slot + 16)
                self.posted[self.tail] = (addr, length)
            else:
                self.posted.pop(self.tail, None)
            self.tail = (self.tail + 1) & 0xFFFF
        if count:
            await self.write("TAIL", self.tail)

    def check_completed(self, index):
        """HEAD passed `index`: its slot holds the record of the packet with the record's
        time stamp, and the buffer that packet's bytes up to the buffer length, the rest
        untouched."""
        env, stats = self.env, self.stats
        slot = self.base + 16 * (index % (1 << self.log2))
        raw = env.mem.read(slot, 16)
        ts = int.from_bytes(raw[0:8], "little")
        where = f"ch{self.ch} ring index {index} (slot 0x{slot:x})"
        if index not in self.posted:
            stats["image_errors"].append(f"{where}: HEAD passed a descriptor the DMA may not own")
            return
        addr, length = self.posted[index]
        packets = self.packets_by_ts()
        pkt = packets.get(ts)
        if pkt is None:
            stats["image_errors"].append(f"{where}: record {raw.hex()} matches no packet")
            return
        n = min(len(pkt.data), length)
        flags = pkt.flags | (Flag.TRUNC if len(pkt.data) > length else 0)
        want = FdmModel.record_bytes(ts, n, flags)
        if raw != want:
            stats["image_errors"].append(f"{where}: record {raw.hex()}, expected {want.hex()}")
        got = env.mem.read(addr, length)
        want_buf = pkt.data[:n] + bytes(length - n)
        if got != want_buf:
            k = next(k for k in range(length) if got[k] != want_buf[k])
            stats["image_errors"].append(
                f"{where}: buffer byte 0x{addr + k:x} = 0x{got[k]:02x}, expected "
                f"0x{want_buf[k]:02x} ({n} packet bytes in a {length}-byte buffer)")
        stats["records_checked"] += 1
        stats["bytes_checked"] += length + 16

    def packets_by_ts(self):
        """The input monitor's packets of this channel by first-beat time stamp."""
        packets = self.env.monitors[self.ch].packets
        index = self.stats["by_ts"].setdefault(self.ch, [0, {}])
        for pkt in packets[index[0]:]:
            index[1][pkt.ts] = pkt
        index[0] = len(packets)
        return index[1]

    async def soft_reset(self, stall=None):
        stall = bool(self.ctrl & CTRL_STALL) if stall is None else stall
        await self.write("CTRL", CTRL_SOFT_RESET | (CTRL_STALL if stall else 0))
        waited = 0
        while await self.read("CTRL") & CTRL_SOFT_RESET:
            assert waited < RESET_TIMEOUT_NS, \
                f"ch{self.ch}: soft reset not done after {RESET_TIMEOUT_NS} ns (hang)"
            await Timer(200, unit="ns")
            waited += 200
        state = State(await self.read("STATUS") & 7)
        assert state == State.DISABLED, f"ch{self.ch}: {state.name} after a soft reset"
        assert await self.read("HEAD") == 0, f"ch{self.ch}: HEAD not 0 after a soft reset"
        self.allowed.retire(self.ch)
        self.stats["soft_resets"] += 1

    async def run(self):
        rng = self.rng
        await self.arm()
        while not self.stop:
            await Timer(rng.randint(200, 800), unit="ns")
            state = State(await self.read("STATUS") & 7)
            if state == State.HALTED or rng.random() < 0.03:
                self.stats["halts"] += state == State.HALTED
                await self.soft_reset()
                await self.arm()
                continue
            head = await self.read("HEAD")
            done = (head - self.head) & 0xFFFF
            if done:
                indices = [(self.head + k) & 0xFFFF for k in range(done)]
                for index in indices:
                    self.check_completed(index)
                self.allowed.complete(self.ch, indices)
                self.head = head
            size = 1 << self.log2
            if rng.random() < 0.01:
                self.stats["overruns"] += 1
                self.tail = (head + size + 1) & 0xFFFF   # slots past the ring are not rewritten
                await self.write("TAIL", self.tail)
                continue
            await self.post(size - ((self.tail - head) & 0xFFFF))


async def send_clean(env, ch, packets):
    for data in packets:
        await env.send(ch, data)
    await env.sources[ch].wait()


async def send_bad(env, ch, packets):
    src = env.sources[ch]
    for data in packets:
        await src.send(src.random_packet(data, p_fault=0.4, idle_gap=IDLE_GAP))


async def phase(env, seed, allowed, stats):
    cfg = env.cfg
    rng = random.Random(seed)
    mem = env.mem
    mem.clear_errors()
    mem.set_latency(b=(2, rng.choice([20, 80, 200])), r=(2, rng.choice([10, 60, 150])))
    mem.set_backpressure(aw=rng.uniform(0, 0.5), w=rng.uniform(0, 0.4), ar=rng.uniform(0, 0.5))
    count = 12 if cfg.num_ch > 2 else 32
    drivers = [Driver(env, ch, random.Random(rng.getrandbits(32)), allowed, stats)
               for ch in range(cfg.num_ch)]
    driver_tasks = [cocotb.start_soon(d.run()) for d in drivers]
    await Timer(1000, unit="ns")   # rings armed and the policies on the stream side
    senders = []
    for ch in range(cfg.num_ch):
        packets = [rng.randbytes(rng.choice([rng.randint(1, 64), rng.randint(1, 1600)]))
                   for _ in range(count)]
        if ch in env.bad_channels:
            senders.append(cocotb.start_soon(send_bad(env, ch, packets)))
        else:
            env.set_gaps(ch, rng.choice([0.0, 0.2]))
            senders.append(cocotb.start_soon(send_clean(env, ch, packets)))
    for task in senders:
        await with_timeout(task, PHASE_TIMEOUT_NS, "ns")
    for d in drivers:
        d.stop = True
    for task in driver_tasks:
        await with_timeout(task, RESET_TIMEOUT_NS * 2, "ns")
    # a reset under whatever is still in flight; drop policy so nothing stays stalled
    resets = [cocotb.start_soon(d.soft_reset(stall=False)) for d in drivers]
    for task in resets:
        await task
    await with_timeout(env.streams_idle(), PHASE_TIMEOUT_NS, "ns")
    waited = 0
    while mem.in_flight:
        assert waited < 10_000, f"{mem.in_flight} writes still in flight after every reset"
        await Timer(100, unit="ns")
        waited += 100


def bytes_changed_outside(env, allowed):
    """Every byte of the rings and buffer area outside anything ever posted still holds
    what the testbench put there (guard bands, descriptors) or zero."""
    lo = RING_REGION
    hi = max(env._next_buf, RING_REGION + RING_STRIDE * env.cfg.num_ch) + 0x1000
    actual = env.mem.read(lo, hi - lo)
    want = bytearray(hi - lo)
    for addr, b in env.backdoor.items():
        if lo <= addr < hi:
            want[addr - lo] = b
    for alo, ahi in allowed.ever:
        alo, ahi = max(alo, lo), min(ahi, hi)
        want[alo - lo:ahi - lo] = actual[alo - lo:ahi - lo]
    if bytes(want) == actual:
        return []
    return [lo + k for k in range(hi - lo) if want[k] != actual[k]]


@cocotb.test()
async def containment(dut):
    cfg = cfg_from_env()
    bad_channels = (1, 4) if cfg.num_ch > 2 else (1,)
    seeds = seeds_from_env()
    env = FdmEnv(dut, test_seed(seeds[0]), bad_channels=bad_channels,
                 max_cycles=400_000 * len(seeds))
    env._on_packet = lambda ch, pkt: None   # expectations here are containment, not the model
    await env.start()
    for ch in bad_channels:
        env.model.reg_write(ch, "IDLE_GAP", IDLE_GAP)   # the input monitor closes NO_TLAST too
    allowed = Allowed(env.mem)
    env.mem.set_allowed(allowed.ranges)
    stats = {"desc_faults": 0, "soft_resets": 0, "halts": 0, "overruns": 0, "rejects": [],
             "image_errors": [], "records_checked": 0, "bytes_checked": 0, "by_ts": {}}
    for seed in seeds:
        cocotb.log.info("containment phase seed=%d", seed)
        await phase(env, seed, allowed, stats)
    stream_faults = sum(1 for ch in bad_channels for p in env.monitors[ch].packets if p.flags)
    changed = bytes_changed_outside(env, allowed)
    reads = {}
    for ar in env.mem.ar_log:
        reads.setdefault(ar["addr"], []).append(ar["cycle"])
    rejects = sum(1 for slot, cycle in stats["rejects"]
                  if any(c > cycle for c in reads.get(slot, ())))   # fetched after posting
    outside = env.mem.outside + len(changed)
    unmatched = env.mem.w_unmatched()
    # faults that reached the block; descriptor faults posted behind a halt never do
    faults = env.mem.fault_count + rejects + stats["overruns"] + stream_faults
    cocotb.log.info(
        "BENCH containment cfg=%s seeds=%d faults=%d bus_faults=%d rejects_fetched=%d "
        "overruns=%d stream_faults=%d desc_faults_posted=%d halts=%d soft_resets=%d "
        "bytes_outside=%d records_checked=%d bytes_checked=%d image_errors=%d "
        "w_unmatched=%d", cfg.name, len(seeds), faults, env.mem.fault_count, rejects,
        stats["overruns"], stream_faults, stats["desc_faults"], stats["halts"],
        stats["soft_resets"], outside, stats["records_checked"], stats["bytes_checked"],
        len(stats["image_errors"]), len(unmatched))
    cocotb.log.info("bus faults by kind: %s", env.mem.faults)
    if os.environ.get("FDM_CONTAIN_OUT"):   # for the summary of `make contain`
        summary = {"seeds": len(seeds), "faults": faults, "bus_faults": env.mem.fault_count,
                   "rejects_fetched": rejects, "overruns": stats["overruns"],
                   "stream_faults": stream_faults, "halts": stats["halts"],
                   "soft_resets": stats["soft_resets"], "bytes_outside": outside,
                   "records_checked": stats["records_checked"],
                   "bytes_checked": stats["bytes_checked"],
                   "image_errors": len(stats["image_errors"]), "w_unmatched": len(unmatched),
                   "axi_violations": len(env.mem.violations)}
        with open(os.environ["FDM_CONTAIN_OUT"], "w") as out:
            json.dump(summary, out)
    for line in stats["image_errors"][:20] + unmatched:
        cocotb.log.error("%s", line)
    assert not env.mem.violations, "AXI violations:\n" + "\n".join(env.mem.violations[:20])
    assert not unmatched, "; ".join(unmatched)
    assert env.mem.outside == 0, f"{env.mem.outside} bytes written outside posted buffers " \
        f"and ring slots: {env.mem.outside_log[:10]}"
    assert not changed, f"{len(changed)} bytes changed outside anything posted, first at " \
        f"{changed[0]:#x}"
    assert not stats["image_errors"], f"{len(stats['image_errors'])} records or buffers " \
        f"differ from their packets, first: {stats['image_errors'][0]}"
    assert stats["halts"] and env.mem.fault_count, "stimulus: no fault reached the block"
    assert stats["records_checked"], "stimulus: no completed packet to compare"
