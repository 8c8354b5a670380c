Programming guide
=================

Driver sequences for Fafnir-DMA. Registers are in :doc:`registers` (C:
``include/fdm_regs.h`` or ``include/fdm_regs_min.h``, with ``include/fdm_defs.h``);
behaviour is in :doc:`spec`. Beside each sequence is the top-level test
(``dv/tests``, module::case) that performs it.

.. contents::
   :local:

Bring-up after reset
--------------------

1. Release ``aresetn``, ``wb_rstn`` and every ``s_rstn[i]`` (see :doc:`integration`).
2. For each channel, poll CTRL until ``soft_reset`` reads 0. After power-up this takes
   about 15 ``wb_clk`` cycles, up to about six periods of a slow stream clock longer;
   after ``wb_rstn`` or ``s_rstn[i]`` alone it takes the drain of that channel.
3. Read ID (0x4644_4D41), VERSION and CAPS0/CAPS1: channel count, beat bytes, address
   bits, write slots, and the MAX_BURST and RUNT_MIN limits.

Tests: every top-level case starts this way (``FdmEnv.start``);
``top_regmap::reset_values_and_access`` then reads every register against its reset
value; ``top_resets::writes_right_after_control_reset`` writes right after a
``wb_rstn``; ``top_pending::slow_stream_powerup`` brings up after short power-ups with a
1-4 MHz stream clock and re-arms at once.

Ring set-up
-----------

With the channel DISABLED:

1. Allocate 2^RING_LOG2 x 16 bytes, 16-byte aligned, inside the address space.
2. Write RING_BASE_LO, RING_BASE_HI (robot-main only; robot-min reads 0), RING_LOG2.
3. Optionally RUNT_MIN, IDLE_GAP, MAX_BURST, IRQ_COUNT, IRQ_TIME.
4. Write CTRL with ``enable`` = 1, ``stall`` for the no-descriptor policy and ``weight``.

The ring registers get ERR once the channel has left DISABLED; a CTRL write with enable
= 1 gets ERR while a soft reset is pending and, by the register description, when the
ring would pass the top of the address space.

Tests: ``top_single::one_channel_random``, ``top_multi::all_channels_random``
(``FdmEnv.setup_channel``); ``top_regs::ring_registers_locked_outside_disabled`` for the
ERR cases.

Posting buffers
---------------

For ring index TAIL (slot = TAIL mod 2^RING_LOG2):

1. Write the descriptor: bytes 0-7 buffer address, 8-11 length (both multiples of 4,
   length not 0), 12-15 with bit 31 OWN = 1.
2. Make the descriptor visible in memory (barrier), then write TAIL = index + 1
   (mod 2^16). Several descriptors may go out with one TAIL write.
3. Keep TAIL - HEAD within the ring size; more is RING_OVERRUN.

Tests: ``top_single::one_channel_random`` (``FdmEnv.post_buffers``);
``top_errors::tail_overrun_and_small_ring`` re-posts whenever HEAD frees a slot.

Completion and interrupts
-------------------------

The block writes a 16-byte record over each descriptor it has used: time stamp, bytes
written, OWN = 0, DONE = 1 and the ingress flags (PROTO, KEEP, TRUNC, NO_TLAST). HEAD
advances once the record's write returned OKAY, so every slot from the old HEAD up to
HEAD holds a finished record.

Coalescing, per channel: IRQ_COUNT completions, or IRQ_TIME ticks after the oldest
unreported completion (a tick is TIME_PRE + 1 ``wb_clk`` cycles); either restarts both.
Set IRQ_ENABLE for the channels' completion and error bits. The handler:

1. reads IRQ_STATUS and writes back what it read (W1C; a new event in the same cycle
   is kept);
2. for each completion bit, reads HEAD and consumes records up to it, then re-posts;
3. for each error bit, handles the halt (next section).

``irq`` is a level: OR of IRQ_STATUS AND IRQ_ENABLE.

Tests: ``top_irq::count_threshold``, ``time_threshold_when_completions_stop``,
``count_and_time_together`` (handler W1C on every rise), ``error_bit_w1c_and_level``;
records and HEAD are compared with the model at the end of every case
(``FdmEnv.check``).

Errors and recovery
-------------------

A halted channel shows STATUS.state = HALTED, the first cause in STATUS.cause and its
ring index in ERR_INDEX, and sets its IRQ_STATUS error bit. The other channels run on.
Recovery is always: soft reset (below), fix the cause, set up the ring again and
re-post from index 0. Cause and ERR_INDEX stay readable until the next start.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - cause
     - meaning for software
     - test
   * - DATA_SLVERR, DATA_DECERR
     - a buffer write failed; packet ERR_INDEX and later have no record
     - ``top_errors::decerr_middle_burst_while_streaming``, ``long_packet_on_halted_channel``
   * - REC_SLVERR, REC_DECERR
     - a record write failed; HEAD stops at ERR_INDEX, records past it are not valid
     - ``top_errors::record_error_freezes_head``
   * - RD_SLVERR, RD_DECERR, RD_LAST
     - descriptor read failed at ERR_INDEX; check the ring's mapping
     - ``top_errors::poison_slots_0`` .. ``3``, ``rlast_wrong_beat``
   * - DESC_UNOWNED, DESC_ZERO_LEN, DESC_ALIGN, DESC_RANGE
     - the descriptor at ERR_INDEX is not ready, empty, misaligned or past the address space
     - ``top_errors::poison_slots_0`` .. ``3``, ``ring_wrap_onto_unowned``
   * - RING_OVERRUN
     - TAIL was moved more than a ring ahead of HEAD
     - ``top_errors::tail_overrun_and_small_ring``

GLB_ERR (a B or R on an ID with nothing outstanding) points at the interconnect, halts
nothing and is sticky until ``aresetn`` (``top_glb::stray_b_response``,
``stray_r_response``). Packet faults do not halt: they come as flags in the record and
in the channel's counters (``top_ingress::error_kinds_one_channel``); drops count in
CNT_DROP_NODESC and CNT_DROP_RUNT (``top_policy::drop_policy``) and CNT_DROP_BEHIND.

Soft reset
----------

1. Write CTRL with ``soft_reset`` = 1 and the stall and weight the channel is to keep
   (the write sets them like any CTRL write); enable is cleared by the same write.
2. Poll CTRL until ``soft_reset`` reads 0. Meanwhile the channel drains its writes in
   flight, the FIFO is flushed, and writes of enable = 1, TAIL and the ring registers
   get ERR.
3. The channel is DISABLED with HEAD = TAIL = 0; counters are kept. Set up the ring and
   enable again.

Resets the control domain did not request (``wb_rstn``, ``s_rstn[i]``) end the same
way: CTRL.soft_reset reads 1 until they are done; wait for 0 before writing TAIL or
enable.

Tests: ``top_reset::soft_reset_with_writes_in_flight`` (request with writes in flight,
poll, re-arm at once), ``top_errors::error_while_draining``,
``top_resets::tail_writes_across_stream_reset``, ``top_pending::slow_stream_reset_rearm``
(``s_rstn`` at a slow stream clock, re-arm at the first 0).

Timing of register effects
--------------------------

Registers live in the ``wb_clk`` domain. A write is ACKed the cycle after it is
accepted; the core sees it with the next control snapshot, a handshake transfer to
``aclk`` (latest value wins, all of one channel's fields together, so a new TAIL never
arrives with an old ring base). STATUS, HEAD, ERR_INDEX and GLB_ERR are snapshots from
``aclk``, and the counters from each ``s_clk``, resampled continuously: a read returns
a value a few cycles of both clocks old, so software polls for the state it waits for
and never counts cycles.

* The ingress applies a CTRL write (stall or drop policy, run state) within 3
  ``wb_clk`` + 10 ``aclk`` + 6 ``s_clk`` cycles of its ACK; a packet whose first beat
  is accepted earlier may see the old policy.
* The ring base and size are taken when the channel starts; RUNT_MIN at a packet's first
  beat (``unit_pkt::runt_min_idle_gap_changes``).
* After a TAIL write the descriptor fetch starts once the snapshot arrives; the
  descriptor must be in memory before the write.
* ``s_rstn[i]`` reaches the control domain two to three ``wb_clk`` cycles late; a write
  accepted before that is undone by the reset
  (``top_resets::tail_writes_across_stream_reset``).

Tests that poll this way: ``top_errors`` (``wait_state``), every case's counter check
(``FdmEnv.check_counters``).
