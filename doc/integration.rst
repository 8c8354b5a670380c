Integration guide
=================

For the chip team that instantiates ``fdm_top`` (robot-main) or ``fdm_top_min``
(robot-min). Port lists are in :doc:`interfaces`; sources are ``rtl/fdm.f`` or the
FuseSoC core ``fafnir_dma.core`` (``fusesoc run --target lint``, ``lint_min``, ``sim``).

.. contents::
   :local:

Clocks
------

=============== ================ =========================== =================================
clock           constrained at   exercised by the tests      notes
=============== ================ =========================== =================================
``aclk``        500 MHz (2 ns)   2 ns                        AXI master, core units
``s_clk[i]``    200 MHz (5 ns)   1.1 to 13 ns per channel,   one per channel, any phase;
                                 fixed and jittered          ``top_clocks``
``wb_clk``      100 MHz (10 ns)  10 ns                       Wishbone, ``irq``
=============== ================ =========================== =================================

All clocks are mutually asynchronous and must run during and after every reset. Other
``aclk`` or ``wb_clk`` frequencies have not been simulated or timed. The throughput
figure of the README (no drop, all channels at full rate) is measured at the clocks of
the first column.

Resets
------

All resets are active low and each belongs to its domain:

=============== ============ ================================================================
reset           domain       what it resets
=============== ============ ================================================================
``aresetn``     ``aclk``     the block: core, each channel's FIFO core and stream halves,
                             the control domain's snapshot and counter ends
``wb_rstn``     ``wb_clk``   the Wishbone port at once, then the register file; the core
                             sees it as a soft reset of every channel
``s_rstn[i]``   ``s_clk[i]`` channel i's ingress framing; the core sees it as a soft reset of
                             channel i
=============== ============ ================================================================

The block reset is a closed loop: any ``aresetn`` pulse the cell library accepts holds
the core until every stream domain and the control domain have been sampled in reset,
so there is no width rule and no sequencing between the three resets. The core leaves
reset at most two periods of the slowest stream clock (or of ``wb_clk``) plus four
``aclk`` cycles after the pulse. Stream clocks may run from 200 MHz down to stopped: a
stream domain not seen in reset within 4096 ``aclk`` cycles (a clock under about
0.4 MHz, or stopped) is left behind, and only its channel waits, reading as soft reset
pending, until its clock runs. ``aclk`` and ``wb_clk`` must run during and after every
reset, and ``aresetn`` is asserted at power-up. Reset the stream source together with
``s_rstn[i]``. After any reset, software waits for CTRL.soft_reset = 0
(:doc:`programming`). Details are in the specification's *Resets* section.

Crossing constraints
--------------------

``syn/fdm.sdc`` carries them:

* One clock per port: ``aclk``, ``wb_clk`` and ``s_clk<i>`` for every channel, with input
  and output delays of 30 % of the period on every port for setup, each against its own
  domain's clock. For hold, a neighbouring register at the fast corner: inputs change no
  earlier than 30 ps after the edge (its clock-to-Q), outputs must hold 40 ps (its hold
  time). A BUFx2 drives every input but the clocks; every output drives 4 fF. Replace
  these with the neighbours' real figures. The input minimum is taken from the ideal
  clock edge, while the block's registers see their clock-tree delay: on robot-min the
  flow's hold repair inserted 10,073 buffers at clock-tree synthesis.
* The domains are one asynchronous clock group with ``-allow_paths``: the crossing paths
  stay timed, where a plain asynchronous group would cut them.
* Every path between two clocks is bounded by ``set_max_delay -ignore_clock_latency`` to
  the shorter of the two periods. A gray pointer moves by one code step per source
  cycle, so its bits must land within one source cycle to be sampled at most one step
  apart; a payload read across (status and token FIFO entries, handshake bundles) must
  settle within the destination cycle that uses it.
* ``s_rstn[i]`` also reaches the control domain's level synchronizer through the
  asynchronous clear of the stream side's reset-taken flop (``fdm_rst_taken``), so its
  bound adds the port's input delay to the on-chip wire's.

There are no false paths and no multicycle paths. Crossing synchronizers are
``fdm_sync`` (two flops), ``fdm_hs_sync`` and ``fdm_rst_sync``; a flow that maps
synchronizer cells replaces those wrappers.

RAM wrapper
-----------

Every RAM is ``fdm_ram_1r1w``: one write port (``wclk_i``, ``we_i``, ``waddr_i``,
``wdata_i``), one read port (``rclk_i``, ``re_i``, ``raddr_i``) with the data
registered one cycle after ``re_i``; the clocks may differ, with no write mask and no
reset of the contents.

============================ ======================= ==================================
instance                     robot-main              robot-min
============================ ======================= ==================================
packet FIFO, per channel     256 x 128, two clocks   128 x 64, two clocks
completion packet info       256 x 192, ``aclk``     16 x 128 (flops)
============================ ======================= ==================================

With ``FDM_ASAP7_MACROS`` defined, arrays over 4,096 bits are tiled from ASAP7
``fakeregfile_128x64`` (depth in 128s, width in 64s, a registered read select across
deep tiles); otherwise the wrapper's own behavioural model is used. To map another
memory compiler, add a branch beside ``gen_macro`` that instantiates its two-port
macro with the same one-cycle read. The packet FIFO reads only rows published to the
core through the gray pointer, so the crossing needs no same-address read-during-write
behaviour; check ``fdm_cpl`` before choosing a macro whose same-address behaviour is
undefined.

Area and timing
---------------

Measured by the make targets (the README gives the commit of each figure):

* ``make synth``: both configurations, stock OpenROAD flow synthesis for ASAP7, then
  OpenSTA at the slow corner before placement (ideal clocks, no wire load);
* ``make pnr``: robot-min through placement, clock trees, routing and timing with
  extracted parasitics, setup and hold at the slow and the fast corner;
* ``make -f syn/pnr.mk place-main``: robot-main through placement only (a routed design
  of its size needs more memory than the machines it was built on), timed from
  placement parasitics before clock-tree synthesis.

The fakeregfile macro has one Liberty corner, used at both.

=============================== ========================== ==========================
figure                          robot-main                 robot-min
=============================== ========================== ==========================
cells / area after synthesis    183,568 / 37,186 um^2      56,635 / 8,935 um^2
aclk setup slack, synthesis     +0.676 ns                  +0.733 ns
aclk setup slack, placed        +0.701 ns                  --
aclk setup slack, routed        --                         +0.524 ns
hold slack, routed, fast corner --                         +0.012 ns
routed: DRC / antenna / open    --                         0 / 0 / 0
instances / utilisation, placed 194,242 / 40.5 %           69,142 / 45.2 % (routed)
=============================== ========================== ==========================

The routed robot-min figures are of the release RTL and constraints. The placed
robot-main figures are of earlier RTL and an SDC without port hold constraints; it was
not placed again.
