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
  descriptor is posted.
- Burst engine: weighted round-robin, bursts split at 4 KiB and at MAX_BURST, WSTRB on
  unaligned starts and ends, AW only when the whole burst is in the FIFO, up to 16 writes
  in flight (4 on robot-min) counted at grant; a packet's last write slot passes to its
  completion record, so a record never waits for a slot.
- Descriptor rings of 16-byte descriptors, four prefetched per channel, rejected entries
  halting the channel in ring order.
- Completion records written in place after every data write returned OKAY; SLVERR or
  DECERR halts only that channel, with its cause and ring index.
- Wishbone B4 pipelined slave: enables, soft reset that drains in-flight writes, error
  causes, counters, interrupt coalescing by count and by time.
- Resets per domain; another domain sees each as a synchronized level that no pulse
  escapes, and writes that a reset would undo get ERR while it is pending.

| configuration | channels | data | address | FIFO / channel | writes in flight |
|---|---|---|---|---|---|
| robot-main (`fdm_top`) | 8 | 128 bit | 40 bit | 4 KiB | 16 |
| robot-min (`fdm_top_min`) | 2 | 64 bit | 32 bit | 1 KiB | 4 |

Specification: `doc/spec.rst`; unit interfaces: `doc/interfaces.rst`; design review:
`doc/design_review.rst`; register header for software: `include/fdm_regs.h`.

## Running

Test command (what CI runs, through `.ci/run`, which first installs the prerequisites and
a pinned Python venv in `.venv`):

```
make lint test elab
```

- `make lint`: Verilator `-Wall` and slang on both configurations; project-wide waivers
  are in `rtl/fdm_lint.vlt`, local ones at their line, each with its reason.
- `make test`: pytest over `dv/tests`: the model's own tests, the header/package check
  and the cocotb simulations (Verilator, assertions on, random initial state, fixed seeds)
  of both configurations, on two pytest-xdist workers (`TEST_JOBS=0` for one process).
  `FDM_CFGS=min` selects one configuration. Modules marked `FDM_KNOWN_ISSUE` are known
  failures, listed below; they report XFAIL and do not fail the target.
- `make elab`: Yosys `read_slang` on both configurations; fails on any latch,
  combinational loop, undriven or multiply driven net.
- `make cover`: the unit and top-level suites again on Verilator coverage builds, one
  configuration after the other, merged per configuration and reported per module by
  `dv/cov_report.py` against the exclusion list `dv/cov_exclude.txt` (outside CI; the
  targets and rules are in the specification's Coverage section). `COV_CFGS=min`
  selects one configuration.
- `make synth`: synthesis of robot-main for ASAP7 and OpenSTA (outside CI).

Verilator, slang, Yosys and Verible come with the machine image; `.ci/run` checks for them.

## Measured results

Figures from fixed-seed runs; each row names the make target that measured it.

| figure | robot-main | robot-min | target | measured by |
|---|---|---|---|---|
| packets dropped, all channels streaming 1,500-byte packets at a beat per stream cycle, 100-cycle B latency, 50 packets per channel | 0 of 400 | 0 of 100 | 0 | `make test` (`top_bench.throughput`) |
| W-channel utilisation in that run | 0.810 | 0.405 | (offered 0.82 / 0.41) | `make test` (`top_bench.throughput`) |
| idle W cycles between bursts in that run, mean / max | 3.07 / 46 | 38.3 / 104 | - | `make test` (`top_bench.throughput`) |
| record AW after the packet's last data B, max cycles: full load / light load / light load with 50 % AWREADY back-pressure | 6 / 6 / 10 | 6 / 6 / 7 | <= 64 | `make test` (`top_bench.throughput`, `latency`, `latency_awready_backpressure`) |
| bytes written outside posted buffers and ring slots under random fault injection (6 seeds; 163 / 128 faults reached the block) | 0 | 0 | 0 | `make test` (`top_contain.containment`) |
| writes in flight, maximum seen with 300-cycle B latency | - | 4 of 4 | <= 4 | `make test` (`top_inflight.long_b_latency`) |
| `.ci/run` from a fresh clone, empty HOME, 2 cores (`taskset -c 0,1`): `make test` 133 passed, 1 skipped (a robot-min-only module), 2 known failures (XFAIL); whole run (before `top_addr`, `top_corners`, `top_wb_pipe`, `top_wrap` and the new `top_irq` cases; not rerun since) | 7 min 48 s | | aim 10 min | `.ci/run` |
| coverage of `rtl/`: lines / branches / toggle bits / expressions (points counted; excluded) | 100 % of 274 / 100 % of 401 / 95.1 % of 24,438 / 96.4 % of 1,531 (excluded 4 / 5 / 1,176 / 0) | 100 % of 280 / 100 % of 410 / 95.0 % of 17,184 / 97.0 % of 1,113 (excluded 4 / 4 / 1,163 / 0) | 100 / 100 / 95 / - % | `make cover` |
| cover points hit (of those that can be reached; unreachable ones excluded) | 30 of 32 (2 excluded) | 31 of 34 (2 excluded) | all | `make cover` |
| cells / area / fakeregfile_128x64 macros | 178,192 / 36,565 um^2 / 38 | not run | - | `make synth` |
| worst setup slack, slow corner, before placement (ideal clocks, no wire load): aclk 500 MHz / s_clk 200 MHz / wb_clk 100 MHz / crossings | +0.757 / +3.019 / +6.087 / +0.773 ns | not run | >= 0 | `make synth` |

The benchmark lines are printed as `BENCH ...` and the synthesis summary as `SYNTH ...`;
a benchmark that misses its target fails.

## Known issues

One line each: what, and why it stands.

- `top_resets_runt.short_block_reset_pulse` fails (XFAIL): an `aresetn` pulse of 0.5 ns,
  below the input rule of four `wb_clk` cycles, can reset the core without the stream
  side's block reset overlapping it, and a FIFO pointer assertion fires; within the rule
  (`top_resets.block_reset_min_width_at_8_phases`) it passes.
- After `aresetn` the core trusts control snapshots from the third transfer on; that
  they were captured after the control domain's clears rests on the `aresetn` input
  rule's timing, not on a handshake, and a second reset within about 100 ns with a
  software enable in between is not covered by any test.

- Timing is met before placement only: `make synth` times the synthesized netlist with
  ideal clocks and no wire load (aclk +0.757 ns at 21 logic levels); placement,
  routing, hold, the fast corner and recovery/removal were not run, robot-min was not
  synthesized, and the fakeregfile macro library has one (typical) corner only.
- Formal proofs, mutants and a gate-level run of the synthesized netlist have no make
  target yet.
- `make cover` misses its cover-point target: `c_slots_all_used` is reachable only once
  the write slots' record reserve is removed (an RTL change not yet made);
  `c_release_many` needs a record read landing for a draining channel in the cycle before
  a channel's first DRAINING cycle with a record due, a one-cycle alignment no test
  produces; on robot-min `c_rec_drop` is not hit (with `rec_ready` tied high only its
  read-landing term can fire; it is hit on robot-main).
- Cover points that cannot be reached as built, excluded with the reason: `c_status_full`
  (the status FIFO is as deep as the prefetch slots, so a last beat never finds it full;
  the `st_full` term of `pk_ready` is then redundant: a mutant removing it survived) and
  `c_all_rec_due` (`rec_ready` is tied high in `fdm_burst`, so records never queue; the
  record queue's hold arms in `fdm_cpl` are constant too).
- Toggle coverage is at its target with little margin (95.1 % / 95.0 %); packet
  byte-count bits above 15 are excluded as not simulated (they need packets of 64 KiB and
  more), and coverage runs start from zero initial state.
- `top_corners.soft_reset_request_meets_stream_reset` reaches the DRAINING arm that takes
  a soft-reset request, but a mutant that drops the request there survives: the core
  then drains a second time, which no register shows.
- The completion unit's packet-info store holds 2 x write-slots packets per channel; the
  bound is asserted (`a_pkt_no_overflow`), not proven.
- WRR weights are exact only while write slots or W are the bottleneck: other channels
  get grants out of turn while the owner refills its two-cycle sizing pipeline, so a
  single channel with bursts under three beats cannot fill W by itself.
- The register tests drive cocotbext-wishbone's `WishboneMaster` (the served package
  nearest to a pipelined master), which waits for each ACK before the next STB;
  back-to-back requests come from the testbench's own pipelined master
  (`dv/fdm_wb_pipe.py`, `top_wb_pipe`).
- Counter, time-stamp and HEAD wrap are tested from values the testbench deposits just
  below the wrap (`top_wrap`), not reached by traffic.
- PROTO, KEEP and NO_TLAST also count packets that were dropped (no descriptor or not
  running); the specification does not say either way, and model and RTL agree on this
  reading.
