"""Drop and stall policies at the top level: descriptors run out and come back, the channel
pauses and resumes; every counter over Wishbone against the model at each step."""
import cocotb
from cocotb.triggers import Timer

from fdm_cfg import CTRL_ENABLE, State
from fdm_env import FdmEnv, test_seed


FETCH_NS = 3000    # posted descriptors reach the prefetch slots well within this
SNAPSHOT_NS = 1000 # a CTRL write reaches the core and the stream domain well within this
POLL_NS = 400


async def wait_head(env, ch, target=None, timeout_ns=100_000):
    """Wait until the model's HEAD is target (the monitor has seen those packets end) and
    the channel's HEAD has caught up with it."""
    waited = 0
    while True:
        head = None
        if target is None or env.model.head(ch) == target:
            head = await env.ch_read(ch, "HEAD")
            if head == env.model.head(ch):
                env.model.observe_head(ch, head)
                return
        assert waited < timeout_ns, \
            f"ch{ch} HEAD {head}, model {env.model.head(ch)}, waiting for {target}"
        await Timer(POLL_NS, unit="ns")
        waited += POLL_NS


async def set_enable(env, ch, enable):
    ctrl = env.ctrl[ch] | CTRL_ENABLE if enable else env.ctrl[ch] & ~CTRL_ENABLE
    env.ctrl[ch] = ctrl
    await env.ch_write(ch, "CTRL", ctrl, check=False)
    want = State.RUNNING if enable else State.PAUSED
    assert env.model.state(ch) == want
    waited = 0
    while (await env.ch_read(ch, "STATUS")) & 7 != int(want):
        assert waited < 10_000, f"ch{ch} never reached {want!r}"
        await Timer(POLL_NS, unit="ns")
        waited += POLL_NS
    await Timer(SNAPSHOT_NS, unit="ns")


async def post(env, ch, lengths):
    offsets = range(0, env.cfg.beat_bytes, 4)
    await env.post_buffers(ch, [(n + 3) & ~3 for n in lengths], offsets)
    await Timer(FETCH_NS, unit="ns")


async def send_all(env, ch, lengths):
    """Send the packets and return once the last one has left the source."""
    for n in lengths:
        await env.send(ch, env.rng.randbytes(n))
    await env.sources[ch].wait()


def lengths_for(env, count):
    rng = env.rng
    return [rng.choice([rng.randint(1, 48), rng.randint(48, 700)]) for _ in range(count)]


@cocotb.test()
async def drop_policy(dut):
    """Drop policy: packets with no descriptor, and packets while PAUSED with tokens still
    held, are dropped and counted DROP_NODESC; later packets land once descriptors return.
    Descriptors are posted at most four ahead, so each posted one is fetched before its
    packet starts."""
    env = FdmEnv(dut, test_seed(9901))
    await env.start()
    cfg = env.cfg
    ch = cfg.num_ch - 1
    await env.setup_channel(ch, ring_log2=3, stall=False)
    await Timer(SNAPSHOT_NS, unit="ns")

    await send_all(env, ch, [64, 5, 0])          # ring empty from the start
    await Timer(SNAPSHOT_NS, unit="ns")
    await env.check_counters(ch, "dropped before any descriptor")

    for step in range(3):                       # 12 descriptors through a ring of 8
        lengths = lengths_for(env, 4)
        await post(env, ch, lengths)
        await send_all(env, ch, lengths)
        await wait_head(env, ch)
        await send_all(env, ch, lengths_for(env, 2 + step))   # ring empty again: dropped
        await Timer(SNAPSHOT_NS, unit="ns")
        await env.check_counters(ch, f"round {step}")

    lengths = lengths_for(env, 4)               # four tokens held across a pause
    await post(env, ch, lengths)
    await send_all(env, ch, lengths[:2])
    await wait_head(env, ch)
    await set_enable(env, ch, False)
    await send_all(env, ch, lengths_for(env, 3))
    await Timer(SNAPSHOT_NS, unit="ns")
    await env.check_counters(ch, "paused")
    assert await env.ch_read(ch, "HEAD") == env.model.head(ch)
    await set_enable(env, ch, True)
    await send_all(env, ch, lengths[2:])
    drops = env.model.counters(ch)["DROP_NODESC"]
    assert drops == 3 + 2 + 3 + 4 + 3, f"model counts {drops} drops"
    await env.check()
    await env.check_counters(ch, "end")


@cocotb.test()
async def stall_policy(dut):
    """Stall policy: the packet after the last posted descriptor is held at TREADY until
    more are posted, then everything is delivered; likewise across a pause. Another
    channel streams meanwhile and is not held up."""
    env = FdmEnv(dut, test_seed(9902))
    await env.start()
    cfg = env.cfg
    ch, other = 0, cfg.num_ch - 1
    await env.setup_channel(ch, ring_log2=3, stall=True)
    await env.setup_channel(other, ring_log2=5)
    await Timer(SNAPSHOT_NS, unit="ns")

    for round_ in range(2):
        lengths = lengths_for(env, 7)
        target = env.model.head(ch) + 2
        await post(env, ch, lengths[:2])
        other_lengths = lengths_for(env, 6)
        await post(env, other, other_lengths)
        sender = cocotb.start_soon(send_all(env, ch, lengths))
        await wait_head(env, ch, target)
        await send_all(env, other, other_lengths)
        await wait_head(env, other)             # not held up by the stalled channel
        await Timer(5000, unit="ns")
        assert not sender.done(), "stalled packets were accepted with no descriptor"
        assert await env.ch_read(ch, "HEAD") == env.model.head(ch)
        assert env.model.pending(ch) == 0
        await env.check_counters(ch, f"round {round_} holding")
        target = env.model.head(ch) + 2
        await post(env, ch, lengths[2:4])       # two more, then the rest
        await wait_head(env, ch, target)
        await Timer(2000, unit="ns")
        assert not sender.done(), "stalled packets were accepted with no descriptor"
        await post(env, ch, lengths[4:])
        await sender
        await wait_head(env, ch)
        await env.check_counters(ch, f"round {round_} delivered")

    lengths = lengths_for(env, 3)               # held across a pause, with tokens
    await post(env, ch, lengths)
    await set_enable(env, ch, False)
    sender = cocotb.start_soon(send_all(env, ch, lengths))
    await Timer(5000, unit="ns")
    assert not sender.done(), "packets accepted while PAUSED under the stall policy"
    assert await env.ch_read(ch, "HEAD") == env.model.head(ch)
    await set_enable(env, ch, True)
    await sender
    await wait_head(env, ch, 17)

    # a zero-byte runt held for want of a descriptor keeps the one that comes, and the
    # packet queued behind it takes it
    await env.send(ch, b"")
    await env.send(ch, env.rng.randbytes(40))
    await Timer(3000, unit="ns")
    assert not env.sources[ch].idle(), "packets accepted with no descriptor posted"
    await post(env, ch, [40])
    await env.sources[ch].wait()
    assert env.model.counters(ch)["DROP_NODESC"] == 0
    assert env.model.counters(ch)["DROP_RUNT"] == 1
    assert env.model.head(ch) == 18
    await env.check()
    for i in (ch, other):
        await env.check_counters(i, "end")


@cocotb.test()
async def drop_behind_counted_apart(dut):
    """Short packets at full rate on every channel under the drop policy, with B latency so
    long that the tokens run out while hundreds of descriptors are posted: the drops count
    DROP_BEHIND and DROP_NODESC stays 0. Which packets drop is timing: a packet counts as
    taken when a record carries its time stamp, in ring order, and the model then checks
    memory, records and every counter. Then a channel with nothing posted: DROP_NODESC."""
    env = FdmEnv(dut, test_seed(9903), mem_args={"b_latency": (800, 1000)})
    await env.start()
    cfg, rng = env.cfg, env.rng
    count, posted = (100, 300) if cfg.num_ch > 2 else (200, 300)
    seen = {ch: [] for ch in range(cfg.num_ch)}
    for ch in range(cfg.num_ch):
        env.monitors[ch].callback = lambda c, pkt: seen[c].append(pkt)   # fates come later
        await env.setup_channel(ch, ring_log2=9, stall=False)
        await env.post_buffers(ch, [64] * posted, range(0, cfg.beat_bytes, 4))
    await Timer(FETCH_NS, unit="ns")
    plans = {ch: [rng.randbytes(rng.randint(16, 64)) for _ in range(count)]
             for ch in range(cfg.num_ch)}
    tasks = [cocotb.start_soon(send_packets(env, ch, plan)) for ch, plan in plans.items()]
    for task in tasks:
        await task
    while env.mem.in_flight:                          # every taken packet has its record
        await Timer(1000, unit="ns")
    await Timer(2000, unit="ns")
    env.mem.set_latency(b=(2, 40))

    for ch in range(cfg.num_ch):
        nodesc = await env.ch_read(ch, "CNT_DROP_NODESC")
        assert nodesc == 0, f"ch{ch}: CNT_DROP_NODESC {nodesc} with {posted} descriptors posted"
    dropped = {}
    for ch in range(cfg.num_ch):
        head = await env.ch_read(ch, "HEAD")
        stamps = [int.from_bytes(env.mem.read(env.ring_base[ch] + 16 * k, 8), "little")
                  for k in range(head)]
        pkts = seen[ch]
        assert len(pkts) == count, f"stimulus: ch{ch} monitor saw {len(pkts)} packets"
        taken = iter(stamps)
        want = next(taken, None)
        dropped[ch] = 0
        for pkt in pkts:
            if pkt.ts == want:
                env.model.packet(ch, pkt)
                want = next(taken, None)
            else:
                env.model.drop_behind(ch, pkt)
                dropped[ch] += 1
        assert want is None, f"ch{ch}: a record's time stamp {want:#x} matches no packet in order"
        env.monitors[ch].callback = env._on_packet
        assert dropped[ch] >= count // 4 and head >= cfg.prefetch, \
            f"stimulus: ch{ch} {dropped[ch]} of {count} dropped, HEAD {head}"
    cocotb.log.info("dropped behind: %s of %d per channel", dropped, count)
    await env.check()

    ch = 0                                             # soft reset: nothing posted now
    await env.soft_reset_request(ch)
    await env.soft_reset_wait(ch)
    await env.setup_channel(ch, ring_log2=9, stall=False)  # same ring: old records stay put
    await Timer(SNAPSHOT_NS, unit="ns")
    await send_all(env, ch, [rng.randint(16, 64) for _ in range(5)])
    await Timer(SNAPSHOT_NS, unit="ns")
    assert env.model.counters(ch)["DROP_NODESC"] == 5
    await env.check_counters(ch, "nothing posted")
    await env.check()


async def send_packets(env, ch, packets):
    for data in packets:
        await env.send(ch, data)
    await env.sources[ch].wait()
