Mutants
=======

How well the test suite notices a wrong line of RTL. Each mutant is a deliberate test
bug: a one-line change applied to a copy of the repository in ``/tmp``, run against
the tests of its unit and thrown away. None of them is a switch, define or parameter in
the product; the RTL in ``rtl/`` is never edited.

``make mutants`` (outside CI) runs every row of ``dv/mutants/mutants.tsv`` with
``dv/mutants/fdm_mutants.py``, prints the kill ratio and fails if an old text is not
on its line, a baseline test fails, or a result differs from the table.

Draw
----

``fdm_mutants.py candidates`` lists the logic lines of the six units' files
(fdm_ingress; fdm_pktfifo; fdm_desc; fdm_burst with fdm_burst_size, fdm_burst_arb and
fdm_burst_w; fdm_cpl with fdm_chctl; fdm_wb with fdm_wb_ch and fdm_wb_irq): statements
and conditions of the module bodies, without comments, declarations, instance
connections, generate blocks, the flops' reset test, begin/end lines and everything
after ```ifndef SYNTHESIS`` (the assertions). A line is *control* if it is a condition
(``if``, ``case``, a case label, a loop) or assigns a signal whose name marks a
handshake, state, pointer, count or flag that decides when something happens; the rest
is *datapath*. The list is in file and line order, so the draw is reproducible:

.. code-block:: bash

   shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:fafnir-mutants \
        -nosalt </dev/zero 2>/dev/null) build/mutants/candidates.tsv

The first 30 control and 26 datapath lines in shuffled order are the drawn lines
(``m01``-``m56``, on the merged RTL named in the table's header). Each got one fault
written by hand; all built, so no line needed a second fault (a ``no build`` is recorded
as such and replaced on the same line). ``k01``-``k06`` are chosen by hand for fault
kinds the draw did not reach: a 4 KiB split and a MAX_BURST clamp off by one, the
RUNT_MIN compare, the ring window, record-before-data priority and a gray-code bit.
Among the drawn faults are flipped conditions, off-by-one bounds, dropped and wrong
resets, stuck handshakes (AWVALID, BREADY, RREADY paths) and WSTRB bits. Line numbers
follow the RTL as it is now; no row is on the W backlog cap of ``fdm_burst``, which is
newer than the draw.

Run
---

Per mutant: a fresh copy of the repository's files, the old text checked on its line
(exactly once), the replacement, then the row's tests one at a time through
``dv/tests/test_sim.py`` (``test_unit.py`` for ``unit_pkt``) in the row's
configuration: robot-min unless the line exists only in robot-main. The first failing
cocotb test, fired assertion or testbench cycle watchdog ends the mutant as killed. A
wall-clock time-out is not a kill, nor is a failed build. Every test named in the table
first runs on an unmutated copy and must pass. Two mutants run at a time, each on its
own Verilator build.

Results
-------

Run with ``make mutants`` on robot-min, two mutants at a time, in 37 minutes (about 5
of them the baseline) beside a layout run; the script's guard starts a test only with
6 GB available and stops it below 2 GB. Every module named in the table passes
unmutated, ``top_contain`` and ``top_wrap`` included. The modules last in each row
(``top_wrap``, ``top_reclat``, ``top_contain``, ``top_pending2``, ``top_pending``) are
the first to fail for no mutant, and the seven survivors pass them.

=========== ======= ====== ==============================================
unit        mutants killed first failing module (mutants)
=========== ======= ====== ==============================================
ingress     9       9      ``unit_pkt`` (8), ``top_policy`` (1)
pktfifo     3       3      ``unit_pkt`` (3)
desc        15      13     ``top_single`` (8), ``top_errors`` (3),
                           ``top_boundary`` (2)
burst       13      10     ``top_single`` (7), ``top_small`` (2),
                           ``top_boundary`` (1)
cpl         10      9      ``top_single`` (3), ``top_errors`` (4),
                           ``top_cases`` (1), ``top_corners`` (1)
wb          12      11     ``top_single`` (3), ``top_irq`` (2), ``top_glb``
                           (2), ``top_regs``, ``top_regmap``, ``top_wb_pipe``,
                           ``top_resets``
control     34      32
datapath    28      23
all         62      55     25 by an assertion, 7 by the watchdog, 23 by a
                           test's check
=========== ======= ====== ==============================================

**Kill ratio: 55 of 62, 88.7 %** (drawn lines alone: 49 of 56, 87.5 %); the target is
95 %, so it is missed. Leaving out m34 and m52, proved equivalent by eqy (below), gives
55 of 60, 91.7 %.

Reported faults
---------------

``r01`` is a fault reported from outside the draw, on ``fdm_ram_1r1w``'s macro branch,
which no unit file holds and only a build with ``FDM_ASAP7_MACROS`` compiles: the
two-tile read select taken from ``raddr_i[AddrBits-0-:SelBits]``, one bit above the
address. It runs on ``main_macros``, the smallest build that has the line, against
``top_ram_tiles``, and is killed (``fdm_mutants.py run --ids r01``, baseline 58 s):
the test's buffer and record compare. Verilator warns (SELRANGE) and builds the
out-of-range select as address bit 0, so the fault simulated is a select that follows
bit 0; a 4-state simulator would give X. ``make lint`` and ``make elab`` reject the line
as written (Verilator SELRANGE, slang ``range-oob``). It is not in the kill ratio above,
which is of the 62 rows of that run.

Five more faults of that branch, run the same way from a table outside the repository,
are not in the table: ``top_ram_tiles`` kills the tile write enable with ``||`` for
``&&`` (line 44), the read decode one address bit low (45), the macro write address
taken from bits 7:1 (54) and the read data taken from tile 0 alone (73). The read
select loaded on every edge, not only with ``re_i`` (67), survives; it is argued
equivalent at the ports, not proved: both consumers use ``rdata_o`` only in the cycle
after a read edge (``fdm_burst_w``'s W stage, ``fdm_cpl``'s record read), and at a read
edge both versions load the same bit. It breaks only the wrapper's own property that
read data holds while ``re_i`` is low, which no block output shows.

Survivors
---------

``fdm_mutants.py eqy ID INSTANCE`` proves a mutant equivalent at the ports of one
unit instance (gold: the repository's RTL, gate: the mutated copy), leaving the
named nets unmatched so that the partition reading them is proved whole:

.. code-block:: bash

   dv/mutants/fdm_mutants.py eqy m52 'fdm_chctl$fdm_top_min.u_top.u_cpl.gen_ch[0].u_chctl' \
       --nomatch poison_idx_q --nomatch poison_hit_q --nomatch err_idx
   dv/mutants/fdm_mutants.py eqy m34 'fdm_wb$fdm_top_min.u_top.u_wb' --regs-only --jobs 2

Both proofs pass on the RTL of this run (m52 in 1 minute, m34 in 4).

===== ================================ ================================================
id    fault                            resolution
===== ================================ ================================================
m52   ``fdm_chctl`` ``poison_idx_q``   Proved equivalent by eqy (``fdm_chctl``,
      reset to all ones                ``poison_idx_q``, ``poison_hit_q``, ``err_idx``
                                       unmatched): loaded every cycle, read only with
                                       ``poison_hit_q``, which resets to 0.
m34   ``fdm_wb`` alignment checks      Proved equivalent by eqy (``fdm_wb``, cut at
      only address bit 0               its flops): an offset 2 from a register decodes
                                       to no register, so ERR follows anyway and the
                                       page's write enable stays low.
m43   ``fdm_desc`` round-robin mask    Waived: descriptor reads become fixed-priority
      becomes "channels below"         among channels. The specification fixes no
                                       order for them and no value written changes;
                                       only which channel's read goes first.
m02   ``fdm_burst`` ``tag_rec_addr_o`` Argued equivalent, not proved: loaded at every
      reset dropped                    grant and read by ``fdm_cpl`` only with
                                       ``tag_valid_o``, which is reset. It holds only
                                       at ``fdm_top``, where eqy splits the design into
                                       about 80,000 partitions.
m09   ``fdm_burst_size`` request       Argued equivalent, not proved: a loaded buffer
      without the rows-left check      with no buffer or packet rows left does not
                                       occur, as the ingress truncates at the buffer and
                                       the grant of the last rows clears it.
m44   ``fdm_burst_size`` ``first_q``   Argued equivalent, not proved: set again by the
      set by a flush                   next buffer load and read only at a grant.
m46   ``fdm_desc`` ring mask for       Argued equivalent, not proved: dead branch, as
      RING_LOG2 = 0                    ``fdm_wb_ch`` saturates RING_LOG2 to 1..15.
===== ================================ ================================================

The requirement allows at most two waivers; m43 and four unproven equivalence
arguments make five, so the mutant requirement is not met by this run.
