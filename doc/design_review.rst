Design review
=============

The plan was reviewed before design work by reviewers who saw only the
requirements and the plan, working concrete cases through it. Each row is one
finding: the failing case, its severity, the fix now in the design, and the test
or run that covers it (cocotb tests as ``module.test`` in ``dv/tests``).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Publish cap lifts, gray pointer jumps 8 -> 20 in one ``s_clk``; the core
       samples a value in between and bursts unwritten rows.
     - high
     - Every crossing gray pointer steps at most one per source cycle; asserted.
     - SVA one-bit-per-cycle on every crossing gray pointer (``fdm_pktfifo``, ``fdm_cdc_fifo``); ``top_clocks`` (``fixed_fast_and_slow``, ``randomized_periods``); ``unit_pkt.clean_traffic`` at five clock ratios
   * - R2
     - Slots counted at the AW handshake: three grants before the first AW
       completes on robot-min; five writes in flight, W queue overflows.
     - high
     - The grant takes the slot and advances cursor and rows granted.
     - SVA writes-in-flight <= slots (``fdm_burst``); ``top_inflight.long_b_latency`` (robot-min, 300-cycle B, bus monitor)
   * - R3
     - ``s_rstn[i]`` clears the stream half of the crossings while the core runs;
       stale rows and DONE records for packets that never came.
     - high
     - ``s_rstn[i]`` resets framing only; crossing state is reset by the block
       reset; the core sees ``s_rstn[i]`` as a soft reset.
     - ``top_reset.stream_reset_under_traffic``; ``unit_pkt.frame_reset_mid_traffic``, ``unit_pkt.frame_reset_discards_until_flush``
   * - R4
     - ``wb_rstn`` resets the AXI master mid-burst (WVALID drops without WLAST);
       ``aresetn`` loses an accepted Wishbone cycle.
     - high
     - Each reset resets its own domain; ``wb_rstn`` is a soft reset of every
       channel; ``aresetn`` reaches the control domain as a level.
     - ``top_reset.control_reset_under_traffic`` (AXI rule checker on the master port), ``top_reset.block_reset_during_wishbone_cycle``
   * - R5
     - RING_BASE rewritten while packet 10 is in flight; its record lands in the
       new ring.
     - high
     - Each slot carries its record address; ring base latched at start; ring
       registers writable only while DISABLED.
     - ``top_regs.ring_registers_locked_outside_disabled``
   * - R6
     - Unowned slot fetched early halts the channel before packet 4's valid
       descriptor is used; halt point depends on memory latency.
     - medium-high
     - A bad entry becomes a poison slot in order; the channel halts when HEAD
       reaches it.
     - ``top_errors.ring_wrap_onto_unowned`` (random memory latency); ``top_errors.poison_slots_*``
   * - R7
     - Ring of 4, HEAD = 2, TAIL = 7: slot 2 fetched again while in use.
       RING_LOG2 = 16 reads a full ring as empty.
     - medium
     - Fetch only while fetch - HEAD < ring size; TAIL - HEAD > ring size halts
       with RING_OVERRUN; RING_LOG2 <= 15.
     - ``top_errors.tail_overrun_and_small_ring``
   * - R8
     - Zero-byte packet: status with 0 rows is never popped and the publish cap
       never lifts; at offset 4 a phantom row shifts the next packet.
     - medium
     - A packet that ends uncommitted, and always one of zero bytes, is a runt.
     - ``top_small.zero_and_one_byte``, ``top_small.zero_byte_on_every_channel``; ``unit_pkt.violating_traffic``
   * - R9
     - MAX_BURST 1 KiB on robot-min needs 129 rows of 128; RUNT_MIN 1100 with a
       1 KiB FIFO never commits.
     - medium
     - Writes saturate to the ranges in the register map, reported in CAPS1.
     - ``top_regs.saturating_writes``, ``top_regs.largest_burst_long_packets``
   * - R10
     - Buffer at 0x...0FFC: a one-beat first burst with the last-beat mask writes
       12 bytes below the buffer.
     - medium
     - WSTRB = first mask AND last mask; bursts clamped at both ends; asserted.
     - SVA strobes and bursts inside the buffer (``fdm_burst``); ``top_boundary.four_bytes_below_4k``, ``top_boundary.buffer_ends_at_4k`` (guard bytes checked byte by byte)
   * - R11
     - DECERR halts a channel while a 3 KiB packet fills its FIFO; TREADY stays
       low and the drop policy never applies.
     - low
     - While HALTED the core discards published rows and status.
     - ``top_errors.long_packet_on_halted_channel``, ``top_errors.decerr_middle_burst_while_streaming``
   * - R12
     - Record of packet n fails after record n+1 was issued: slot n+1 shows DONE
       and HEAD could skip n.
     - medium
     - HEAD advances only on an OKAY record B whose index equals HEAD; it freezes
       after a record error.
     - ``top_errors.record_error_freezes_head``
   * - R13
     - R beat with RLAST = 0 dropped: the read never retires and a soft reset
       waits for ever.
     - medium
     - Beats on an ID with a read outstanding are always consumed and counted; a
       wrong RLAST is an R error.
     - ``top_errors.rlast_wrong_beat``
   * - R14
     - B error while DRAINING moves to HALTED and the flush never happens; a later
       reject overwrites the first cause.
     - low-medium
     - DRAINING dominates; soft reset from any state; HALTED issues no AR; first
       cause sticks.
     - ``top_errors.error_while_draining``
   * - R15
     - Soft reset mid-packet: the rest of the packet becomes a new packet with a
       clean DONE record.
     - low
     - The ingress keeps framing and discards the open packet to its end.
     - ``top_reset.soft_reset_with_writes_in_flight``; ``unit_pkt.flush_mid_packet``
   * - R16
     - First STATUS read after a soft-reset request is a stale DISABLED; software
       re-arms and the late reset wipes it.
     - medium
     - Done is an echo of the request toggle; CTRL.soft_reset reads 1 until it
       matches; enable, TAIL and ring writes get ERR meanwhile.
     - ``top_reset.soft_reset_with_writes_in_flight`` (poll and re-arm directly after the request)
   * - R17
     - HEAD = TAIL = 37, reset zeroes the core's indices but TAIL stays 37; the
       coalescer sees 65,499 completions.
     - medium
     - Soft reset leaves HEAD = TAIL = 0 on both sides; the coalescer
       re-baselines.
     - ``top_reset.soft_reset_with_writes_in_flight`` (re-arm from index 0, no spurious interrupt)
   * - R18
     - RUNT_MIN raised to 512 while a committed 300-byte packet is open: it is
       rewound and ``wr_ptr`` falls behind the published pointer.
     - medium
     - RUNT_MIN and IDLE_GAP latched at the first beat; a committed packet is
       never a runt.
     - ``unit_pkt.runt_min_idle_gap_changes`` (unit level only; no top-level test)
   * - R19
     - 19 channel registers in a 0x40 stride overlap the next channel.
     - medium
     - Channel stride 0x80.
     - ``test_regmap.py`` (header, package and testbench map agree; channel page fits 0x80)
