"""Every row of every tile of the two-tile RAMs (packet FIFOs, packet-info store) written and
read twice or more: each channel streams 2.5 FIFOs in over twice its packet-info entries of
packets, one across each tile boundary; a slow B and AW/W stalls keep packets in both tiles."""
import cocotb

from fdm_bench import send_all
from fdm_env import FdmEnv, test_seed
from top_arb import W_AHEAD_BEATS

FDM_CONFIGS = ("main", "min", "main_macros")

TILE_ROWS = 128            # fakeregfile_128x64 depth
LAPS = 2.5                 # FIFO sizes per channel
SHORT_ROWS = (1, 16)       # rows of the other packets
STRADDLE_ROWS = (4, 16)    # rows a boundary packet reaches into the next tile
MEM_SLOW = {"b_latency": (100, 200), "aw_stall": 0.3, "w_stall": 0.3}   # slower than the streams
WRITE_MARGIN = 8           # aclk cycles from a packet's last stream beat to its last row written


def pkt_info_depth(cfg):
    """Packet-info entries per channel: 2 x WrSlots rounded up to a power of two (fdm_cpl)."""
    return 1 << (2 * cfg.wr_slots - 1).bit_length()


def plan_channel(cfg, rng):
    """[(start offset, bytes, first row)], rows counted from reset without wrapping. Short
    packets, and wherever the next tile boundary is near, one packet that crosses it."""
    beat = cfg.beat_bytes
    plan, row = [], 0
    while len(plan) <= 2 * pkt_info_depth(cfg) or row < LAPS * cfg.rows:
        offset = rng.randrange(0, beat, 4)
        to_edge = TILE_ROWS - row % TILE_ROWS
        if to_edge <= STRADDLE_ROWS[1]:
            rows = to_edge + rng.randint(*STRADDLE_ROWS)
        else:
            rows = rng.randint(*SHORT_ROWS)
        low = max(1, (rows - 1) * beat - offset + 1)
        plan.append((offset, rng.randint(low, rows * beat - offset), row))
        row += rows
    return plan


def rows_of(cfg, offset, length):
    return -(-(offset + length) // cfg.beat_bytes)


def held_across(env, ch, plan, addrs, ends):
    """Boundary rows (mod FIFO rows) where the FIFO held, at one time, the whole packet before
    the crossing packet and the whole packet after it. The earlier packet is unread until its
    first burst's grant, which comes only with fewer than W_AHEAD_BEATS W beats owed, so
    after the W handshake W_AHEAD_BEATS ahead of its first beat."""
    cfg, log = env.cfg, env.log
    first_beat, beats = {}, 0   # packet -> W beat index of its first data burst
    for _, awid, addr, length in log.aw_hs:
        if awid == ch:
            for k, lo in enumerate(addrs):   # AWADDR may be the buffer's beat address
                if lo - lo % cfg.beat_bytes <= addr < lo + plan[k][1]:
                    first_beat.setdefault(k, beats)
        beats += length + 1
    found = set()
    for k in range(1, len(plan) - 1):
        offset, length, row = plan[k]
        edge = (row // TILE_ROWS + 1) * TILE_ROWS
        if row + rows_of(cfg, offset, length) <= edge:
            continue   # not a crossing packet
        before = first_beat[k - 1] - W_AHEAD_BEATS
        if before >= 0 and ends[k + 1] + WRITE_MARGIN <= log.w_hs[before][0]:
            found.add(edge % cfg.rows)
    return found


@cocotb.test()
async def tiles_every_row(dut):
    env = FdmEnv(dut, test_seed(3301), mem_args=MEM_SLOW, bus_log=True)
    await env.start()
    cfg, rng = env.cfg, env.rng
    plans, addrs = {}, {}
    ends = {ch: [] for ch in range(cfg.num_ch)}

    def on_packet(ch, pkt):   # aclk cycle of each packet's last stream beat
        ends[ch].append(env.log.cycle)
        env._on_packet(ch, pkt)

    for ch in range(cfg.num_ch):
        plans[ch] = plan_channel(cfg, rng)
        await env.setup_channel(ch, ring_log2=(len(plans[ch]) - 1).bit_length())
        addrs[ch] = []
        for offset, length, _ in plans[ch]:
            addrs[ch].append(env.alloc((length + 3) & ~3, offset))
            env.post(ch, addrs[ch][-1], (length + 3) & ~3)
        await env.write_tail(ch)
        env.monitors[ch].callback = on_packet
    tasks = [cocotb.start_soon(send_all(env, ch, [rng.randbytes(n) for _, n, _ in plans[ch]]))
             for ch in range(cfg.num_ch)]
    for task in tasks:
        await task
    await env.check()

    boundaries = {edge % cfg.rows for edge in range(TILE_ROWS, cfg.rows + 1, TILE_ROWS)}
    for ch, plan in plans.items():
        records = len(env.model.records(ch))
        assert records == len(plan) > 2 * pkt_info_depth(cfg), \
            f"ch{ch}: {records} records for {len(plan)} packets, " \
            f"{pkt_info_depth(cfg)} packet-info entries"
        offset, length, row = plan[-1]
        rows = row + rows_of(cfg, offset, length)
        assert rows >= 2 * cfg.rows, f"ch{ch}: {rows} FIFO rows, not every row twice"
        held = held_across(env, ch, plan, addrs[ch], ends[ch])
        cocotb.log.info("ch%d: %d packets, %d FIFO rows, held across rows %s", ch, len(plan),
                        rows, sorted(held))
        assert held == boundaries, \
            f"ch{ch}: FIFO held packets both sides of rows {sorted(held)} only, tile boundaries " \
            f"at rows {sorted(boundaries)}"
