Fafnir-DMA block specification
==============================

The block as built in ``rtl/``. Signal-level contracts between the units are in
:doc:`interfaces`; review findings R1..R19 are in :doc:`design_review`.

.. contents::
   :local:
   :depth: 1

Overview
--------

Fafnir-DMA moves packets from N AXI4-Stream ports, each on its own clock, into
memory buffers that software posts on one descriptor ring per channel, and writes
a completion record back into the ring for every packet.

* 32-bit AXI4-Stream slaves with TKEEP and TLAST; a 64-bit time stamp is sampled
  at each packet's first beat.
* Hardened ingress: protocol violations, bad TKEEP, runts, over-length packets and
  missing TLAST are contained in the channel and reported with the packet.
* A dual-clock packet FIFO per channel; AW issues only when the whole burst is in
  the FIFO, so W never waits on a sensor.
* Weighted round-robin over channels, bursts split at every 4 KiB boundary and at
  a programmable maximum, unaligned starts and ends by WSTRB.
* Write slots taken at the grant; one AXI ID per channel, so B returns in order
  per channel.
* A completion record only after every data write of the packet returned OKAY;
  SLVERR or DECERR halts that channel alone.
* Wishbone B4 pipelined control slave, interrupt coalescing by count and time.

Bus rules are those of *AXI4, AXI4-Lite & AXI-Stream*, sections 5.1 (handshake),
5.4 (bursts, IDs and ordering) and 5.5 (AXI4-Stream), and of *Wishbone B4*,
pipelined mode; the ingress enforces them on its inputs.

Block diagram
~~~~~~~~~~~~~

::

               +-------------+ pk_* +-------------+ pub_ptr +-----------------+
  s_axis[i] -->| fdm_ingress |----->| fdm_pktfifo |  st_*   |    fdm_burst    |------ AW, W ----> m_axi
  s_ts[i] ---->| monitor     |<-tok-| packer, RAM |-------->| size x N, WRR,  |
  tready <-----| skid, claim |      | status, tok |<-rd,free| slots, W pipe   |
               +-------------+      +-------------+         +-----------------+
                  |     ^             |         ^ tok_push     ^ hd_*   | tag_*  ^ rec_*
                  |     +-------------+         |              |        v        |
                  |  run, policy,             +-+--------------+---+  +----------+--+
                  |  RUNT_MIN, IDLE_GAP,      |     fdm_desc       |  |   fdm_cpl   |<-- B
                  |  flush                    | fetch, check,      |  |  chctl x N  |
                  |               m_axi AR <--| slots x N          |  |  pkt info   |
                  |               m_axi R  -->|                    |  +------+------+
                  |                           +--------------------+         | sts
                  |                                                          v
                  |          ctl to the core units <==========hs=======> +--------+
                  +-- counters =============================hs==========> | fdm_wb |---> irq
                                                                         +--------+
                                                                             ^ Wishbone B4

fdm_ingress and the FIFO write half run on ``s_clk[i]``, fdm_wb on ``wb_clk``, the
rest on ``aclk``. ``==hs==`` is a handshake bundle synchronizer; the FIFO crossings
are under `Clock domains and crossings`_.

Configurations
~~~~~~~~~~~~~~

One ``fdm_cfg_t`` in ``rtl/fdm_pkg.sv``; ``fdm_top`` defaults to robot-main,
``fdm_top_min`` wraps robot-min with its AXI types. The AXI types take their widths from
the configuration, and ``fdm_top`` checks every one against its ``Cfg`` at elaboration.

============================== ============================ ============================
item                           robot-main (``CfgMain``)     robot-min (``CfgMin``)
============================== ============================ ============================
channels                       8                            2
AXI data (FIFO row) width      128 bits                     64 bits
AXI address width              40                           32
AXI ID width (ID = channel)    3                            1
packet FIFO per channel        4 KiB, 256 rows              1 KiB, 128 rows
writes in flight               16                           4
descriptors prefetched         4 per channel                4 per channel
W backlog cap ``WAheadBeats``  16 beats                     16 beats
descriptor read                1 beat                       2 beats
completion record write        1 beat                       2 beats, low half first
MAX_BURST limit                2048 bytes                   512 bytes
RUNT_MIN limit                 4064 bytes                   1008 bytes
MAX_BURST reset value          256 bytes = 16 beats         256 bytes = 32 beats
packet FIFO RAM (per channel)  2 x 2 ``fakeregfile_128x64`` 1 ``fakeregfile_128x64``
completion packet-info store   256 x 192 bits, 2 x 3 macros 16 x 128 bits in flops
============================== ============================ ============================

Limits follow ``max_burst_limit`` = min(4 KiB, 256 beats, FIFO / 2) and
``runt_min_limit`` = FIFO bytes - 2 rows. RAMs map to macros only with
``FDM_ASAP7_MACROS`` defined: in synthesis, and in the ``main_macros`` test build
(robot-main on the macro's simulation model, ``dv/gl/fakeregfile_128x64.v``); the other
builds use the wrapper's own array. Every simulation checks that a read hits a row
written since the write-domain reset and not one whose write clock edge falls in the
read clock cycle ending at the read edge.

MAX_BURST resets to 256 bytes. Longer bursts tolerate a slower memory (``make bench``,
robot-main, 1,500-byte packets at full rate: 243 cycles of B latency at 256 bytes, 706
at 2,048), but a record's AW still follows the AWs granted before it:
when eight or more records follow one data burst into a memory that holds AWREADY low
with 8 AWs waiting for W, the last record waits for that whole burst (*Record latency*
in `Packet path in brief`_), which above 256 bytes can pass the 64-cycle target. 256
bytes keeps the target (at most 51 cycles) and still tolerates twice the specified
100-cycle B latency; software with a slower memory raises MAX_BURST.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 30 10 48

   * - unit
     - modules
     - domain
     - job
   * - ingress
     - ``fdm_ingress``, ``fdm_ingress_mon``, ``fdm_skid``
     - stream
     - raw-bus monitor, registered skid on TREADY, token claim, drop/stall policy,
       truncation, runt and idle close, byte packing, counters
   * - packet FIFO
     - ``fdm_pktfifo``, ``fdm_ram_1r1w``, ``fdm_cdc_fifo``
     - both
     - packer into rows at the buffer's offset, commit/rewind, publish rule, status
       FIFO, token FIFO, flush
   * - descriptor
     - ``fdm_desc``
     - core
     - ring fetch over AR/R, validation, prefetch slots, poison slots, tokens
   * - burst
     - ``fdm_burst``, ``fdm_burst_size``, ``fdm_burst_arb``, ``fdm_burst_w``
     - core
     - per-channel cursor and sizing, WRR, write slots, AW queue, W pipeline
   * - completion
     - ``fdm_cpl``, ``fdm_chctl``
     - core
     - B tag FIFOs, packet info, records, HEAD, channel state, cause, drain
   * - control
     - ``fdm_wb``, ``fdm_wb_ch``, ``fdm_wb_irq``
     - control
     - Wishbone slave, registers, snapshots, coalescing, ``irq``

Shared wrappers: ``fdm_fifo`` (flop FIFO), ``fdm_sync``, ``fdm_hs_sync``,
``fdm_rst_sync``, ``fdm_rst_level``. ``fdm_top`` only wires the units and synchronizes resets;
``fdm_top_min`` is robot-min.

What passes between them (signals in :doc:`interfaces`):

====================== ============================================================
path                   content
====================== ============================================================
ingress -> FIFO        ``pk_*``: 0-4 packed bytes per beat, first/last/commit/runt,
                       and at the last beat the byte count, flags and time stamp
FIFO -> ingress        token head {length, start offset}, popped at the packet end
desc -> FIFO           one token per valid descriptor, in ring order
FIFO -> burst          published row pointer, status head {end row, bytes, flags,
                       time stamp}, RAM read port; burst returns ``st_pop``, ``free``
desc -> burst          head slot {buffer address, length, record address, index};
                       burst returns ``hd_pop`` when the last burst is granted
burst <-> cpl          one tag per grant in AW order; record requests from cpl
                       (the handshake is the grant); ``slot_free`` per retiring B
desc -> cpl            poison slot at the head, RING_OVERRUN, reads busy
cpl -> all core units  channel state, start pulse, flush level, HEAD
control <-> core       control snapshot per channel; status and global snapshots
====================== ============================================================

Packet path in brief
~~~~~~~~~~~~~~~~~~~~

*Ingress.* The monitor and packer sit in front of the skid, on the raw bus. The
claim stage works off the skid's output flops and the token head (see
`Departures from the architecture plan`_). A packet takes the head token at its
first beat if the channel is RUNNING. RUNT_MIN (latched at the first beat) is
compared with the kept bytes the packet brings on the stream, bytes cut by
truncation included: the packet commits when that count reaches RUNT_MIN, so a
packet longer than a buffer shorter than RUNT_MIN is delivered truncated, and a
packet below RUNT_MIN is a runt whatever the buffer length. Zero bytes never
commit.

*Packet FIFO.* A packet starts on a new row at byte offset ``addr mod B``, so row
k is the memory beat at the buffer's beat address + k. ``wr_ptr`` runs ahead of
``commit_ptr`` until the commit point; a runt rewinds ``wr_ptr``. The published
pointer steps one row per ``s_clk`` toward ``commit_ptr`` and never past the end
row of the oldest status entry the core has not popped. FIFO full back-pressures
TREADY whatever the policy; a full status FIFO holds only a committed packet's last
beat, never a runt's (idle close included), which pushes no status.

*Burst.* Per channel, two registered stages size the next burst:

``n = min(MAX_BURST, beats to the 4 KiB boundary, buffer rows left, packet rows left if known)``

and request when ``n`` rows are usable (without the status, only rows followed by
another published row). The grant takes a write slot and advances the cursor.
The second stage also registers the cursor, buffer rows and rows granted after the
burst, so the grant only selects them; a claimed buffer's rows are rounded up a
cycle after the claim, so no wide add follows the slot or grant mux.
Data bursts take any free slot; none is kept back for records. A packet's last
data B that makes its record due does not free its slot: the slot passes to the
record (``slot_hand``), whose grant takes none, so a record never
waits for a slot, whatever data took meanwhile; the record's B frees it. A record
dropped because its channel starts DRAINING frees its slot (``slot_release``, a
registered count). Records are granted ahead of data. WSTRB is the first-beat mask
AND the last-beat mask, the last also clamped to the buffer end.

*W backlog.* ``w_owed`` counts the W beats granted, data and records, and not yet
handshaken on W; a grant counts in its own cycle (a sum per channel beside the
arbiter, selected by the grant), a W handshake a cycle later (registered, so WREADY
is not on the grant path). Data is granted only while ``w_owed`` < ``WAheadBeats``
(``fdm_cfg_t``, 16 on both configurations); the compare leaves out the burst being
granted, so a burst longer than the cap still goes once the count is under it.
Records ignore the cap. W never idles for it: the cap reopens with at least 14 beats
still owed, and the next grant's first beat is on W 6 cycles later. Grants, AWs, W
bursts and tags keep one order.

*Record latency.* From a packet's last data B to its record's AWVALID, with WREADY
high and a memory that takes an AW while fewer than 8 of its AWs wait for their last
W beat:

``L <= 4 + 5 + (WAheadBeats - 1) + 3 = 27`` cycles, plus MAX_BURST in beats when 8 or
more records follow one data burst, plus 1 (robot-min 2) per record ahead beyond 7.

4 is the B to the record grant, 5 a grant to its first W beat, ``WAheadBeats - 1`` the
beats owed ahead of the last data grant, 3 the AW register and the memory's accept.
robot-main at 256 bytes: 27, 43 with 8 records behind one burst, 51 with 15 records
ahead; at 2,048 bytes up to 163. robot-min's 4 write slots never fill such a memory,
so the cap takes no part in its latency. Under WREADY back-pressure the beat terms
stretch by the inverse of the W acceptance rate.

*Completion.* All writes of a channel share its AWID, so its Bs pop its tag FIFO in
order. A tag enters at the grant, before its AW and W go out, so a B is taken only
while its ID has more AW handshakes and more WLAST handshakes than Bs taken (flop
counts per ID), as a slave may answer only then; any other B, one for a write still
held on AW or W included, is stray. A B taken early would free a slot whose write still
holds an AW or W order queue entry. When the last data B of a packet returns and every
B of the packet was OKAY, the record is built from the packet-info store at the slot's
record address and requested. HEAD advances only on an OKAY record B whose index
equals HEAD.

AXI master usage: AWID/ARID = channel, INCR, AxSIZE = bus width, AxLOCK, AxCACHE,
AxPROT, AxQOS = 0; BREADY and RREADY are always high (R space is reserved before
AR). W may lead its AW while AWREADY is low; AWVALID never waits for WREADY. Every
output port, TREADY included, is a flop.

Clock domains and crossings
---------------------------

======== ================ ==========================================================
domain   clock, reset     contents
======== ================ ==========================================================
stream i ``s_clk[i]``     ingress, packer, FIFO write half, token read end, status
                          write end, counters
core     ``aclk``         FIFO read half, fdm_desc, fdm_burst, fdm_cpl
control  ``wb_clk``       fdm_wb register file, coalescing, ``irq``
======== ================ ==========================================================

=============================== ================================ ============================
crossing                        mechanism                        where
=============================== ================================ ============================
packet rows, stream -> core     dual-clock RAM, 1-cycle read     ``fdm_pktfifo`` ``u_ram``
published rows, stream -> core  gray pointer, 2-flop per bit,    ``fdm_pktfifo``
                                one step per ``s_clk``           ``gen_pub_sync``
freed rows, core -> stream      gray pointer, 2-flop per bit,    ``fdm_pktfifo``
                                one step per ``aclk``            ``gen_free_sync``
packet status, stream -> core   4-entry gray-pointer flop FIFO   ``fdm_pktfifo``
                                                                 ``u_status_fifo``
tokens, core -> stream          4-entry gray-pointer flop FIFO   ``fdm_pktfifo``
                                                                 ``u_token_fifo``
run, policy, posted, RUNT_MIN,  handshake bundle, latest wins    ``fdm_pktfifo``
IDLE_GAP, core -> stream                                         ``u_ctl_sync``
flush request / acknowledge     2-flop levels, four-phase        ``fdm_pktfifo``
                                                                 ``u_flush_req_sync``,
                                                                 ``u_flush_ack_sync``
channel control, WB -> core     handshake bundle, latest wins    ``fdm_wb_ch`` ``u_ctl_sync``
channel status, core -> WB      handshake bundle, resampled      ``fdm_wb_ch`` ``u_sts_sync``
global error, core -> WB        handshake bundle, resampled      ``fdm_wb`` ``u_glb_sync``
counters, stream -> WB          handshake bundle, resampled      ``fdm_wb_ch`` ``u_cnt_sync``
soft-reset request / echo       toggle bits in the control and   ``fdm_wb_ch``, ``fdm_chctl``
                                status snapshots
block reset                     ``fdm_rst_seq`` closed loop,     ``fdm_top`` ``u_rst_seq``
                                ``fdm_rst_sync`` per group
reset levels into other         ``fdm_rst_level``: ``wb_up``,    ``fdm_top``
domains                         ``s_up[i]``, ``s_up_wb[i]``
=============================== ================================ ============================

Every crossing gray pointer is a source-domain register that moves by at most one
code step per source cycle (asserted in ``fdm_pktfifo`` and ``fdm_cdc_fifo``);
only a flush clears it, and then both sides hold zero before either moves again.
A snapshot carries every field of one channel, so the core never sees a new TAIL
with an old ring base.

Resets
~~~~~~

All resets are active low and de-assert through ``fdm_rst_sync``. A group whose
neighbours in the same clock keep running and sample its flops asserts on an edge of
that clock (``SyncAssert``), so no flop samples one that resets mid-cycle.

================== ======== ========================== ======================================
reset group        clock    asserts                    contents
================== ======== ========================== ======================================
``a_rst_n``        aclk     with ``aresetn``           fdm_desc, fdm_burst, fdm_cpl, control
                                                       snapshot end
``a_ch_rst_n[i]``  aclk     with ``aresetn``           core half of ``fdm_pktfifo`` i
``s_blk_rst_n[i]`` s_clk[i] 2nd edge after             FIFO write half, token and status
                            ``a_ch_rst_n[i]``          ends, snapshot end, counters; the open
                                                       packet is discarded to its end
``s_frm_rst_n[i]`` s_clk[i] 2nd edge after             monitor, skid, claim, packer framing
                            ``s_rstn[i]``
``w_port_rst_n``   wb_clk   with ``wb_rstn``           Wishbone port (STALL, ACK, ERR, DAT),
                                                       ``irq``
``w_rst_n``        wb_clk   2nd edge after the port    registers, coalescers, status tracking
``w_blk_rst_n``    wb_clk   2nd edge after ``a_rst_n`` status and global ends, control
                                                       source
``w_cnt_rst_n[i]`` wb_clk   2nd edge after             counter end of channel i
                            ``a_ch_rst_n[i]``
================== ======== ========================== ======================================

The block reset is a closed loop (``fdm_rst_seq``, aclk). Any ``aresetn`` pulse the
cell library accepts clears ``a_rst_n`` and every ``a_ch_rst_n[i]``; they stay low
until the sequencer has sampled ``w_blk_rst_n`` and each ``s_blk_rst_n[i]`` low after
the pulse (two-flop syncs reset by the pulse), then rise in one aclk edge:

::

    aresetn          ~~\_/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
    a_rst_n,         ~~\________________________/~~~~~~~~~~~~~   aclk
    a_ch_rst_n[i]
    w_blk_rst_n      ~~~~~\______________________:___/~~~~~~~~   2nd wb_clk edge, 4th after
    s_blk_rst_n[i]   ~~~~~~~~~\__________________:_____/~~~~~~   2nd s_clk edge, 4th after
                               seen low ->     release

So at every release both ends of every crossing are in reset, and no width rule
applies. The core leaves reset at most two periods of the slowest stream clock or
of ``wb_clk``, plus four aclk cycles, after the pulse; the streams four of their
edges after that. A group released for one edge when a new pulse
lands during its release changes no crossing register in that edge (asserted:
``fdm_pktfifo`` ``a_first_edge_quiet``, ``fdm_cdc_fifo``, ``fdm_hs_sync``).

Stream clocks run from 0 (stopped) to 200 MHz. A stream block reset not seen within
4096 aclk cycles (8.2 us at 500 MHz: a clock slower than about 0.4 MHz, or stopped) is
left behind: the core and control leave reset, and only that channel waits.
``a_ch_rst_n[i]`` stays low, so its FIFO core half, stream block group and counter
end stay in reset; the core treats it as under ``s_rstn[i]`` (DRAINING, soft reset
pending, counters read 0). When the clock runs, the stream side takes the reset at
its second edge (the synchronizer's first flops were cleared asynchronously), the
sequencer releases the channel and it drains and flushes as after ``s_rstn[i]``.
``aclk`` and ``wb_clk`` must run.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - reset
     - resets
     - other domains see
   * - ``aresetn``
     - every block-reset group above: core, FIFO core halves, stream blocks,
       control snapshot and counter ends
     - control: ``w_blk_rst_n`` low clears enable, TAIL and the soft-reset request,
       makes the ring registers writable and re-baselines status, coalescer and
       error bit; the registers keep their values; an accepted Wishbone cycle
       completes
   * - ``wb_rstn``
     - control port at once (STALL high, no ACK, ``irq`` low), then the registers
       to reset values; the snapshot ends are kept
     - core: ``wb_up`` low is a soft reset of every channel
   * - ``s_rstn[i]``
     - channel i's monitor, skid, claim and packer framing only
     - core: ``s_up[i]`` low is a soft reset of channel i; control: soft reset
       pending until stream i has taken and released its framing reset and the
       drain it causes is done

After ``wb_rstn`` STATUS, ERR_INDEX, HEAD, the counters and GLB_ERR read the value
last delivered: a snapshot is at most 3 source plus 6 ``wb_clk`` cycles old (status
about 66 ns at 500/100 MHz; counters about 360 ns at a 10 MHz stream clock). After
``aresetn`` the snapshot ends hold their reset values, which are the core's and
stream's reset state, until the first transfers arrive. A request the register file
takes after the port has entered reset gets no response and is undone by the reset.

Another domain sees ``wb_rstn`` or ``s_rstn[i]`` as a level (``fdm_rst_level``): a
reset synchronizer clocked by the receiving domain catches a pulse of any length,
and a two-flop sync after it makes both edges synchronous. The level is taken from
the source domain's synchronized reset (``w_rst_n``, ``s_frm_rst_n[i]``), so one
synchronizer decides whether a runt pulse happened and the core drains exactly for
the framing resets the stream side took. ``s_frm_rst_n[i]`` is low for at least one
``s_clk[i]`` period. The control domain takes a level that falls with the
``s_rstn[i]`` pin and rises only once ``s_frm_rst_n[i]`` has been low and is high
again (``fdm_rst_taken``, a flop in ``s_clk[i]``): pending starts early and ends only
after the core has seen that framing reset.

A soft reset started by ``wb_rstn`` or ``s_rstn[i]`` waits, after its drain, for
that reset to be released, and for the last flush acknowledge to have fallen, before
it flushes. Its end steps ``rst_done`` in the status snapshot, a 2-bit gray count (at
most three drains end between two snapshots), and the control domain then clears
enable and TAIL as it does for a requested soft reset. After ``s_rstn[i]`` the stream
side drops every packet (not running, drop policy, whatever CTRL says) until that
flush reaches it, so the rest of a cut packet never frames as a new one
(``fdm_pktfifo``).

The control source end is reset with the block after the core and launches only
after the clears, so the core trusts control snapshots (``valid``) from the first
transfer after its reset; until then neither enable nor the soft-reset toggle acts,
and a channel starts only after a trusted snapshot with enable low (``need_low``).

Input rules: ``aclk`` and ``wb_clk`` run during and after every reset; ``aresetn`` is
asserted at power-up; ``aresetn``, ``s_rstn[i]`` and ``wb_rstn`` may be of any width
the cell library accepts. The stream source is reset with ``s_rstn[i]``; TREADY is a
flop that is low in reset.

Descriptors and completion records
----------------------------------

Each ring entry is 16 bytes, little endian. Software writes a descriptor; the
block writes the completion record over it.

======= ====================================== ======================================
bytes   descriptor (software)                  completion record (block)
======= ====================================== ======================================
0-7     buffer address; bits at and above      ``s_ts[i]`` in the cycle of the first
        the AXI address width must be 0        beat's TVALID and TREADY handshake
8-11    buffer length, bytes                   bytes written (after truncation)
12-15   bit 31 OWN = 1; other bits ignored     bit 31 OWN = 0, bit 30 DONE = 1,
                                               bits 3:0 ingress flags, others 0
======= ====================================== ======================================

A descriptor is rejected when OWN is clear, the length is zero, the address or
length is not a multiple of 4, or the buffer passes the top of the address space
(it may end exactly at it). Checks in that order give the cause; a descriptor read
with an R error takes the R cause first.

Ring indices and fetch window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``RING_BASE`` is latched when the channel starts; the ring has 2^RING_LOG2 entries
(1..15). TAIL (software) and HEAD (block) run modulo 2^16; the slot is the low
RING_LOG2 bits of an index and its address is base + 16 x slot.

::

    index:   HEAD ............. fetch ........................ TAIL
             |<- prefetch slots ->|<- posted, not yet fetched ->|
             (at most 4 fetched or in use per channel)

    fetch while:  RUNNING,  fetch != TAIL,  fetch - HEAD < 2^RING_LOG2,  slots < 4
    halt with RING_OVERRUN while RUNNING or PAUSED:  TAIL - HEAD > 2^RING_LOG2

One AR per descriptor, ARID = channel; R may interleave between IDs and each
channel counts its own beats. A valid entry enters a slot with its record address
and sends a token {length, start offset}. A rejected entry, or one whose read came
back in error, enters as a *poison* slot in order, with no token; entries already
fetched behind it enter as poison too, and fetching stops. The channel halts when
HEAD reaches the poison slot, so the halt point does not depend on memory latency.
A slot is freed when its packet's last burst is granted.

Channel states and errors
-------------------------

::

                      enable = 1, seen 0 since the last soft reset
      +----------+  ------------------------------------------>  +---------+  error
      | DISABLED |                                               | RUNNING |-------+
      +----------+                                               +---------+       |
           ^                                        enable = 0 |       ^           v
           | flush done                                        v       | enable=1 +--------+
      +----------+                                             +---------+        | HALTED |
      | DRAINING |  <== soft reset from any other state        | PAUSED  |------->+--------+
      +----------+      (CTRL, wb_rstn, s_rstn[i])             +---------+  error

``DISABLED -> RUNNING`` pulses ``ch_start`` (fdm_desc latches the ring) and clears
cause and ERR_INDEX. HALTED holds until a soft reset. DRAINING dominates: an error
while draining only records its cause if none is recorded. Who acts in which state
is tabled in :doc:`interfaces`; in short, PAUSED finishes in-flight packets without
fetching, and HALTED issues no AR and no data bursts, discards published rows and
status once W has read the granted ones, and still writes the records of packets
whose data all returned OKAY before the halt.

Soft reset: DRAINING waits four cycles, then until the channel's tags, record
pipeline and descriptor reads are empty and ``wb_up``/``s_up[i]`` are high; then
``ch_flush`` until both FIFO halves acknowledge with every crossing pointer at
zero. Slots, tokens, status, indices and HEAD are cleared, the echo is set and the
channel is DISABLED; counters, cause and ERR_INDEX are kept. The channel restarts
only after the control domain has cleared enable. A first beat held by the stall
policy is not yet open: it waits through a CTRL soft reset and starts a packet after
the next enable, or is dropped whole once the policy is drop.

Halt causes
~~~~~~~~~~~

Only the first cause and its ERR_INDEX are kept, until the channel next starts.

==== ============== ============================== =======================================
code name           event                          ERR_INDEX
==== ============== ============================== =======================================
0    NONE           --                             0
1    DATA_SLVERR    data B SLVERR                  ring index of the packet of that write
2    DATA_DECERR    data B DECERR                  ring index of the packet of that write
3    REC_SLVERR     record B SLVERR                ring index of that record
4    REC_DECERR     record B DECERR                ring index of that record
5    RD_SLVERR      descriptor read SLVERR         index of the poison slot (at HEAD)
6    RD_DECERR      descriptor read DECERR         index of the poison slot
7    RD_LAST        RLAST on the wrong beat        index of the poison slot
8    DESC_UNOWNED   OWN clear                      index of the poison slot
9    DESC_ZERO_LEN  length 0                       index of the poison slot
10   DESC_ALIGN     address or length not x4       index of the poison slot
11   DESC_RANGE     buffer past the address space  index of the poison slot
12   RING_OVERRUN   TAIL - HEAD > ring size        HEAD at the time
==== ============== ============================== =======================================

A B error records its cause in any state but DISABLED, DRAINING included; poison
and overrun only in RUNNING and PAUSED. After a data error no record is written for that packet or
later ones; issued bursts still send W and their B drain. After a record error
HEAD freezes and records past it are not authoritative.

Ingress flags
~~~~~~~~~~~~~

Flags travel with the packet into its record (bits 3:0) and count once per packet
in the channel's counters. A dropped or runt packet still counts its flags;
packets discarded by a flush or block reset count nothing.

==== ========= =================================================================
bit  flag      set when
==== ========= =================================================================
0    PROTO     TVALID falls, or TDATA, TKEEP or TLAST change, while TVALID is high
               and TREADY low; between packets it goes to the next packet
1    KEEP      a non-final beat has empty or non-contiguous TKEEP, or a final
               beat non-contiguous TKEEP (an empty final beat just ends the packet);
               contiguous: one run of ones, in any lanes; the kept bytes are the
               data, in lane order
2    TRUNC     more bytes than the buffer; the rest is discarded to TLAST
3    NO_TLAST  TVALID low for IDLE_GAP stream cycles inside a packet; the packet is
               closed and the next beat starts a new one
==== ========= =================================================================

Drop counts, under the drop policy (packet accepted and discarded to TLAST):
DROP_BEHIND when a packet starts RUNNING with no token while descriptors are posted
beyond the tokens sent (TAIL differs from the index of the next token, as ``fdm_desc``
last reported it, and no rejected descriptor has stopped the fetch); DROP_NODESC when
it starts with no token and none posted, or the channel not RUNNING. DROP_RUNT when a packet ends before its commit point (rewound,
token kept, no record); a packet without a token counts only its drop (DROP_NODESC or
DROP_BEHIND), whatever its length. The posted bit crosses in the core-to-stream control snapshot,
so it lags TAIL writes and token sends by a transfer: a drop within that window may
count in either.

Containment rules
~~~~~~~~~~~~~~~~~

* Writes go only to a valid descriptor's buffer: bursts are clamped to the buffer
  at both ends and WSTRB masks both partial beats (asserted in ``fdm_burst_size``).
* No burst crosses 4 KiB (asserted in ``fdm_burst_size`` and ``fdm_burst``).
* AW issues only when every row of the burst is published, so W never waits.
* Writes in flight never exceed the slots, and data may use all of them: records take
  none of their own (asserted in ``fdm_burst``).
* Stream faults, descriptor faults and B or R errors halt or flag only their own
  channel; a HALTED channel discards so its FIFO cannot back up for ever.
* A B on an ID with no write past both AW and WLAST left unanswered, or an R on an
  ID with no read outstanding, is consumed, frees nothing and sets a GLB_ERR bit;
  reads retire by beat count, and RLAST on the wrong beat is RD_LAST.
* VALID and payload hold until READY on every master channel (asserted).

Register map
------------

32-bit Wishbone B4 pipelined slave, byte addresses (12 bits), SEL honoured on every
write: unselected bytes keep their value and saturation applies to the merged word.
Every accepted STB gets one ACK or ERR in the next cycle. The map is described once in
``regs/fdm.rdl``; :doc:`registers`, the C headers, ``rtl/fdm_regs_pkg.sv``, the
testbench constants and IP-XACT are generated from it.

Global page
~~~~~~~~~~~

====== ========== ====== ============ ==========================================================
offset name       access reset        fields
====== ========== ====== ============ ==========================================================
0x000  ID         RO     0x4644_4D41  "FDMA"
0x004  VERSION    RO     0x0001_0000  [31:16] major, [15:8] minor, [7:0] patch: 1.0.0
0x008  CAPS0      RO     config       [7:0] channels, [15:8] beat bytes, [23:16] address bits,
                                      [31:24] write slots (main 0x1028_1008, min 0x0420_0802)
0x00C  CAPS1      RO     config       [15:0] MAX_BURST limit, [31:16] RUNT_MIN limit, bytes
                                      (main 0x0FE0_0800, min 0x03F0_0200)
0x010  IRQ_STATUS W1C    0            [i] completion of channel i, [16+i] error of channel i;
                                      a new event in the cycle of its clear wins
0x014  IRQ_ENABLE RW     0            same bits; ``irq`` = OR of STATUS AND ENABLE, registered
0x018  TIME_PRE   RW     0            [15:0] one coalescing tick every TIME_PRE + 1 ``wb_clk``
0x01C  GLB_ERR    RO     0            [0] B on an ID with no write past AW and WLAST unanswered,
                                      [1] R on an ID with no read outstanding; sticky until
                                      ``aresetn``
====== ========== ====== ============ ==========================================================

Channel page
~~~~~~~~~~~~

Channel i at 0x100 + 0x80 x i. RW* registers are writable only while the channel
is DISABLED as the control domain tracks it: after power-up, either reset, or a
finished soft reset, until enable is next written 1.

====== =============== ====== =========== =====================================================
offset name            access reset       fields, range
====== =============== ====== =========== =====================================================
0x00   CTRL            RW     0x0000_0100 [0] enable, [1] stall (1 stall, 0 drop),
                                          [2] soft reset: write 1 to request, reads 1 until
                                          done; [11:8] weight 1..15, 0 written as 1
0x04   STATUS          RO     0           [2:0] state, [11:8] cause
0x08   ERR_INDEX       RO     0           [15:0] see `Halt causes`_
0x0C   RING_BASE_LO    RW*    0           [31:4] ring base; [3:0] read 0
0x10   RING_BASE_HI    RW*    0           ring base bits above 31 up to the address width
                                          (main [7:0]; min none); others read 0
0x14   RING_LOG2       RW*    1           [3:0] saturates to 1..15
0x18   TAIL            RW     0           [15:0]
0x1C   HEAD            RO     0           [15:0]
0x20   RUNT_MIN        RW     1           [15:0] bytes, saturates to 1..RUNT_MIN limit
0x24   IDLE_GAP        RW     0           [15:0] stream cycles, 0 = check off
0x28   MAX_BURST       RW     256         bytes, saturates to one beat..MAX_BURST limit,
                                          rounded down to whole beats
0x2C   IRQ_COUNT       RW     0           [15:0] completions, 0 = off
0x30   IRQ_TIME        RW     0           [15:0] ticks, 0 = off
0x34   CNT_PROTO       RO     0           packets with PROTO
0x38   CNT_KEEP        RO     0           packets with KEEP
0x3C   CNT_TRUNC       RO     0           packets with TRUNC
0x40   CNT_NO_TLAST    RO     0           packets with NO_TLAST
0x44   CNT_DROP_NODESC RO     0           packets dropped without a descriptor
0x48   CNT_DROP_RUNT   RO     0           runts dropped
0x4C   CNT_DROP_BEHIND RO     0           packets dropped for want of a token while
                                          descriptors were posted but not yet available
                                          to the ingress
====== =============== ====== =========== =====================================================

State codes: 0 DISABLED, 1 RUNNING, 2 PAUSED, 3 HALTED, 4 DRAINING. TAIL, IDLE_GAP,
IRQ_COUNT, IRQ_TIME and TIME_PRE take the low 16 bits of a write. The counters are
32-bit and wrapping, cleared by ``aresetn`` only and kept across soft resets.

A CTRL write with soft reset = 1 toggles the request and clears enable in the same
snapshot, whatever the written enable bit. While a request is pending, or while the
core is in reset, the bit does not toggle it again and the write acts as a plain
CTRL write. When the echo returns, the control domain clears enable and TAIL and
the coalescer re-baselines.

ERR, with no effect:

* unmapped: global 0x020-0x0FF, channel offsets 0x50-0x7F, pages past channel N-1,
  or an address not a multiple of 4;
* a write to RING_BASE_LO, RING_BASE_HI or RING_LOG2 unless DISABLED (RW* above),
  or while a requested soft reset is pending;
* a CTRL write with enable = 1, or a TAIL write, while a soft reset is pending;
* a CTRL write with enable = 1 while DISABLED if the ring passes the top of the
  address space: RING_BASE + 16 x 2^RING_LOG2 > 2^AddrBits (it may end exactly at the
  top). The check is a flag registered after each ring register write.

A soft reset is pending, and CTRL.soft_reset reads 1, from the request until the
cycle after its echo, and also for resets the control domain did not request: from
its own reset or ``w_blk_rst_n`` low, and from two to three ``wb_clk`` cycles after an
``s_rstn[i]`` pulse until stream i has taken and released its framing reset; then
until the second status snapshot after that (the first may have been captured
before), then while that snapshot shows DRAINING, and in the cycle a ``rst_done``
step is applied. Writes then would be undone when the drain ends; a write accepted
before the window opens is ordered before the reset and is undone by it. A stopped
stream clock keeps its channel pending until the clock runs. After any reset,
software waits for CTRL.soft_reset = 0 before it writes TAIL or enable (at power-up
about 15 ``wb_clk`` cycles after the last release at the rated clocks, up to about six
periods of a slow stream clock longer).

Writes to read-only registers, on either page, are acknowledged and ignored.

Interrupts: the completion bit of a channel sets when the completions (HEAD
advances) since its last interrupt reach IRQ_COUNT, or when the oldest of them has
waited IRQ_TIME ticks; either restarts both. The error bit sets on every entry
to HALTED, however short: the core toggles ``halt_evt`` in the status snapshot. Bits of absent channels read 0. ``irq`` is a level on ``wb_clk``.

Test plan
---------

``make test`` runs ``dv/tests`` under pytest:

* ``test_model.py``: the transaction model alone, on hand-worked cases;
* ``test_regmap.py``: the files generated from ``regs/fdm.rdl`` (C headers, compiled
  against the description's offsets and resets; RTL package; testbench constants) and the
  hand-written encodings, record layout and RTL widths agree with it;
* ``test_unit.py``: ``unit_*.py`` on ``dv/tb/fdm_pkt_tb.sv`` (one ingress and packet
  FIFO, core side emulated from :doc:`interfaces`);
* ``test_sim.py``: ``top_*.py`` on ``dv/tb/fdm_tb.sv``, both configurations unless a
  module limits itself, and on ``main_macros`` (robot-main with ``FDM_ASAP7_MACROS``,
  RAMs tiled from the macro model as synthesis tiles them) the modules that name it.

Simulation is Verilator with assertions on, random initial state and fixed seeds.
Every top-level case ends in ``FdmEnv.check()``: the memory image over rings and
buffers byte by byte against the model, guard bytes around every buffer, records,
STATUS, HEAD, ERR_INDEX and counters. The memory wrapper checks master-side AXI
rules (4 KiB, AxSIZE, INCR, WLAST against AWLEN, WSTRB below AWADDR, VALID and
payload hold) and counts bytes written outside the allowed ranges. This section
lists tests; it records no results.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - requirement or feature
     - tests (module::case; later cases of the same module by name)
   * - packet path end to end: random lengths and offsets, truncation
     - ``top_single::one_channel_random``
   * - all channels: back-pressure, random B and R latency, TVALID gaps, weights, MAX_BURST
     - ``top_multi::all_channels_random``
   * - unaligned start 4 bytes below a 4 KiB boundary; buffers ending at 4 KiB (R10)
     - ``top_boundary::four_bytes_below_4k``, ``buffer_ends_at_4k``
   * - stream clocks slower and faster than ``aclk``, randomized periods (R1)
     - ``top_clocks::fixed_fast_and_slow``, ``randomized_periods``; ``unit_pkt::clean_traffic``
   * - writes in flight never exceed the slots (R2); every slot used with Bs withheld (R31)
     - ``top_inflight::long_b_latency``, ``all_slots_in_flight``
   * - zero- and one-byte packets at every offset, runts (R8)
     - ``top_small::zero_and_one_byte``, ``zero_byte_on_every_channel``
   * - TVALID withdrawn or TDATA changed while stalled (FIFO full; no descriptor)
     - ``top_ingress::withdraw_while_fifo_full``, ``withdraw_while_waiting_for_descriptor``
   * - every ingress error kind on one channel while the others stream; counters
     - ``top_ingress::error_kinds_one_channel``; ``unit_pkt::violating_traffic``
   * - RUNT_MIN and IDLE_GAP rewritten mid-packet (R18)
     - ``unit_pkt::runt_min_idle_gap_changes``
   * - flush while a packet is half received (R15)
     - ``unit_pkt::flush_mid_packet``
   * - ``s_rstn`` mid-traffic leaves the crossing state intact (R3, unit level)
     - ``unit_pkt::frame_reset_mid_traffic``
   * - drop and stall policies, pause and resume, DROP_NODESC
     - ``top_policy::drop_policy``, ``stall_policy``; ``unit_pkt::drop_and_stall``
   * - back-to-back packets at full stream rate, TREADY never falls
     - ``unit_pkt::full_rate``
   * - DECERR on a middle burst while the others stream; halted channel drains (R11)
     - ``top_errors::decerr_middle_burst_while_streaming``, ``long_packet_on_halted_channel``
   * - ring wrap onto an unowned descriptor, random latency (R6)
     - ``top_errors::ring_wrap_onto_unowned``
   * - descriptor rejects and R errors as poison slots
     - ``top_errors::poison_slots_0`` .. ``poison_slots_3``
   * - RLAST on the wrong beat; soft reset completes (R13)
     - ``top_errors::rlast_wrong_beat``
   * - record write error, HEAD freeze (R12)
     - ``top_errors::record_error_freezes_head``
   * - RING_OVERRUN; small rings wrapping (R7)
     - ``top_errors::tail_overrun_and_small_ring``
   * - soft reset with writes in flight; error during the drain (R14)
     - ``top_errors::error_while_draining``
   * - reset values, access types, SEL, ERR cases, saturation, limits (R9)
     - ``top_regs::reset_values_and_access``, ``unmapped_and_misaligned``, ``byte_selects``, ``saturating_writes``, ``largest_burst_long_packets``
   * - ring registers refused outside DISABLED; records land in the old ring (R5)
     - ``top_regs::ring_registers_locked_outside_disabled``
   * - register map: generated files and hand-written encodings against the description (R19)
     - ``test_regmap.py``
   * - every register of the description: reset value, access type, saturation, unmapped page offsets
     - ``top_regmap::reset_values_and_access``, ``unmapped_channel_offsets``
   * - coalescing by count and by time, error bit, W1C, ``irq`` level
     - ``top_irq::count_threshold``, ``time_threshold_when_completions_stop``, ``count_and_time_together``, ``error_bit_w1c_and_level``, ``error_bit_on_short_halt``
   * - throughput: all channels, 1,500-byte packets at a beat per stream cycle, 100-cycle
       B: no stall cycle (TVALID high, TREADY low), drop or truncation; model match
     - ``top_bench::throughput``
   * - every record matched to its packet; record AWVALID 1..64 cycles after the
       packet's last data B; also at the throughput load with 2,048-byte buffers at random
       4-byte-aligned addresses and a memory that takes an AW only while fewer than 8 wait
       for their last W beat, and there with every channel's packets ending together just
       after the next packets' first bursts (buffers split at 4 KiB a few bytes before
       the packet's end)
     - ``top_bench::throughput``, ``throughput_unaligned``, ``latency``,
       ``latency_awready_backpressure``, ``top_reclat::records_behind_burst_bunch``
   * - ``wb_rstn`` under traffic with the master checked; ``aresetn`` during a Wishbone cycle (R4)
     - ``top_reset::control_reset_under_traffic``, ``block_reset_during_wishbone_cycle``
   * - ``s_rstn[i]`` under traffic at the top level; other channels lose nothing (R3)
     - ``top_reset::stream_reset_under_traffic``; ``unit_pkt::frame_reset_discards_until_flush``
   * - soft reset with writes in flight mid-packet; poll and re-arm at once; no spurious interrupt (R15, R16, R17)
     - ``top_reset::soft_reset_with_writes_in_flight``
   * - random fault injection on all channels: zero bytes outside posted buffers; each
       completed packet's record and buffer against its packet; no W beat without an AW
     - ``top_contain::containment`` (6 seeds); ``make contain`` (50 seeds per
       configuration)
   * - WRR share by weight; equal weights
     - ``top_arb::wrr_share_by_weight``, ``wrr_share_equal_weights``
   * - W streams granted bursts back to back
     - ``top_arb::w_back_to_back``
   * - B or R on an ID with nothing outstanding: GLB_ERR only; R beats of two IDs interleaved
     - ``top_glb::stray_b_response``, ``stray_r_response``, ``r_interleaved_beats``
   * - stray B and R while another channel drains a soft reset, beside its real Bs
     - ``top_glb::stray_b_r_during_drain``, ``stray_b_r_beside_drain_b``
   * - ``aresetn`` mid-packet, both policies, remainder held past re-arm (R22)
     - ``top_cases::block_reset_mid_packet_drop``, ``_stall``, ``block_reset_remainder_after_rearm_drop``, ``_stall``
   * - record of a good packet beside the next packet's DECERR, Bs one cycle apart (R23)
     - ``top_cases::good_record_beside_next_decerr``
   * - record latency with every data slot on a last burst (R24)
     - ``top_cases::record_latency_all_slots_taken``, ``record_latency_slot_pressure_random``
   * - RUNT_MIN above the buffer length (R25)
     - ``top_cases::runt_min_above_buffer_length``, ``runt_min_above_buffer_length_127``
   * - resets the control domain did not request: pending, no write undone, coalescer (R20)
     - ``top_resets::stream_reset_at_head_20_tail_24``, ``writes_right_after_control_reset``, ``tail_writes_across_stream_reset``
   * - short ``s_rstn`` and ``wb_rstn`` pulses; ``s_rstn`` at 16 phases; ``aresetn`` of four ``wb_clk`` cycles at 8 phases (R21, R26, R28)
     - ``top_resets::short_stream_reset_pulse``, ``short_control_reset_pulse``, ``stream_reset_fall_at_16_phases``, ``block_reset_min_width_at_8_phases``
   * - 0.5 ns ``aresetn`` across and between clock edges (R35, R39)
     - ``top_resets_runt::short_block_reset_pulse``
   * - soft reset pending until a slow stream domain's reset is done: ``s_rstn`` shorter than a 4-20 MHz period, short power-ups at 1-4 MHz; re-arm at the first 0
     - ``top_pending::slow_stream_reset_rearm``, ``slow_stream_powerup``
   * - two ``s_rstn`` pulses 10-80 ns apart: both drains end between two status captures, enable and TAIL cleared, re-arm works
     - ``top_pending2::double_stream_reset_pulse``
   * - a stream clock stopped through ``aresetn``: its channel left behind, pending and DRAINING, the others run; back when the clock runs (R40)
     - ``top_late_channel::stream_clock_stopped_through_aresetn``
   * - a soft-reset request that reaches the core while it drains for ``s_rstn``
     - ``top_cover_extra::request_reaches_core_in_drain``
   * - RAM macro tiles: every row of each tile of the packet FIFOs and the packet-info
       store written and read twice or more, a packet across each tile boundary, the FIFO
       holding whole packets on both sides of it under AW/W stalls and slow B
     - ``top_ram_tiles::tiles_every_row`` (main, min, ``main_macros``)
   * - stray B while its write's AW is held back; with the data's B DECERR; four in a row (R32)
     - ``top_glb::stray_b_while_aw_held``, ``stray_b_while_aw_held_data_decerr``, ``four_stray_bs_while_aw_held``
   * - ring passing the top of the address space refused; ring ending at it works (R33)
     - ``top_errors::ring_at_top_of_address_space``
   * - runt and idle-closed uncommitted packet end with the status FIFO full, TREADY high (R34)
     - ``unit_pkt::runt_end_with_status_fifo_full``
   * - 40 ns ``aresetn`` with 20 MHz ``s_clk`` at 8 phases, a 10 MHz channel streaming, two pulses 100 ns apart (R35)
     - ``top_resets::block_reset_40ns_slow_stream_clock_at_8_phases``, ``block_reset_with_10mhz_stream_clock``, ``two_block_resets_100ns_apart``
   * - no error interrupt from ``aresetn`` at 40 offsets (R36)
     - ``top_resets::no_error_interrupt_from_block_reset``
   * - reads right after ``wb_rstn``: no reset values of core-side state (R37)
     - ``top_reset::reads_right_after_control_reset``
   * - drops while descriptors are posted count DROP_BEHIND, with none posted DROP_NODESC (R38)
     - ``top_policy::drop_behind_counted_apart``
   * - pipelined Wishbone: CYC held, a new STB every cycle, each ACK, ERR and read against
       the model; W1C in every cycle meeting new events
     - ``top_wb_pipe::back_to_back_register_traffic``, ``w1c_every_cycle_meets_completions``
   * - IRQ_COUNT and IRQ_TIME changed mid-count
     - ``top_irq::count_changed_mid_count``, ``time_changed_mid_count``
   * - counter, time-stamp and HEAD wrap (testbench deposit just below the wrap)
     - ``top_wrap::counters_wrap``, ``time_stamp_wrap``, ``head_wrap``
   * - rings and buffers at the top of the address space, lengths near 2^32, RING_LOG2 15,
       an all-ones DESC_RANGE descriptor; a 48 KiB packet
     - ``top_addr::top_of_address_space_and_back``, ``packet_of_48_kib``
   * - error B while PAUSED; soft reset from PAUSED; soft-reset request meeting ``s_rstn``;
       idle close with TREADY low; last beat leaving a partial row; status FIFO full under
       AW back-pressure; ``wb_rstn`` with every channel's records held behind AW
     - ``top_corners::error_while_paused``, ``soft_reset_while_paused``, ``soft_reset_request_meets_stream_reset``, ``idle_close_while_tready_low``, ``last_beat_leaves_partial_row``, ``status_fifo_full``, ``records_held_by_aw_then_control_reset``

Every test's end check also fails on W beats left without an AW, or an AW left short
of W beats.

The target checks were each seen to fail on a deliberate test bug applied to a scratch
copy of the RTL, never to the product (robot-min unless named):

==================================================== ================================== ===============================
deliberate test bug (scratch copy)                   caught by                          check that fired
==================================================== ================================== ===============================
``fdm_burst``: ``used_d < 1``, one data write in     ``top_bench::throughput``          stall cycles
flight
``fdm_cpl``: a record read issued every 128 cycles   ``top_bench::throughput``,         record latency above 64
only                                                 ``latency``,
                                                     ``latency_awready_backpressure``
``fdm_burst_size``: a packet's last burst (not its   ``top_contain::containment``       bytes outside posted buffers;
first) one beat higher, past its buffer                                                 record and buffer compare
``fdm_cpl``: record byte count + 1                   ``top_contain::containment``       record and buffer compare
``fdm_burst_w``: the 100th record's last beat sent   ``top_bench::throughput``          W beat without an AW
twice, the RTL's own W count check relaxed
``fdm_ram_1r1w``: tile select from                   ``top_ram_tiles::tiles_every_row`` bytes outside posted buffers;
``raddr_i[AddrBits-0-:SelBits]`` (``main_macros``)   (``main_macros``)                  buffer and record compare
==================================================== ================================== ===============================

``top_ram_tiles`` also checks its own reach (every FIFO row used twice, more packets per
channel than twice the packet-info entries, whole packets held on both sides of every
tile boundary); each of these failed on a test bug in a scratch copy of the test (1.5
FIFO laps; 12-16-row packets with the packet-count rule dropped, robot-main; a B latency
of 2-4 cycles).

``make contain`` (``CONTAIN_SEEDS``, default 50 seeds, five per simulation) and
``make bench`` (limit sweeps, ``dv/tests/bench_limits.py``, one simulation per point;
record latency with those buffers and that memory at MAX_BURST reset, 1 KiB and largest;
on robot-main, nine records falling due behind one burst of the largest MAX_BURST,
``dv/tests/bench_burst_records.py``)
run outside CI through ``dv/tests/sim_extra.py``. Coverage is in `Coverage`_, the formal
proofs in `Formal proofs`_, the mutant table in its own chapter, the synthesized netlist's
run in `Gate level`_.

Cover points
~~~~~~~~~~~~

Concurrent ``cover property`` in the unit named; *exists* marks those in the RTL.

=================================== ================== =========================================== ======
cover point                         unit               event                                       state
=================================== ================== =========================================== ======
``c_merged_close``                  fdm_ingress        idle close travelling with a beat           exists
``c_trunc_end``                     fdm_ingress        truncated packet ends                       exists
``c_runt_end``                      fdm_ingress        runt ends                                   exists
``c_stall_hold``                    fdm_ingress        first beat held by the stall policy         exists
``c_flush_mid``                     fdm_ingress        flush while a claimed packet is open        exists
``c_drop_behind``                   fdm_ingress        drop counted in DROP_BEHIND                 exists
``c_pub_capped``                    fdm_pktfifo        published pointer held at the oldest end    exists
``c_rows_full``                     fdm_pktfifo        ``pk_ready`` low for row space              exists
``c_residue_row``                   fdm_pktfifo        last beat leaves a partial row to write     exists
``c_status_full``                   fdm_pktfifo        committed last beat waits for a status slot exists
``c_runt_status_full``              fdm_pktfifo        runt ends while the status FIFO is full     exists
``c_page_split``                    fdm_burst_size     ``n`` set by the page limit                 exists
``c_one_beat_masks``                fdm_burst_size     first and last mask on one beat             exists
``c_buf_end_clamp``                 fdm_burst_size     last burst set by the buffer, not packet    exists
``c_halt_discard``                  fdm_burst_size     row freed or status popped while HALTED     exists
``c_full_rec_granted``              fdm_burst          data refused at full count, record granted  exists
``c_slots_all_used``                fdm_burst          ``used = WrSlots``                          exists
``c_hand_data_waits``               fdm_burst          B hands its slot while data waits for one   exists
``c_cap_closed_req``                fdm_burst          data waits for the W backlog, slots free    exists
``c_cap_long_burst``                fdm_burst          data burst longer than ``WAheadBeats``      exists
``c_release_many``                  fdm_cpl            several handed slots released in one cycle  exists
``c_fill_grant``                    fdm_burst_arb      grant outside the turn while owner refills  exists
``c_poison_enter``                  fdm_desc           reject or R error enters a slot             exists
``c_behind_poison``                 fdm_desc           valid read entering after a poison          exists
``c_early_rlast``                   fdm_desc           RLAST on beat 0 of a two-beat read (min)    exists
``c_r_interleaved``                 fdm_desc           beats of two IDs alternate (min)            exists
``c_fetch_window_full``             fdm_desc           fetch - HEAD = ring size, TAIL ahead        exists
``c_err_in_drain``                  fdm_chctl          cause recorded after the drain began        exists
``c_drain_from_*``                  fdm_chctl          DRAINING entered from each of four states   exists
``c_head_wrap``                     fdm_chctl          HEAD 0xFFFF -> 0                            exists
``c_rec_drop``                      fdm_cpl            record read dropped as it lands             exists
``c_all_rec_due``                   fdm_cpl            every channel has a record due (main)       exists
``c_unexp_b``                       fdm_cpl            B with no write past AW and WLAST pending   exists
``c_b_before_aw``                   fdm_cpl            stray B while a write waits for AW or WLAST exists
``c_w1c_meets_set``                 fdm_wb             clear and new event in one cycle            exists
``c_coal_count``, ``c_coal_time``   fdm_wb_irq         ``hit_count``; ``hit_time``                 exists
``c_ring_wr_locked``                fdm_wb_ch          ring register written while enabled         exists
``c_ring_wrap_refused``             fdm_wb_ch          enable refused: ring passes the top         exists
=================================== ================== =========================================== ======

The covers are counted by ``make cover`` (`Coverage`_).

Coverage
--------

``make cover`` runs the unit and top-level suites again on Verilator coverage builds
(``--coverage-line --coverage-toggle --coverage-expr --coverage-user``, in
``build/cov_main``, ``build/cov_min`` and ``build/cov_unit``), one configuration after
the other, merges each configuration's runs with ``verilator_coverage`` and reports
with ``dv/cov_report.py``: one line per module, one summary line per configuration.
Each ``rtl/`` point counts once per configuration (instances and parameterized copies
of a module merge; testbench files are not counted); a toggle bit counts once it has
moved both ways. Coverage runs start from zero initial state, so that no power-up value
counts as a toggle or reaches an arm that only a random flop value can.

=================== =========================== ==============================================
measure             target, per configuration   excluded, with the reason
=================== =========================== ==============================================
lines, branches     100 % of the reachable      constant arms, assertion-only code
toggle bits         at least 95 %               bits that cannot move in simulation
expressions         reported                    --
cover points        every one hit               those that cannot be reached, with the reason
=================== =========================== ==============================================

The exclusions are in ``dv/cov_exclude.txt``, one line each: configurations, kind,
module, the source text (or signal bits, or cover name) it matches, and the reason. The
report fails on a missed target, a missing coverage type, a line it cannot parse, an
exclusion that matches nothing, or an excluded point that was hit (its reason is then
wrong).

Formal proofs
-------------

``make formal`` runs SymbiYosys (prove mode) on each ``dv/formal/*.sby``, with its
harness ``*_fv.sv`` beside it and outputs in ``build/formal/``, and fails on any task
that does not end in PASS (``FORMAL_SBY=dv/formal/fdm_hs_sync.sby`` runs one file).
The RTL is read with ``SYNTHESIS`` defined; the harness holds the properties as
immediate assertions, each with a concurrent SVA at the end of the RTL module (named in
the table) that Verilator checks in every simulation. Where a harness property uses a
reference model (shadow FIFO, tracked entry, reference coalescer), the RTL carries the
invariants it rests on. Every harness starts in reset; times are wall clock per ``.sby``
file.

.. list-table::
   :header-rows: 1
   :widths: 13 47 15 10 15

   * - block, tasks
     - properties (RTL SVA)
     - engine, depth
     - result
     - time
   * - ``fdm_skid``
     - shadow FIFO on free data: no beat lost, duplicated or reordered
       (``a_beats_held``, ``a_order_*``); TREADY high exactly when a slot is free, a
       function of state (``a_in_ready_flop``); output held while stalled
       (``a_out_stable``); reset at any time
     - smtbmc yices, k = 8
     - PASS
     - 1 s
   * - ``fdm_fifo`` Depth 4, 3
     - reference queue with free push, pop and clear: count, full, empty exact, head
       data in order (``a_count_range``, ``a_ptr_range``, ``a_ptr_gap``)
     - smtbmc yices, k = 8
     - PASS
     - 4 s
   * - ``fdm_cdc_fifo`` ``no_flush``, ``flush_core_read``, ``flush_core_write``
     - two free clocks (``multiclock on``): occupancy 0..Depth (``a_occupancy``); full
       and empty never wrong the unsafe way on either side (``a_full_safe``,
       ``a_valid_safe``, ``a_wr_empty_safe``); gray pointers one bit per source cycle
       and equal to the binary pointer, only a clear jumps (``a_*_gray_step``,
       ``a_*_gray_code``); a tracked entry stays queued and leaves in order with its
       data; in the flush tasks, also across flushes requested by the read (status
       FIFO) or the write side (token FIFO)
     - abc pdr
     - PASS
     - 70 s
   * - ``fdm_hs_sync`` ``no_reset``, ``dst_reset``, ``src_reset``, ``either_reset``
     - two free clocks: at most one transfer in flight per toggle, none merged; while
       the destination may capture, the bundle is as it was at the destination's last
       edge and the source cannot launch (in simulation ``a_hold_stable_at_load`` and
       ``a_launch_acked``, which miss a launch in the capture edge itself). The reset tasks repeat block resets at any time, led by
       the destination, the source or either: the other side asserts while the leader
       is in reset, and neither leaves reset before it has seen the other in reset
       (`Resets`_); only the capture property is checked (a reset may drop or repeat
       the transfer it cuts)
     - abc pdr
     - PASS
     - 2 s
   * - ``fdm_burst_arb`` 2, 4 and 8 channels
     - grant one-hot, only to a requester, only with ``en`` (``a_gnt_onehot``,
       ``a_gnt_req``, ``a_gnt_en``); a turn lasts WEIGHT grants and passes to the next
       channel while all request and weights hold (``a_turn_weight``,
       ``a_turn_order``); bounded wait (``a_wait_bound``), 2 and 4 channels only
     - smtbmc bitwuzla, k = 6; 8: yices, k = 3
     - PASS
     - 21 s
   * - ``fdm_wb_irq``
     - reference coalescer from `Register map`_ (Interrupts): fires exactly on IRQ_COUNT
       completions or IRQ_TIME ticks of the oldest, either restarts both, a rebase
       drops the pending count (``a_count_fire``, ``a_time_fire``,
       ``a_fire_has_cause``, ``a_fire_restarts``, ``a_wait_only_pending``)
     - smtbmc yices, k = 6
     - PASS
     - 1 s
   * - ``fdm_ingress_mon``
     - every PROTO case of `Ingress flags`_ flagged on the next beat or on the idle
       close, and nothing else (``a_proto_on_change``, ``a_proto_carried``,
       ``a_proto_cause``); KEEP exactly on an empty non-final beat or a hole
       (``a_keep_exact``)
     - smtbmc yices, k = 6
     - PASS
     - 1 s

``make formal`` took 62 s on two cores (``taskset -c 0,1``, ``FORMAL_JOBS=2``), every
task PASS; the CDC FIFO's three tasks take most of it.

Scope and assumptions:

* ``fdm_cdc_fifo``: each side leaves reset on its own and is not reset again. The
  flush tasks drive the clears as ``fdm_pktfifo`` does: the stream side clears on the
  synchronized request, the core side once that is acknowledged, and the request falls
  only after the core's clear, held two cycles, saw the stream pointer at zero. A new
  request waits for the acknowledge to fall (four-phase), as ``fdm_chctl``'s drain does
  (``a_flush_four_phase``); without that, a request raised right after a flush clears
  the core side at once and can take a stale zero for done.
* ``fdm_burst_arb``: weights and requests may change in any cycle (CTRL writes, flushes
  and soft resets do). A channel's wait counts enabled cycles without a grant since it
  raised its request or the weights last changed; a change restarts the count with the
  cycle it happens in. Over the counted cycles the weights are constant, and

  ``wait <= sum of the other channels' weights (0 counts as 1) + N - 2``

  with those weights (each other channel's turn once, plus fill grants ahead of it while
  turn owners refill); robot-main's worst case is 7 x 15 + 6 = 111. Across a change the
  wait is at most the count at the change plus the new bound: an owner that a smaller
  weight leaves past its count takes one more grant. The 8-channel bound did not finish
  in 400 s and is not proved.
* ``fdm_ingress_mon``: an idle close comes only while TVALID is low, as
  ``fdm_ingress`` drives it.
* ``fdm_hs_sync``: both ends of an instance reset on the same block-reset event, in
  the order of `Resets`_. With one side's reset asserting and releasing while the other
  runs (a scratch run), ``a_capture_stable`` fails at step 20: a request toggle
  launched before a source reset is still on its way to a slow destination when the
  source, after its two-edge wait, launches again, so the destination captures a
  changing bundle.

Each proof was seen to fail on a deliberate bug in a scratch copy of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - block
     - bug
     - caught by (result)
   * - ``fdm_skid``
     - skid slot never filled (hold dropped)
     - ``a_ready_held`` (FAIL)
   * - ``fdm_skid``
     - TREADY also high when ``out_ready`` is
     - ``a_ready_held`` (FAIL)
   * - ``fdm_skid``
     - output register loads while stalled
     - ``a_head_data``, ``a_stall_hold`` (FAIL)
   * - ``fdm_skid``
     - skid slot loads a beat that was not accepted
     - ``a_skid_data`` (FAIL)
   * - ``fdm_fifo``
     - read pointer moves on a pop when empty
     - ``a_ptr_gap`` (FAIL, both depths)
   * - ``fdm_fifo``
     - push accepted when full
     - ``a_count``, ``a_full``, ``a_head`` (FAIL, both depths)
   * - ``fdm_fifo``
     - pointer wraps at the power of two, not at Depth
     - ``a_ptr_range``, ``a_ptr_gap`` (FAIL at Depth 3; PASS at 4, where it is equivalent)
   * - ``fdm_cdc_fifo``
     - write pointer crosses in binary
     - ``a_wr_gray_step``, ``a_wr_gray_code`` (FAIL)
   * - ``fdm_cdc_fifo``
     - a read gray bit flipped
     - ``a_rd_gray_code``, ``a_valid_safe`` (FAIL)
   * - ``fdm_cdc_fifo``
     - full compared as for binary pointers
     - ``a_full_safe`` (FAIL)
   * - ``fdm_cdc_fifo``
     - write to the next slot; read from the next slot
     - tracked entry held; tracked entry data (FAIL)
   * - ``fdm_cdc_fifo``
     - a clear leaves the write gray pointer
     - ``a_wr_gray_code`` (FAIL, both flush tasks)
   * - ``fdm_cdc_fifo``
     - read side reports its own pointer as the peer's zero
     - ``a_occupancy``, ``a_full_safe`` (FAIL, ``flush_core_read``)
   * - ``fdm_hs_sync``
     - source launches without waiting for the ack
     - ``a_one_per_toggle`` (FAIL, ``no_reset``)
   * - ``fdm_hs_sync``
     - destination captures on the request level
     - ``a_one_per_toggle`` (FAIL, ``no_reset``)
   * - ``fdm_hs_sync``
     - bundle register follows the source every cycle
     - ``a_capture_stable`` (FAIL, ``no_reset``)
   * - ``fdm_hs_sync``
     - source reset loads the bundle register with RstVal
     - ``a_capture_stable`` (FAIL, ``src_reset``, ``either_reset``)
   * - ``fdm_hs_sync``
     - source launches in the first edges after its reset
     - ``a_capture_stable`` (FAIL, ``src_reset``, ``either_reset``)
   * - ``fdm_hs_sync``
     - request synchronizer not reset by the destination's reset
     - ``a_capture_stable`` (FAIL, every reset task); ``a_one_per_toggle``
       (FAIL, ``no_reset``)
   * - ``fdm_burst_arb``
     - owner granted when it does not request
     - ``a_gnt_req`` (FAIL)
   * - ``fdm_burst_arb``
     - turn one grant short; one grant long
     - ``a_turn_weight``; ``a_done_range`` (FAIL)
   * - ``fdm_burst_arb``
     - fill rotation stuck
     - wait budget invariant (FAIL, 4 channels)
   * - ``fdm_burst_arb``
     - turn never passes to channel 0 (the last channel hands it to channel 1)
     - wait budget invariant (FAIL, 2 channels), ``a_run_is_turn`` (FAIL, 4);
       ``a_wait_bound`` (FAIL in BMC with the invariants left out, 2 and 4)
   * - ``fdm_burst_arb``
     - ``a_wait_bound`` as it was: bound from this cycle's weights, count zeroed on a
       change
     - ``a_wait_bound`` (FAIL, 2 channels: a weight lowered while a channel waits; 4
       channels undecided)
   * - ``fdm_wb_irq``
     - count compared before this cycle's completions; timer one tick late; timer not
       restarted by an interrupt
     - ``a_fire_exact``; ``a_fire_exact``; reference timer match (FAIL)
   * - ``fdm_ingress_mon``
     - empty final beat flagged KEEP; top lane left out of the hole check
     - ``a_keep_exact`` (FAIL)
   * - ``fdm_ingress_mon``
     - TLAST change while stalled not flagged; a close leaves PROTO pending
     - ``a_proto_exact``; pending PROTO match (FAIL)

The new concurrent SVA were seen to fire in Verilator on scratch copies, robot-min:
``a_order_in_skid`` (skid slot not loaded, ``unit_pkt``), ``a_full_safe`` (binary full
compare, ``unit_pkt``), ``a_keep_exact`` (empty final beat flagged, ``unit_pkt``),
``a_ptr_gap`` (flop FIFO write pointer stepping two, ``top_single``), ``a_turn_weight``
(turn one grant short, ``top_arb``), ``a_wait_bound`` (turn never passes to channel 0,
``top_arb``), ``a_fire_restarts`` (timer not restarted,
``top_irq``); the ``fdm_ram_1r1w`` checks by ``a_read_during_write`` (packet FIFO read
address one row ahead, ``unit_pkt``).

Not caught: the read side's valid from the unsynchronized write pointer (the proof
models no metastability; that is a CDC structure check), and a weight-1 turn left with
the requester that took it over from an idle owner, which then gets two grants (turn
lengths are checked only while every channel requests, and the wait bound still holds).

Gate level
----------

``make gl`` (outside CI) runs ``dv/tests/gl_smoke.py`` on robot-min's synthesized netlist
in Icarus Verilog, behind ``dv/gl/fdm_gl_tb.sv`` (``fdm_tb``'s flat ports; Icarus does not
take ``fdm_pkg``'s named assignment patterns). The netlist is remade by
``make -f syn/synth.mk netlist-min`` when it is missing or older than the RTL.

=============== =========================================================================
item            as run
=============== =========================================================================
netlist         ``build/syn/min/orfs/results/asap7/fdm_min/base/1_2_yosys.v``: ORFS
                synthesis of ``fdm_top_min`` with ``FDM_ASAP7_MACROS``, 56,960 cells,
                2 ``fakeregfile_128x64``
cell models     the platform's RVT Verilog models (AO, INVBUF, OA, SEQ, SIMPLE) and
                ``empty.v``, read where ORFS installs them
macro model     ``dv/gl/fakeregfile_128x64.v``, written from the macro's Liberty view:
                write port and mask on ``wclk``, registered read on ``rclk``, read data
                held while ``ren_in`` is low, no initial contents (unwritten rows read
                X), X enable or address corrupts; the platform's own model is one-port
timing          zero delay, functional; ``-gno-specify`` (no path delays or timing checks)
start           every flop and macro row X (Icarus's default)
X check         from the release of all resets, for 25 ``aclk`` cycles before the first
                register access: AXI VALIDs and READYs, WLAST, TREADY, ACK, ERR, STALL
                and ``irq`` are 0 or 1, else the test fails; X on a data output is logged
traffic         both channels; DECERR on a data write of channel 0's packet 1: HALTED,
                DATA_DECERR, ERR_INDEX 1; soft reset to DISABLED with the cause kept;
                re-arm and both channels again; ``FdmEnv.check()`` against the model
=============== =========================================================================

Stream resets assert on ``s_clk`` (``fdm_rst_sync`` with SyncAssert), so TREADY is X until
the second ``s_clk`` edge of a reset that starts from X. cocotbext-axi's models see a
reset only from its next edge, so ``FdmEnv`` holds the stream sources and the AXI memory
idle until the release.

Result: pass; every control output known at and after the release, and no X on any
AXI or Wishbone output in the window. 9.6 us simulated in 213 s, Icarus build 6 s,
on one core (a machine shared with a layout run).

Seen to fail: the reset taken off ``fdm_desc``'s ``ar_valid_q`` in a scratch copy of the
RTL and resynthesized (the X check: ``m_axi_arvalid`` X at the release); WDATA bit 5
tied to 0 in a copy of the netlist (``FdmEnv.check()``: 144 wrong bytes); a missing
netlist, cell model or macro model (``make gl`` stops and names it).

Departures from the architecture plan
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - as built
     - reason
   * - The ingress claim stage (token, policy, truncation, commit) is not registered:
       it works off the skid's output flops and the token head (``fdm_ingress``, claim
       section).
     - The token head shows the next token only the cycle after ``tok_pop``; a register
       here costs a cycle per packet and TREADY would fall on back-to-back packets.
       TREADY and the skid input stay registered.
   * - The completion unit keeps packet info for 2 x WrSlots packets per channel
       (rounded up to a power of two) in one shared 1R1W RAM of N x that depth: 256 x
       192 bits on robot-main (six ``fakeregfile_128x64``), 16 x 128 bits of flops on
       robot-min (``fdm_cpl``, ``PktDepth``).
     - Packets wait here from their last burst's grant to their record's read. While
       the channel runs each of them holds a write slot (its last burst's, then the
       one handed to its record), so WrSlots would do; the store keeps twice that until
       the bound after a halt is proved, and asserts it (``a_pkt_no_overflow``). The
       plan lists no RAM here.
   * - One record request register in ``fdm_cpl`` after the packet-info read, taken by
       ``fdm_burst`` in the cycle it is offered (``a_rec_taken``), and a record data
       queue in ``fdm_burst_w`` as deep as the write slots.
     - With a shallower data queue, records waited behind data bursts' W under full
       load (68 cycles measured); now one record leaves per cycle and the full-load
       maximum is measured by ``top_bench::throughput``.
   * - Wishbone STALL is high only in reset and the cycle after it, not while a
       snapshot transfer is busy; every accepted STB is answered in the next cycle
       (``fdm_wb``). STALL falls at the seventh ``wb_clk`` edge after ``wb_rstn`` rises.
     - Snapshots are resampled continuously from the register flops (latest wins), so
       no access waits for a transfer; a read returns the latest snapshot.
   * - The WRR arbiter grants other requesters out of turn while the turn owner refills
       its sizing pipeline (two cycles after each grant); an owner with no request
       passes the turn (``fdm_burst_arb``). Weights set the shares while write slots or
       W are the bottleneck and bursts are three beats or longer; with one- or two-beat
       bursts (MAX_BURST or packets) grants out of turn take many freed slots and shares
       drift toward equal, the more so with one-beat bursts and the faster W runs.
     - Sizing is two registered stages, so a channel cannot request in the cycles after
       its grant; without fill grants W would idle. WEIGHT still sets the turn length.
   * - In HALTED, records are still written for packets whose data all returned OKAY
       before the halt (``fdm_cpl``, ``rec_due``); the plan says no AW in HALTED.
     - Those packets are in memory and OKAY; their records keep HEAD authoritative up
       to the halt.
   * - Flush request and acknowledge are dedicated two-flop levels, four-phase
       (``u_flush_req_sync``, ``u_flush_ack_sync`` in ``fdm_pktfifo``), not bits in the
       snapshots.
     - The flush gets its own handshake, independent of snapshot latency; the
       soft-reset request and echo still ride in the snapshots.
   * - Cause and ERR_INDEX stay readable after the soft reset, until the next start.
     - Software reads the cause after it has reset the channel.
   * - A channel leaves DISABLED only once enable has been seen low since its last soft
       reset, and resets the control domain did not request (``wb_rstn``,
       ``s_rstn[i]``) step ``rst_done`` so it clears enable and TAIL (``fdm_chctl``,
       ``fdm_wb_ch``).
     - Otherwise the core could restart on the old enable and a stale TAIL after such a
       reset (the R17 case).
   * - RING_BASE bits below 16 bytes and above the address width are dropped on write,
       not refused.
     - The fetch and record addresses stay aligned and inside the address space.
