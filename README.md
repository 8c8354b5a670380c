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
- Closed-loop block reset: any `aresetn` pulse holds the core until every stream domain
  and the control domain have been seen in reset, so no width rule; a stopped stream
  clock costs only its own channel. The other resets reach other domains as synchronized
  levels that no pulse escapes, and writes that a reset would undo get ERR while it is
  pending.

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
- `make formal`: SymbiYosys proofs of the skid, the flop and CDC FIFOs, the handshake
  synchronizer, the WRR arbiter, the interrupt coalescer and the ingress monitor
  (`dv/formal`, specification section Formal proofs); fails on any task not PASS. Not
  in `.ci/run` yet.
- `make synth`: synthesis of robot-main for ASAP7 and OpenSTA (outside CI).
- `make mutants`: the one-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy of
  the repository in `/tmp`, against its unit's tests on robot-min (outside CI, about
  40 minutes); prints the kill ratio (`doc/mutants.rst`).

Verilator, slang, Yosys and Verible come with the machine image; `.ci/run` checks for them.
SymbiYosys, yices, bitwuzla and yosys-abc come with it too; a missing one fails
`make formal`.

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
| `.ci/run` from a fresh clone, empty HOME, 2 cores (`taskset -c 0,1`): `make test` 133 passed, 1 skipped (a robot-min-only module), 2 known failures (XFAIL); whole run | 7 min 48 s | | aim 10 min | `.ci/run` |
| `make formal` on 2 cores (`taskset -c 0,1`): 15 of 15 tasks PASS | 62 s | | aim 2 min | `make formal` |
| cells / area / fakeregfile_128x64 macros | 178,192 / 36,565 um^2 / 38 | not run | - | `make synth` |
| worst setup slack, slow corner, before placement (ideal clocks, no wire load): aclk 500 MHz / s_clk 200 MHz / wb_clk 100 MHz / crossings | +0.757 / +3.019 / +6.087 / +0.773 ns | not run | >= 0 | `make synth` |

The benchmark lines are printed as `BENCH ...` and the synthesis summary as `SYNTH ...`;
a benchmark that misses its target fails.

## Known issues

One line each: what, and why it stands.

- Not exercised by any test in the suite: a stream clock stopped (or slower than
  about 0.4 MHz) during `aresetn`, which leaves that channel in reset until the clock
  runs; stream clocks slower than 77 MHz; two `aresetn` pulses about 100 ns apart with
  an enable written between them.
- Timing is met before placement only: `make synth` times the synthesized netlist with
  ideal clocks and no wire load (aclk +0.757 ns at 21 logic levels); placement,
  routing, hold, the fast corner and recovery/removal were not run, robot-min was not
  synthesized, and the fakeregfile macro library has one (typical) corner only.
- The arbiter's bounded wait is proved for 2 and 4 channels, not for robot-main's 8
  (the solver did not finish in 400 s); the bound is asserted in simulation.
- Mutants: 54 of 62 killed (87.1 %) against the 95 % target; of the eight survivors one
  is proved equivalent by eqy, five are argued or waived (the limit is two), and m54's
  new test is a known failure (`doc/mutants.rst`).
- `top_errors.data_error_index_after_soft_reset` fails (XFAIL): after a soft reset and
  new descriptors, the ring slots behind a data DECERR hold records where the model
  keeps the descriptors; not yet traced to the test or the RTL.
- Coverage and a gate-level run of the synthesized netlist have
  no make target yet; the test plan's cover points are written as `cover property` in the
  RTL, but which of them the suite hits is not measured (a scratch coverage run of two
  modules hit 12 of 30).
- The completion unit's packet-info store holds 2 x write-slots packets per channel; the
  bound is asserted (`a_pkt_no_overflow`), not proven.
- WRR weights are exact only while write slots or W are the bottleneck: other channels
  get grants out of turn while the owner refills its two-cycle sizing pipeline, so a
  single channel with bursts under three beats cannot fill W by itself.
- The Wishbone slave is pipelined, but the testbench's cocotbext-wishbone
  `WishboneMaster` (the served package nearest to a pipelined master) waits for each ACK
  before the next STB, so back-to-back requests are not exercised.
- Not exercised by any test: IRQ_COUNT or IRQ_TIME changed mid-count; counter wrap.
- PROTO, KEEP and NO_TLAST also count packets that were dropped (no descriptor or not
  running); the specification does not say either way, and model and RTL agree on this
  reading.
