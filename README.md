# Fafnir-DMA

Eight-channel AXI4-Stream to AXI4 write DMA with descriptor rings, per-packet time
stamps and hardened ingress, in SystemVerilog. Each channel takes 32-bit AXI4-Stream on
its own clock; packets land in 128-bit memory through one AXI4 master; a Wishbone B4
slave holds the registers.

```
 s_clk[i] (x N)                 |                aclk                       | wb_clk
                                |                                           |
 s_axis[i] -> fdm_ingress[i] ---+-> fdm_pktfifo[i] --rows,status--> fdm_burst --AW,W--> m_axi
 s_ts[i]      monitor, skid,    |   1R1W RAM, gray publish/free       WRR, 4 KiB split, |
              claim, truncate,  |   pointers, status/token FIFOs      write slots, W    |
              runt, idle close  |        ^ tokens                         ^   | tags    |
                                |     fdm_desc <--R------ m_axi (AR)    rec |   v        |
                                |     ring fetch, validate, prefetch      fdm_cpl <--B-- m_axi
                                |                                     records, HEAD,    |
                                |                                     channel states    |
 counters ======================+==================hs sync==========> fdm_wb <==hs==> | Wishbone
                                |                                     registers, irq --+--> irq
```

## Features

- Eight channels (robot-main) or two (robot-min), each with its own stream clock and reset.
- Hardened ingress: TVALID withdrawn or payload changed before the handshake (PROTO),
  empty or non-contiguous TKEEP (KEEP), runts below RUNT_MIN rewound out of memory,
  over-length packets truncated at the buffer (TRUNC), missing TLAST closed after IDLE_GAP
  (NO_TLAST); each error travels to the packet's completion record and a counter.
- Packet FIFO per channel in a dual-clock RAM with gray pointers, commit/rewind, a publish
  rule that keeps packets apart across the crossing, and drop or stall per channel when no
  descriptor is posted; drops for want of a descriptor and drops while the block is behind
  (descriptors posted, not yet fetched) are counted apart.
- Burst engine: weighted round-robin, bursts split at 4 KiB and at MAX_BURST, WSTRB on
  unaligned starts and ends, AW only when the whole burst is in the FIFO, every write slot
  usable (16 writes in flight, 4 on robot-min), counted at grant; a packet's last write
  slot passes to its completion record, so a record never waits for a slot; data grants
  wait while 16 W beats are owed, so few AWs queue ahead of a record's. A B counts
  only against a write whose AW and WLAST have handshaken; any other B is consumed and
  flagged.
- Descriptor rings of 16-byte descriptors, four prefetched per channel, rejected entries
  halting the channel in ring order; a ring that would pass the top of the address space
  is refused at enable.
- Completion records written in place after every data write returned OKAY; SLVERR or
  DECERR halts only that channel, with its cause and ring index.
- Wishbone B4 pipelined slave: enables, soft reset that drains in-flight writes, error
  causes, counters, interrupt coalescing by count and by time.
- Closed-loop block reset: any `aresetn` pulse holds the core until every stream domain
  and the control domain have been seen in reset, so no width rule; a stopped stream
  clock costs only its own channel. The other resets reach other domains as synchronized
  levels, reads after `wb_rstn` return the last delivered status, and writes that a reset
  would undo get ERR while it is pending, which lasts until the stream side has taken
  its reset and the drain it causes is done.
- One register description (`regs/fdm.rdl`, SystemRDL) from which the C headers, the RTL
  constant package, the testbench constants, the register chapter and IP-XACT are
  generated; a FuseSoC core (`fafnir_dma.core`, `fafnir:dma:fafnir_dma:1.0.0`).

| configuration | channels | data | address | FIFO / channel | writes in flight |
|---|---|---|---|---|---|
| robot-main (`fdm_top`) | 8 | 128 bit | 40 bit | 4 KiB | 16 |
| robot-min (`fdm_top_min`) | 2 | 64 bit | 32 bit | 1 KiB | 4 |

Documents (`make doc` builds them into `build/doc`): specification `doc/spec.rst`, unit
interfaces `doc/interfaces.rst`, registers `doc/registers.rst`, programming guide
`doc/programming.rst`, integration guide `doc/integration.rst`, design review
`doc/design_review.rst`, mutants `doc/mutants.rst`, `CHANGELOG.rst`. Register headers for
software: `include/fdm_regs.h` (robot-main), `include/fdm_regs_min.h`, `include/fdm_defs.h`.

## Running

Two commands: `bash .ci/run` installs the prerequisites (Debian packages and a pinned
Python venv in `.venv`) and runs the test command; after that, the test command alone:

```
make lint elab formal doc fusesoc-lint test
```

- `make lint`: regenerates the register files into `build/regs` and fails on any
  difference, checks `fafnir_dma.core` against `rtl/fdm.f`, then Verilator `-Wall` and slang
  on both configurations, each also with `FDM_ASAP7_MACROS` (the RAM macro tiles that
  synthesis builds; waivers in `rtl/fdm_lint.vlt` and at their line, each with its
  reason).
- `make elab`: Yosys `read_slang` on both configurations, without and with
  `FDM_ASAP7_MACROS`; fails on any latch, combinational loop, undriven or multiply driven
  net.
- `make formal`: SymbiYosys proofs (`dv/formal`, specification section Formal proofs);
  fails on any task not PASS.
- `make doc`: Sphinx, warnings as errors. `make fusesoc-lint`: the core's lint targets.
- `make test`: pytest over `dv/tests`: the model's own tests, the register-map check, the
  ingress+FIFO unit bench and the top-level cocotb simulations (Verilator, assertions on,
  random initial state, fixed seeds) of both configurations, and `top_ram_tiles` also on
  `main_macros` (robot-main with its RAMs tiled from the macro's simulation model), on two
  pytest-xdist workers (`TEST_JOBS=0` for one process; `FDM_CFGS=min` selects one build). Modules or
  cases marked `FDM_KNOWN_ISSUE` / `FDM_KNOWN_ISSUE_CASES` are known failures, listed
  below; they report XFAIL and do not fail the target (none is marked today).

Outside CI: `make cover` (coverage), `make mutants`, `make contain` (50-seed containment),
`make bench` (limits), `make gl` (gate-level run), `make synth` (both configurations),
`make pnr` (robot-min layout; `make -f syn/pnr.mk place-main` takes robot-main through
placement). Verilator, slang, Yosys, SymbiYosys with its solvers, Verible, Icarus and the
OpenROAD flow come with the machine image; `.ci/run` checks for the ones it uses.

## Measured results

Each row names the make target that measured it and the commit it measured.

| figure | robot-main | robot-min | target | measured by (commit) |
|---|---|---|---|---|
| 1,500-byte packets at a beat per stream cycle on every channel, 100-cycle B latency, 50 packets each: stall cycles (TVALID high, TREADY low) / packets dropped or truncated / records or buffers unlike the model | 0 / 0 / 0 | 0 / 0 / 0 | 0 / 0 / 0 | `make test` (`top_bench.throughput`; cfdb24b) |
| W-channel utilisation in that run, against the offered load | 0.810 of 0.811 | 0.405 of 0.405 | - | `make test` (`top_bench.throughput`; cfdb24b) |
| record AWVALID after the packet's last data B, cycles min / median / max: full load; full load with 2,048-byte buffers at random 4-byte offsets and a memory that takes an AW only while fewer than 8 wait for W; packets ending together on every channel behind bunched bursts (max); light load; light load with 50 % AWREADY back-pressure | 6 / 6 / 6; 6 / 6 / 6; 8; 6 / 6 / 6; 6 / 6 / 9 | 6 / 6 / 6; 6 / 6 / 6; 6; 6 / 6 / 6; 6 / 6 / 6 | 1..64, every record matched | `make test` (`top_bench`, `top_reclat`; cfdb24b) |
| bytes written outside posted buffers and ring slots under random fault injection; records and buffers unlike the model; W beats without an AW (6 seeds, 170 / 129 faults reached the block) | 0; 0; 0 | 0; 0; 0 | 0 | `make test` (`top_contain.containment`; cfdb24b) |
| the same over 50 seeds (1,442 / 1,183 faults reached the block; 1,030 / 983 packets compared) | 0; 0; 0 | 0; 0; 0 | 0 | `make contain` (463499d) |
| writes in flight with Bs withheld (a B counted before an AW of its cycle) | 16 of 16 | 4 of 4 | = slots | `make test` (`top_inflight`; cfdb24b) |
| saturation: W handshakes per AXI cycle with the streams offering 1.33 x the W rate, B latency 16 / 100, MAX_BURST 256 B / largest | 1.000, 1.000 / 1.000, 1.000 | 1.000, 0.999 / 0.753, 0.896 | (physical limit 1.0) | `make bench` (463499d) |
| smallest packet lost nowhere at full rate, 100-cycle B: shortest found / every length from (bound set by the write slots) | 208 / 320 B (160 B) | 208 / 320 B (160 B) | - | `make bench` (463499d) |
| longest B latency with 1,500-byte packets lost nowhere, MAX_BURST 256 B / largest (bound set by the write slots) | 243 / 706 cycles (258 / 796) | 218 / 356 cycles (258 / 433) | 100 | `make bench` (463499d) |
| record AWVALID after the last data B at the throughput load with unaligned buffers and the 8-AW memory, max cycles at MAX_BURST 256 B / 1 KiB / 2 KiB (robot-min 256 / 512 B); nine records falling due behind one 2,048-byte burst, max | 6 / 6 / 6; 118 | 6 / 6; - | 1..64 | `make bench` (463499d) |
| `make test`: passed / failed / known failures; time on 2 workers | 118 / 0 / 0; 14 min 28 s | | all pass | `.ci/run` (9939755) |
| `.ci/run` from a fresh clone, empty HOME, 2 cores (`taskset -c 0,1`): lint, elab, formal, doc, FuseSoC lint, test; the previous commit on the same machine | 17 min 26 s; 15 min 52 s (3e04cb7) | | about 12 min | `.ci/run` (9939755) |
| formal: tasks PASS; time on 2 cores | 15 of 15; 93 s | | all PASS | `make formal` in `.ci/run` (9939755) |
| line / branch / expression / toggle coverage after exclusions; cover points hit | 100 % / 100 % (440 of 440) / 98.5 % / 96.0 %; 37 of 40 | 100 % / 100 % (449 of 449) / 99.2 % / 96.8 %; 38 of 42 | 100 % / 100 % / reported / 95 %; all | `make cover` (463499d, with `top_cover_extra` of cb79d45 merged in) |
| mutants killed (robot-min; 56 drawn lines and 6 chosen faults); the reported macro-branch fault `r01` (`main_macros`) | 55 of 62, 88.7 % (91.7 % without the two proved equivalent); `r01` killed by `top_ram_tiles` | | 95 % | `make mutants` (3272da4 draw; run at 1685669); `fdm_mutants.py run --ids r01` (9939755) |
| synthesized netlist in Icarus from X: control outputs known after reset; short traffic with a DECERR, a soft reset and a re-arm against the model | - | pass (220 s) | pass | `make gl` (463499d) |
| cells / area / fakeregfile_128x64 macros after synthesis | 183,568 / 37,186 um^2 / 38 | 56,635 / 8,935 um^2 / 2 | - | `make synth` (c823e3f) |
| worst setup slack after synthesis, slow corner, ideal clocks, no wires: aclk 500 MHz / s_clk 200 MHz / wb_clk 100 MHz / crossings | +0.676 / +3.005 / +5.904 / +0.748 ns | +0.733 / +3.010 / +6.035 / +0.737 ns | >= 0 | `make synth` (c823e3f) |
| robot-min routed: setup WNS aclk / s_clk (worse channel) / wb_clk / crossings, slow; fast corner | - | +0.524 / +2.196 / +5.522 / +0.631 ns; +1.034 / +2.916 / +6.340 / +1.375 ns | >= 0 | `make pnr` (24db397) |
| robot-min routed: hold WNS aclk / s_clk / wb_clk, slow; fast corner (ports with min delays, drive and load); recovery / removal, worse corner | - | +0.076 / +0.085 / +0.085 ns; +0.012 / +0.018 / +0.038 ns; +1.054 / +0.034 ns (TNS 0 everywhere) | >= 0 | `make pnr` (24db397) |
| robot-min routed: instances / macros / std-cell area / utilisation; unrouted nets / DRC / antenna; power at the typical corner (default activity); run time, router peak memory | - | 69,142 / 2 / 9,526 um^2 / 45.2 %; 0 / 0 / 0; 17.9 mW; 2 h 1 min on 4 threads, 21.3 GB | 0 / 0 / 0 | `make pnr` (24db397) |
| robot-main placed, not routed (placement parasitics, before clock-tree synthesis; RTL and SDC before the W cap, the reset-taken flop and the port hold constraints): setup WNS slow corner aclk / s_clk (worst of 8) / wb_clk / crossings; instances / macros / utilisation | +0.701 / +2.824 / +5.780 / +0.773 ns; 194,242 / 38 / 40.5 % | - | >= 0 | `make -f syn/pnr.mk place-main` (ea9568f) |

`make test` prints the benchmark lines as `BENCH ...`; a target it misses fails the test.

## Known issues

One line each: what, and why it stands.

- `make cover` misses its cover-point target: `c_rec_drop` and `c_release_many` (a reset
  aligned to a packet's last B; no test aligns one) on both configurations,
  `c_fetch_window_full` on robot-min (no robot-min seed fills the fetch window), and
  `c_late_channel` on both, which `top_late_channel` (a stream clock stopped through
  `aresetn`, added after that run) reaches: a coverage build of its draft counted it;
  listed by the report; `c_status_full` and
  `c_all_rec_due` are excluded as unreachable as built (the status FIFO is as deep as the
  four prefetch slots, so a last beat never meets it full; records fall due one per cycle).
- `make mutants` kills 55 of 62 (88.7 %, target 95 %); five survivors are not resolved as
  the requirement allows (at most two waived): m43 is waived (descriptor-read order, which
  the specification leaves open), m02, m09, m44 and m46 are argued equivalent but eqy
  cannot prove them at the top level where they hold (`doc/mutants.rst`).
- The arbiter's bounded wait is proved for 2 and 4 channels, not for robot-main's 8 (the
  solvers did not finish); it is asserted in every simulation. The CDC FIFO proof assumes
  that a flush request waits for the previous acknowledge to fall; `fdm_chctl` starts a
  flush only then (asserted, `a_flush_four_phase`, in simulation), but `fdm_pktfifo`
  itself does not enforce it and no proof covers the two together.
- In the routed robot-min, 585 drivers have no extracted parasitics, 394 of them in the
  `s_clk` clock trees (their escaped bus names in the SPEF do not match the database; the
  flow's own final report has the same warnings; the other 191 were not examined), so
  `s_clk` hold (+18 ps at the fast corner) and setup are timed without those nets' wire
  RC.
- The fakeregfile macro's Liberty view has one corner; every slow- and fast-corner figure
  uses it as it is.
- robot-main is not routed: a routed design of its size needs more memory than these
  machines have (robot-min's router alone peaked at 21.3 GB of 24). It was placed
  (`make -f syn/pnr.mk place-main`) on earlier RTL and the earlier SDC, and not placed
  again with the release RTL and the port hold constraints; its hold figures there
  come before clock-tree synthesis and hold repair (15 macro write-data pins at -2 ps
  at the fast corner), so the target exits non-zero on them; recovery/removal and setup
  meet.
- Records that fall due behind one long data burst can miss the latency target: with
  MAX_BURST 2,048 bytes on robot-main, nine records behind one 128-beat burst, at a memory
  that takes an AW only while fewer than 8 wait for W, reach 118 cycles (`make bench`).
  Records are not held by the W backlog cap, so the memory's AW queue fills behind the
  burst. At the throughput load the maximum is 6 cycles at every MAX_BURST measured
  (256 B to 2 KiB, unaligned buffers).
- `make bench` figures fall more than 10 % short of the write-slot bounds for the B-latency
  tolerance (robot-main 706 of 796 cycles at 2,048-byte bursts; robot-min 218 of 258 and
  356 of 433) and robot-min's saturation at 100-cycle B (0.753 / 0.896): each write holds
  its slot about 20 cycles longer than the B latency (the record's W and the B path),
  which the bound leaves out. The W backlog cap costs robot-min's 512-byte saturation
  point 5 % (0.945 with the cap off, in a scratch run): a long burst's grant waits until
  fewer than 16 beats are owed.
- Not built: keeping a claimed descriptor's address and length outside the four prefetch
  slots, which would let the FIFO absorb longer bursts of short packets (about 6 packets
  of 64 bytes per channel today; the steady-state smallest packet is set by the write
  slots either way).
- A stray B that arrives after a write's AW and WLAST cannot be told from that write's
  own B: it is taken in its place, and the real B then counts as stray.
- The completion unit's packet-info store holds 2 x write-slots packets per channel; the
  bound is asserted (`a_pkt_no_overflow`), not proven.
- WRR weights set the shares while write slots or W are the bottleneck and bursts are
  three beats or longer; with one- or two-beat bursts (MAX_BURST or packets) grants out of
  turn take many freed slots and shares drift toward equal, the more so with one-beat
  bursts and the faster W runs. Other channels get grants out of turn while the owner
  refills its two-cycle sizing pipeline, so a single channel with bursts under three beats
  cannot fill W by itself.
- Record latency under WREADY back-pressure at full load is not tested: the latency
  bound counts W beats, so it stretches with the cycles WREADY is low.
- `fdm_hs_sync`'s concurrent assertions miss a launch in the capture edge itself, which
  its formal proof covers.
- `.ci/run` takes 17 min 26 s on two cores of this machine, over its about-12-minute aim:
  the previous commit takes 15 min 52 s here (9 min 3 s on the machine of its own run), and
  the `FDM_ASAP7_MACROS` lint, elab and `main_macros` build with `top_ram_tiles` add the
  rest.
