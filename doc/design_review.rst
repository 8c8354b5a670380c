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

Second review
-------------

A second review of the plan worked six more cases through it; all six held for the
plan. The changes made for them were reviewed in turn (rows R26-R30).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R20
     - ``s_rstn[2]`` drains a running channel to HEAD = TAIL = 0, but the control
       domain keeps enable and TAIL = 24; the next TAIL write is ACKed and halts the
       channel with RING_OVERRUN, and the coalescer reads HEAD 20 -> 0 as 65,516
       completions. After ``wb_rstn`` an enable or TAIL write is ACKed while the
       drain still runs, then wiped.
     - high
     - The end of every drain steps ``rst_done``, which clears enable and TAIL and
       re-baselines the coalescer. Soft reset reads pending from two to three
       ``wb_clk`` cycles after ``s_rstn[i]`` until stream i has taken and released
       its framing reset, from the control domain's own reset and from ``core_up``
       low, until the second status snapshot after them, while that snapshot shows
       DRAINING, and in the cycle the clear applies.
     - ``top_resets.stream_reset_at_head_20_tail_24``, ``writes_right_after_control_reset``, ``tail_writes_across_stream_reset``; SVA ``a_pending_refuses``, ``a_tail_write_kept`` (``fdm_wb_ch``)
   * - R21
     - Reset levels reach running logic of another domain with an asynchronous
       edge, and a pulse shorter than a receiving clock period is missed: the stream
       side then waits for a flush that never comes.
     - high
     - ``fdm_rst_level``: a reset synchronizer in the receiving domain catches any
       pulse, a two-flop sync makes both edges synchronous; levels come from the
       source's synchronized reset. Inside a stream domain both reset groups assert
       on an ``s_clk`` edge.
     - ``top_resets.short_stream_reset_pulse``, ``short_control_reset_pulse``, ``stream_reset_fall_at_16_phases``; metastability itself is outside zero-delay simulation
   * - R22
     - ``aresetn`` 700 bytes into a 1,500-byte packet: the rest enters the emptied
       FIFO with a status entry for 1,500 bytes; the channel hangs.
     - high
     - The block reset marks the open packet discarded to its end (``fdm_ingress``,
       as built). The test found the core restarting on the old enable and TAIL
       after ``aresetn``; the core now trusts control snapshots from the third
       transfer after its reset and starts a channel only after a trusted one with
       enable low.
     - ``top_cases.block_reset_mid_packet_drop``, ``_stall``, ``block_reset_remainder_after_rearm_drop``, ``_stall``
   * - R23
     - Packet 5's last B is OKAY, packet 6's first B one cycle later is DECERR;
       the halt withholds packet 5's record, which is due.
     - medium
     - Records due before the halt still issue in HALTED (as built); the
       specification says so.
     - ``top_cases.good_record_beside_next_decerr`` (Bs one cycle apart)
   * - R24
     - Three last-burst Bs in successive cycles free three slots that data bursts
       take while the records are in the pipeline; two records wait ~100 cycles.
     - medium
     - A packet's last data B hands its slot to the record; a dropped record
       releases it.
     - ``top_cases.record_latency_all_slots_taken``, ``record_latency_slot_pressure_random`` (worst 6 cycles; neither reproduced the wait on the old RTL); SVA ``a_rec_has_slot``, ``a_hand_count``
   * - R25
     - RUNT_MIN = 128, 64-byte buffer, 1,000-byte packet: if the FIFO counts bytes
       it receives the packet never commits and every later one is a runt.
     - medium
     - RUNT_MIN is compared with kept stream bytes, truncated ones included; the
       ingress signals the commit, also on a beat whose bytes are all cut.
     - ``top_cases.runt_min_above_buffer_length``, ``runt_min_above_buffer_length_127``; ``test_model.test_runt_min_counts_truncated_bytes_with_short_buffers``
   * - R26
     - Short ``aresetn`` (0.5 ns) with a stale control snapshot in flight: a second
       snapshot captured before the control domain clears enable starts the
       channel on the old TAIL and ring.
     - medium
     - Trust from the third transfer after the core's reset, enable and request
       sent as 0 while ``core_up`` is low, and an input rule: ``aresetn`` low for at
       least four ``wb_clk`` cycles. Replaced by the closed-loop block reset (R35, R39).
     - ``top_resets.block_reset_min_width_at_8_phases``; ``top_resets_runt.short_block_reset_pulse``; ``top_cases.block_reset_*``
   * - R27
     - The stale snapshot's soft-reset toggle differs from the core's reset echo:
       a drain nobody requested after ``aresetn``.
     - low
     - The toggle acts only in trusted snapshots (``a_no_stale_request``).
     - ``top_cases.block_reset_*`` (STATUS DISABLED after the reset)
   * - R28
     - A runt ``s_rstn`` pulse resets the stream framing but not the aclk
       synchronizer; the channel drops every packet for good.
     - low
     - Levels come from the source domain's synchronized reset.
     - ``top_resets.short_stream_reset_pulse``
   * - R29
     - The freshness hold makes ring writes ERR for ~10 ``wb_clk`` cycles after
       power-up; the register map does not say so.
     - low
     - Ring registers are held only by a requested soft reset; the map says to wait
       for CTRL.soft_reset = 0 before TAIL and enable; the testbench does.
     - every top-level module (``FdmEnv.start``)
   * - R30
     - The interface description still gave the old commit point.
     - low
     - ``pk_commit`` and ``pk_nbytes`` rows rewritten.
     - ``doc/interfaces.rst``

Code review
-----------

A review of the RTL worked these cases through it; each has a directed test, written from
the specification, that fails on the RTL as reviewed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R31
     - Every channel streams, MAX_BURST one to four beats, Bs withheld 2,000 cycles:
       data grants stop at 14 of 16 slots (3 of 4 on robot-min), as a reserve is kept
       for records that take handed slots.
     - medium
     - The reserve is gone: a data grant needs one free slot (``fdm_burst``, ``a_data_slot``);
       a record still takes the slot its packet's last data B hands it.
     - ``top_inflight.all_slots_in_flight``, ``long_b_latency`` (both configurations; the
       bus count takes a B before an AW of the same cycle)
   * - R32
     - A one-burst packet is granted while AWREADY is low; an OKAY B on its ID arrives
       first: it retires the write and frees its slot, the record can go before the
       data's own B, and the data's DECERR is lost. Four such Bs free four slots and
       overflow the AW queue (``a_awq_count`` fires).
     - high
     - A B is taken only while its ID has more AW and WLAST handshakes than Bs taken
       (``fdm_cpl``, per-ID counts in flops); any other B is consumed, frees nothing and
       sets GLB_ERR bit 0.
     - ``top_glb.stray_b_while_aw_held``, ``stray_b_while_aw_held_data_decerr``,
       ``four_stray_bs_while_aw_held``
   * - R33
     - RING_BASE = 2^AddrBits - 16, RING_LOG2 = 1: enable is accepted and slot 1 wraps to
       address 0.
     - high
     - CTRL enable gets ERR when base + 16 x 2^RING_LOG2 > 2^AddrBits, from a flag
       registered after each ring register write (``fdm_wb_ch``, ``a_ring_flag``).
     - ``top_errors.ring_at_top_of_address_space`` (a ring ending exactly at the top
       works)
   * - R34
     - Four statuses outstanding, status FIFO full: a runt's last beat, or an idle close
       before the commit point, waits for a status entry it never writes; TREADY falls.
     - medium
     - A last beat waits for status space only if it ends a committed packet
       (``fdm_pktfifo``, ``a_runt_no_status_wait``).
     - ``unit_pkt.runt_end_with_status_fifo_full``
   * - R35
     - A 40 ns ``aresetn`` (the input rule's minimum) with a 20 MHz or 10 MHz ``s_clk``:
       the core leaves reset before that stream domain has seen it and
       ``a_pub_forward`` fires.
     - high
     - Closed-loop block reset (``fdm_rst_seq``): the core and every FIFO core half stay
       in reset until each stream block reset and the control snapshot ends were sampled
       low after the pulse; no width rule (``a_core_after_seen``, ``a_ch_with_core``).
     - ``top_resets.block_reset_40ns_slow_stream_clock_at_8_phases``,
       ``block_reset_with_10mhz_stream_clock``, ``two_block_resets_100ns_apart``
   * - R36
     - Channel halted, soft reset, IRQ_STATUS cleared; ``aresetn`` at some offsets after
       the clear sets the channel's error bit again (12 of 40 offsets on robot-main).
     - medium
     - ``fdm_hs_sync`` resets only its toggles; the held bundle changes only at a launch,
       and a source launches only once its acknowledge synchronizer shows the real
       acknowledge (``a_hold_stable_at_load``, ``a_launch_acked``).
     - ``top_resets.no_error_interrupt_from_block_reset``
   * - R37
     - Reads right after a 15 ns ``wb_rstn`` return reset values of core-side state:
       CNT_PROTO, STATUS cause, ERR_INDEX and GLB_ERR read 0 on the first access.
     - medium
     - The control-side snapshot ends take only the block reset, so reads after
       ``wb_rstn`` return the last delivered value.
     - ``top_reset.reads_right_after_control_reset``
   * - R38
     - Drop policy, hundreds of descriptors posted, Bs slow: the ingress runs out of
       tokens and counts the drops as DROP_NODESC, as if nothing were posted.
     - low
     - CNT_DROP_BEHIND at 0x4C; ``fdm_desc`` reports ``posted`` in the control bundle to
       the stream side (``a_drop_one_counter``).
     - ``top_policy.drop_behind_counted_apart``
   * - R39
     - After ``aresetn`` the core trusted control snapshots from the third transfer on,
       which rested on the pulse width; two resets 100 ns apart with an enable between
       were untested.
     - medium
     - The control source end resets with the block after the core; the core trusts the
       first transfer after its reset.
     - ``top_resets.two_block_resets_100ns_apart``, ``block_reset_min_width_at_8_phases``,
       ``top_resets_runt.short_block_reset_pulse``
   * - R40
     - (found while building R35) A stream clock stopped during ``aresetn`` would hold the
       whole block in reset.
     - medium
     - After 4096 ``aclk`` cycles the core and control leave reset without that channel;
       it stays in reset and reads as soft reset pending until its clock runs.
     - ``top_late_channel.stream_clock_stopped_through_aresetn``; ``fdm_rst_seq`` ``a_ch_after_seen`` and cover ``c_late_channel``

Review of the code-review changes
---------------------------------

The two changes that move the architecture (all write slots usable, R31; the closed-loop
block reset, R35) were reviewed before they were built by a reviewer who had no part in
them, working concrete cases through the proposals. S rows: write slots; B rows: block reset.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - robot-main, WREADY low, 16 data bursts past AW: a B on ID 1 for a write whose W
       has not gone out is taken (it counts against the AW handshake), frees a slot,
       and the 17th grant finds the W order queue full; its AW goes out with no W.
     - medium
     - A B is taken only while its ID has more AW handshakes and more WLAST
       handshakes than Bs (``fdm_cpl``); any other B is stray (GLB_ERR bit 0).
     - SVA ``a_wlast_out_le_tags``, ``a_b_pop_has_tag`` (``fdm_cpl``), ``a_w_ch``
       (``fdm_burst``); no directed test of a B before WLAST yet
   * - B1
     - The proposal's list of clears while the control side's block reset is low left
       out the baselines (status valid, halt and soft-reset baselines, freshness,
       coalescer rebase): with the status ends reset on ``aresetn``, IRQ_STATUS would
       read 0x0001_0000 after every pulse, HEAD 5 -> 0 would count 65,531 completions.
     - medium
     - Every clear ``core_up`` gave is taken from ``w_blk_rst_n`` itself, ahead of the
       compares.
     - ``fdm_wb_ch`` ``a_core_down_rebases``, ``a_core_down_no_err_irq``;
       ``top_resets.no_error_interrupt_from_block_reset``
   * - B2
     - Same omission: the enable-write guard is not re-armed after ``aresetn``; an enable
       written about 55 ns after the control side's release rides in the first trusted
       snapshot and ``need_low`` keeps the channel DISABLED while CTRL reads enable 1.
     - medium
     - Freshness clears while ``w_blk_rst_n`` is low: enable and TAIL writes get ERR
       until the second status transfer after it.
     - ``fdm_wb_ch`` ``a_fresh_clear``; ``top_resets.two_block_resets_100ns_apart``
   * - B3
     - ``wb_rstn`` taken on a ``wb_clk`` edge leaves the Wishbone port live for two edges
       in reset: ACK or ERR high while RST_I is asserted (*Wishbone B4*, reset
       operation).
     - low
     - The port flops take ``wb_rstn`` at once; the register file two edges later with
       its own STALL copy (an asynchronous reset on its write enables was not taken: a
       torn register could ride in a snapshot).
     - ``top_resets.short_control_reset_pulse``; ``fdm_wb`` ``a_stall_copies``,
       ``a_port_first``

Review of the latency and reset-pending changes
-----------------------------------------------

Two later changes move the architecture: data grants wait while the W backlog is full
(W rows), and the control domain's soft-reset pending window follows the stream
domain's reset-taken level (P rows). Each was reviewed before it was built by a
reviewer with no part in it, working cycle-by-cycle cases through the proposal; the
P review found one fault of the existing design (P1).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - robot-main, MAX_BURST 2 KiB, the owed count taken a cycle late: two 94-beat
       bursts are granted in consecutive cycles with W idle, eight records follow, the
       memory holds 8 waiting AWs and the eighth record's AWVALID comes 96 cycles after
       its last B. Comparing against the limit minus one largest burst underflows
       (128 > 16 beats).
     - high
     - The count includes the grant of the cycle: per-channel sums from flops beside
       the arbiter, the grant selects one; the W handshake is registered.
     - ``fdm_burst`` ``a_owed_exact``, ``a_data_under_cap``;
       ``top_reclat.records_behind_burst_bunch``
   * - W2
     - Records are not capped: one 128-beat burst followed by nine records (two short
       packets on one channel) fills a memory that takes AWs while fewer than 8 wait;
       the ninth record's AWVALID comes about 96-130 cycles after its B.
     - medium
     - None in the RTL: the bound in the specification carries a MAX_BURST term when
       eight or more records follow one data burst; the miss at long MAX_BURST is a
       known issue.
     - ``make bench`` (``bench_burst_records``, a measurement)
   * - W3
     - The bound counts W beats, not cycles: with a 32-beat limit and WREADY low 60 % of
       the time, eight records behind three 16-beat bursts wait about 80 cycles.
     - low
     - WAheadBeats = 16 on both configurations (about 40 cycles in that case).
     - no committed test under WREADY back-pressure at full load
   * - P1
     - Existing design: two ``s_rstn[i]`` pulses 26-41 ns apart at 200 MHz; both drains
       end between two status captures, the ``rst_done`` toggle cancels, enable and TAIL
       stay set, the channel stays DISABLED with CTRL.soft_reset 0 and refuses its ring
       writes (a hang of the channel).
     - high
     - ``rst_done`` is a 2-bit gray count (at most three drains end between captures);
       a drain also waits for the last flush acknowledge to fall.
     - ``top_pending2.double_stream_reset_pulse``; ``fdm_chctl`` ``a_flush_four_phase``,
       ``a_rst_done_step``
   * - P2
     - The framing reset can be low for one ``s_clk`` period, not two (the pin falls in
       the setup window of the assert pipeline's first flop, which resolves to 1).
     - low
     - The figure is stated as one period; the reset-taken flop also requires the first
       assert flop high, so it never rises in the cycle the framing reset falls.
     - ``fdm_rst_taken`` ``a_taken_not_in_reset``, ``a_taken_after_low``
