Unit interfaces
===============

What passes between the units of ``fdm_top``. Port names are those of
``rtl/fdm_top.sv``; types and widths are in ``rtl/fdm_pkg.sv``. N = channels,
B = beat (row) bytes, OFF = log2(B), R = FIFO rows, pointers are R-row
pointers with one wrap bit (``RowBits + 1`` bits, row address = low bits).

General rules

* Active-low asynchronous resets, de-asserted synchronously (``fdm_rst_sync``).
* valid/ready pairs follow AXI rules: valid and payload hold until ready.
* A *pulse* is high for one cycle per event. A *level* holds.
* Every top-level output is a flop. Internal unit-to-unit paths may be
  combinational but every unit registers what it sends across a long path.
* All per-channel core units clear that channel's state while
  ``ch_flush[i]`` is high and do nothing else for it.

Resets and domain levels (made in ``fdm_top``)
----------------------------------------------

============== =========== ====================================================
signal         domain      meaning
============== =========== ====================================================
a_rst_n        aclk        core reset (``aresetn`` through ``fdm_rst_seq``)
a_ch_rst_n[i]  aclk        channel i's FIFO core half; low longer for a stream
                           clock that did not run through the block reset
w_port_rst_n   wb_clk      Wishbone port and ``irq`` (``wb_rstn``, at once)
w_rst_n        wb_clk      control registers (``wb_rstn``, on an edge)
w_blk_rst_n    wb_clk      control snapshot ends (from ``a_rst_n``); low is also
                           "core in reset": clear enable, TAIL, request, baselines
w_cnt_rst_n[i] wb_clk      counter end of channel i (from ``a_ch_rst_n[i]``)
s_blk_rst_n[i] s_clk[i]    block reset in stream domain i (from
                           ``a_ch_rst_n[i]``): FIFO write half, token/status
                           FIFO ends, snapshot ends, counters
s_frm_rst_n[i] s_clk[i]    ``s_rstn[i]``: monitor, skid, packer framing only
wb_up          aclk        0 while ``wb_rstn`` is low: soft reset of every channel
s_up[i]        aclk        0 while the framing reset of stream i is on: soft reset
                           of channel i (also while ``a_ch_rst_n[i]`` is low)
s_up_wb[i]     wb_clk      0 from ``s_rstn[i]`` until stream i has taken and
                           released its framing reset: channel i's status is
                           not fresh (soft reset reads pending)
============== =========== ====================================================

``fdm_rst_seq`` holds ``a_rst_n`` and ``a_ch_rst_n`` low from any ``aresetn`` pulse
until it has sampled ``w_blk_rst_n`` and every ``s_blk_rst_n[i]`` low (or, for a
stream, 4096 aclk cycles have passed; that channel is released once its stream is
seen in reset). The groups fed from it, and ``w_rst_n``, assert on an edge of their
clock two edges after their source (``fdm_rst_sync`` with ``SyncAssert``).

The three levels are ``fdm_rst_level``: an ``fdm_rst_sync`` clocked by the receiving
domain, then an ``fdm_sync`` there, so both edges are synchronous and a pulse of any
length gives a low level of at least one receiving cycle (low within two cycles of
its source falling, high three to four cycles after it rises). The source is the
other domain's synchronized reset (``w_rst_n``, ``s_frm_rst_n[i]``), except
``s_up_wb[i]``, which takes ``fdm_rst_taken``'s flop: cleared by the ``s_rstn[i]``
pin, set once the synchronizer's sync stage and both assert flops (the last is
``s_frm_rst_n[i]``) are high again.

Ingress to packet FIFO (stream domain, per channel)
---------------------------------------------------

``pk_*``: one beat of kept bytes per handshake ``pk_valid && pk_ready``.

============ ===================================================================
pk_first     first beat of a packet that holds a token; the packer starts a new
             row at byte offset ``pk_off`` (the token's start offset)
pk_data      kept bytes packed to the low end, first byte in [7:0]
pk_nbytes    0..4 bytes valid in ``pk_data``; 0 on an empty final beat and on
             beats whose bytes are all past ``tok_len`` (truncated)
pk_commit    the packet has reached its commit point, this beat included: kept
             stream bytes, truncated ones too, >= RUNT_MIN latched at the first
             beat. It may ride a beat with ``pk_nbytes = 0``. Once high it stays
             high to the packet's end.
pk_last      packet ends with this beat
pk_runt      with ``pk_last``: the packet never committed; the packer rewinds
             ``wr_ptr`` to ``commit_ptr``; no status entry; token kept
pk_bytes     with ``pk_last``: bytes written (after truncation)
pk_flags     with ``pk_last``: ``fdm_flags_t`` of the packet
pk_ts        with ``pk_last``: time stamp sampled at the first beat's handshake
pk_ready     packer can take a beat: row space, status FIFO space (at a last
             beat that is not a runt), and no row write pending from the
             previous beat
============ ===================================================================

``tok_valid/len/off`` is the head of the token FIFO (stream side); the
ingress pops it with ``tok_pop`` (pulse) in the cycle of the handshake of
``pk_last && !pk_runt``. A runt keeps its token. Bytes past ``tok_len`` are
discarded and set ``trunc``.

``s_run`` (channel RUNNING), ``s_stall`` (policy), ``s_posted`` (TAIL differs from
the next token's index, from fdm_desc ``posted``), ``s_runt_min``, ``s_idle_gap`` come
from the core through a handshake snapshot. ``s_flush`` is
high while the stream half of the FIFO is being flushed for a soft reset; the
ingress then discards the open packet to its end (framing kept) and sends no
``pk_*`` beats for it. A first beat held by the stall policy is not yet open: it
waits through the flush and starts a packet after the next enable, or is dropped
whole once the policy is drop. The ingress also discards the open packet after its
block reset ``s_blk_rst_n`` (the FIFO write half restarts at zero).

Packet FIFO core side (aclk, per channel)
-----------------------------------------

=========== =====================================================================
pub_ptr     published row pointer, binary, after gray decode; moves by at most
            one row per ``s_clk`` cycle and never backwards except at a flush
st_*        head of the status FIFO: ``st_end`` (row pointer one past the
            packet's last row), ``st_bytes``, ``st_flags``, ``st_ts``;
            ``st_valid`` while an entry is visible; ``st_pop`` pulse removes it.
            fdm_burst pops after the packet's last burst is granted (or while
            discarding in HALTED).
rd_en/addr  RAM read; ``rd_data`` is valid the cycle after ``rd_en``
free_en     pulse: one more row is free (rows are freed in order, at most one
            per cycle per channel)
tok_push    pulse from fdm_desc with ``tok_push_len/off``: a valid descriptor
            entered a prefetch slot. The token FIFO has ``Prefetch`` entries
            and never overflows (tokens <= valid slots).
flush_req   level from fdm_cpl (= ``ch_flush[i]``). Both halves reset their
            pointers; ``flush_done`` rises when the stream half has acknowledged
            and every pointer crossing back reads zero, and stays high until
            ``flush_req`` falls (four-phase). ``flush_ack`` is that acknowledge
            in aclk; a new request waits for it to fall.
=========== =====================================================================

Packet layout: a packet starts on a new row at offset ``addr[OFF-1:0]`` of its
buffer, so row k of the packet is the memory beat at ``(addr & ~(B-1)) + B*k``;
the packet has ``ceil((off + bytes) / B)`` rows.

Descriptors (fdm_desc, aclk)
----------------------------

============== ==================================================================
ring_base/log2 latched per channel on ``ch_start[i]``
tail           live from the control snapshot
head           from fdm_cpl
tok_push/len   one pulse per valid descriptor, in ring order (off = addr[OFF-1:0])
posted         level, registered: TAIL differs from the ring index of the next
               token to send and no poison slot has stopped fetching (for
               DROP_BEHIND)
hd_*           oldest valid prefetch slot not yet popped: buffer address, length,
               record address (latched base + 16 x slot);
               ``hd_valid`` low when the oldest slot is poison or there is none
hd_pop         pulse from fdm_burst when the packet's last burst is granted; the
               next slot shows from the next cycle at the earliest
poison_*       the oldest unconsumed slot is poison: ring index and cause
               (``CauseRd*`` or ``CauseDesc*``); fetching has stopped
overrun        level, TAIL - HEAD > ring size while RUNNING or PAUSED
rd_busy        level: a read for the channel is decided, issued or has beats due
unexp_r        pulse: R beat on an ID with no read outstanding (consumed)
============== ==================================================================

Fetching runs only while RUNNING, over ``[fetch, TAIL)`` with
``fetch - HEAD < 2^RING_LOG2`` and at most ``Prefetch`` slots fetched or in use.
One AR per descriptor (16 bytes: one beat on 128-bit data, two on 64-bit),
``ARID`` = channel, ``RREADY`` always high (space reserved before AR).

Burst engine to completion (aclk)
---------------------------------

Record request, fdm_cpl -> fdm_burst: ``rec_valid/rec_ready`` with
``rec_ch``, ``rec_addr`` (16-byte aligned) and ``rec_data`` (128 bits:
[63:0] time stamp, [95:64] bytes, [127:96] status word). The handshake is the
grant: the record takes the slot its packet's last data B handed it, no new one,
so ``rec_ready`` is tied high (``fdm_cpl`` asserts it for every request); it enters
the W order queue and on 64-bit data is a two-beat burst, low half first.

Tags, fdm_burst -> fdm_cpl: one ``tag_valid`` pulse per grant, data or record,
in grant order (= AW order), within a cycle of the grant. ``tag_rec`` marks a
record; ``tag_last`` marks the last data burst of a packet and then
``tag_rec_addr``, ``tag_bytes``, ``tag_flags``, ``tag_ts`` describe
the packet for its completion record.

Write slots, fdm_cpl -> fdm_burst, all registered. fdm_burst owns the count:
+1 per data grant, minus ``slot_free`` and ``slot_release``; data is granted while the
count is below WrSlots and the W backlog is under its cap (block specification,
Packet path in brief), records whatever either is.

================ ============================================================
slot_free        pulse per B that retires a write and frees its slot
slot_hand        pulse per last data B that makes a record due (all OKAY,
                 RUNNING or PAUSED): the slot passes to the record and is freed
                 by the record's B; fdm_burst uses it in checks only
slot_release     count (0..WrSlots) of handed slots freed without a record: the
                 channel started DRAINING while the record was due or read
================ ============================================================

AW and WLAST handshakes, bus -> fdm_cpl, registered in fdm_cpl: ``aw_done`` (AWVALID
and AWREADY) with AWID, ``wlast_done`` (WVALID, WREADY and WLAST) with ``w_ch``, the
channel fdm_burst sends beside each W beat. Per ID it counts AW handshakes minus Bs taken
and WLAST handshakes minus Bs taken (0..WrSlots each, flops); a B is taken, and pops its
tag, only while both are non-zero. Any other B, also one for a write whose tag is in but
whose AW or WLAST is still held, frees nothing and sets ``unexp_b``.

Channel state (fdm_cpl, aclk)
-----------------------------

=========== ====================================================================
ch_state    ``fdm_state_e`` per channel, registered
ch_run      state == RUNNING
ch_active   state == RUNNING or PAUSED (data grants allowed)
ch_start    pulse on DISABLED -> RUNNING (fdm_desc latches the ring)
ch_flush    level during the flush phase of a soft reset (see flush_req)
head        HEAD per channel
=========== ====================================================================

Who acts in which state:

========== ========== ============== =============== ===========================
state      AR fetch   data grants    records         ingress at packet start
========== ========== ============== =============== ===========================
DISABLED   no         no             no              drop/stall policy
RUNNING    yes        yes            yes             token or policy
PAUSED     no         yes            yes             drop/stall policy
HALTED     no         no; rows and   only packets    drop/stall policy
                      status         whose data all
                      discarded      returned OKAY
                                     before the halt
DRAINING   no         no             no              drop/stall policy
========== ========== ============== =============== ===========================

Soft reset: DRAINING waits four cycles (units see the state change), then until
the channel's tag FIFO is empty, no record is pending, ``rd_busy`` and ``flush_ack``
are low, and ``wb_up`` / ``s_up[i]`` are high again; then ``ch_flush`` until
``flush_done``; then HEAD = 0, indices 0, ``sr_echo`` = the request, ``rst_done``
one gray step on, DISABLED. Cause and ERR_INDEX stay readable until the channel is
next started.

Control (fdm_wb)
----------------

``ctl[i]`` (``fdm_ch_ctl_t``) is delivered in the core domain by
``fdm_hs_sync``; ``sts[i]`` (``fdm_ch_sts_t``) and ``glb_sts`` return the same
way; ``cnt[i]`` (``fdm_cnt_t``) crosses from stream domain i. Values in
``ctl`` are already saturated (``max_beats`` in beats, 1..limit/B).

``ctl[i].valid`` is 1 in every snapshot the control domain sends. In the core it
reads 0 in the reset value and until the first transfer after the core reset (the
control source end is reset with the block and launches only after the clears);
``fdm_chctl`` acts on enable and the soft-reset toggle only while it is 1, and a
channel starts only once a valid snapshot has shown enable = 0.

Each ``fdm_hs_sync`` resets only its request and acknowledge toggles (and the
destination copy, to the source's reset state); the held bundle changes only at a
launch, and a source launches only once its acknowledge synchronizer holds the real
acknowledge (third edge after its reset). Both ends of every instance reset on the
same block-reset event; ``wb_rstn`` and ``s_rstn[i]`` reset none.

In the control domain the status snapshot is *fresh* from the second
``sts_update`` after its own reset, ``w_blk_rst_n`` and ``s_up_wb[i]`` are all high
(the first may have been captured before the reset). Until then, while it shows
DRAINING, and in the cycle a step of ``rst_done`` (a 2-bit gray count of drain ends,
compared with the last value acted on) is applied, a soft reset is pending:
CTRL.soft_reset reads 1 and enable = 1 and TAIL writes get ERR (ring writes only for
a requested soft reset).
