# Clarksdale-TTC

Clarksdale-TTC is the digital core of a 256-channel front-end ASIC for a muon
trigger chamber. It runs on one 400.8 MHz clock, ten core cycles per 24.95 ns
bunch crossing, and is written in Verilog-2005 for ASAP7.

This is release 1.2. It contains every unit of the block below, wired at
the top level and tested there against one reference model: fast-command
decoding and timing, edge extraction, deskew and crossing assignment,
coincidence, the level-1 buffer with SECDED and crossing tags, trigger
matching, the derandomizer and packer, the test-pulse generator, the
timing-scan monitor, the drift tracker and the triplicated configuration.
Release 1.1 added the triggerless streaming readout to release 1.0, and
release 1.2 adds continuous drift tracking and a derandomizer slot store
of single-port RAM. Its version register reads
0x0120.

```
 i_samples (256 x 4 bits/cycle)                         s_fcmd_frame (16 bits/crossing)
        |                                                     |
   +----v-----+   +------------+   map    +-----------+  +----v------+    I2C
   | ctc_edge |-->| ctc_deskew |--------->| ctc_coinc |  | ctc_timing|   |
   +----------+   | 256 x 6    |          +-----+-----+  +----+------+ +-v-------+
                  | pending    |                |  m_trig_*   | L1A,   | ctc_cfg |
                  |            |                |             | stream |         |
                  +--+------+--+                v             |        | TMR,    |
             record  |      | pops                            |        | commit  |
            +--------v-+  +-v-----------+                     |        +---------+
            | ctc_l1buf|  | ctc_scanmon |<--------+           |
            | 512 SRAM |  | histograms  |   three-bunch       |
            +----+-----+  +-------------+         |           |
                 |  window reads            +-----+-----+     |
                 +------------------------->| ctc_match |<----+
                                            +-----+-----+
                                                  v
                                          +-------------+   +----------+
                                          | ctc_derand  |-->| ctc_pack |--> m_data (32 bits)
                                          | 16 slots    |   +----------+
                                          +-------------+
   ctc_tpgen --> m_tp_samples (16 board strobes)
   ctc_drift <-- pops; moves --> ctc_cfg at the orbit boundary
```

## Features

- Leading-edge extraction across word boundaries, 6-bit fine time, time over
  threshold, dead time and double-pulse flag per channel.
- Per-channel deskew of 0 to 39 bins plus 0 to 15 crossings and one global
  phase of 0 to 39 bins, with crossing assignment that wraps 3563 to 0.
- 3-of-4 layer trigger primitives (road width 0 to 2 strips, up to 4
  candidates with overflow) at one constant latency.
- 512-crossing level-1 buffer in SRAM with SECDED and a crossing tag in every
  record, so a stale or overwritten entry reads as no data and is counted.
- Trigger matching over 1 to 5 crossings, a 16-event derandomizer that never
  skips an L1ID, and a 32-bit valid/ready readout stream that sends one word
  per cycle while words are queued.
- Triggerless streaming readout (`STREAM_EN`): every crossing is read out in
  frames of 4 crossings that tile the orbit, through the same level-1 ring,
  matcher, slots and packer as events. Frames hold at most `STREAM_SLOTS`
  slots, so L1As keep the others, and a frame that finds no slot it may take
  is lost, counted in `STREAM_LOST_CNT` and flagged in the next frame. Frames
  carry their own header markers and a 24-bit frame number.
- Fast-command frames with an extended Hamming code, stamped in-order release
  queues for the L1A delay and two command skews, and addressed writes.
- Test-pulse generator with per-board coarse and fine delay and calibration
  bursts.
- Drift tracking (`DRIFT_EN`): a gap pulse in the orbit gap every
  `DRIFT_PERIOD` orbits, with the mask, delays and width latched at the
  enable. The tracker takes each pulsed channel's entry nearest
  `DRIFT_TARGET` in four crossings from `DRIFT_XING`, with `PHASE` removed,
  averages 2^`DRIFT_AVG` samples within `DRIFT_CAPTURE`, and moves the
  channel's offset by one bin when the mean reaches `DRIFT_THRESHOLD`. The
  configuration unit applies moves at the orbit boundary to the shadow and all
  three copies, refuses moves past the coarse limits and drops those of a
  channel that software has written. Net moves per channel and counters of
  pulses and moves are readable.
- Fine-time, hits-versus-BCID and three-bunch histograms, double-buffered with
  a swap at the orbit boundary.
- I2C and fast-command configuration into shadow registers committed at the
  orbit boundary, with a parity check of every group at its own load, and
  triplicated and scrubbed active registers.

The specification is `doc/interface.rst`, the review findings are in
`doc/design_review.rst`, the test plan is `doc/test_plan.rst` and the mutant
check is described in `doc/mutants.rst`. Software uses `sw/ctc_regs.h`.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file list `rtl/ctc.f` |
| `dv/` | Reference model, testbenches, bound checkers, proofs, test lists and mutant table |
| `doc/` | Specification, review table, test plan, mutant check |
| `syn/` | Constraints and the layout settings |
| `sw/` | Register header |
| `scripts/` | Test runner, mutant script, report readers |
| `tools/` | Everything that names the team's tools; `tools/README.rst` lists them, their versions and the step each one runs |

## Build and test

The test command, which CI runs, is:

```
make ci
```

It runs `make test`, `make coverage`, `make formal`, `make mutants`,
`make lint` and `make elab` side by side, each on a fixed share of the
machine's cores (half for the tests and three eighths for coverage). The test
and mutant runners start the longest runs first, from the measured seconds in
`dv/run_seconds.tsv`, and the tests of one simulator configuration share one
build. One test runs with
`make test T=name`. `make synth` and `make pnr` run outside CI. The tools
behind each step and their versions are listed in `tools/README.rst`.

`make synth` takes the full 256-channel design through synthesis at the slow
corner. `make pnr` lays out every unit alone and the four-board top level,
from one configuration and one constraint file. The timing, coincidence,
level-1 buffer, matcher, derandomizer, packer, test-pulse and drift units run
at full size. Units above 40,000 cells run at a reduced size: the
configuration unit and the scan monitor at 4 boards, the deskew unit at 2
boards and the edge extractor at 128 channels.

## Measured results

Each figure names the make target that measured it. Target figures are the
requirements' own.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Channels within ±2.5 ns after one calibration pass, 16 boards | 99% | 256 of 256 (100%), no misses | `make test T=cal_align` |
| Trigger-primitive latency from the start of the assigned crossing | one constant, at most 30 cycles | 24 cycles for every primitive | `make test T=trig_latency` |
| Lost or busy events at 1 MHz Poisson L1As, 2-crossing spacing, serializer at one word per two cycles, 16 boards | 0 | 20,001 events, 0 lost, 0 busy | `make test T=zero_loss` |
| Phase scan with the three-bunch counters | within 2 bins | -8 bins injected, -7.4 found | `make test T=phase_scan` |
| BCR placement from the hits-versus-BCID histogram | found | 69 injected, 69 found | `make test T=bcr_place` |
| Streaming with a serializer at one word per cycle, 1 MHz Poisson L1As, 2-crossing spacing, 2% occupancy, 16 boards, every frame and event matching the model | 0 lost frames, 0 busy events | 21,367 crossings, 5,342 frames and 546 events, 0 lost frames, 0 busy events | `make test T=stream_target_full` |
| Streaming as above with a serializer at one word per two cycles | lost frames counted and flagged as the model predicts, 0 busy events | 3,361 frames and 519 events, 1,981 lost frames each counted and flagged as predicted, 0 busy events | `make test T=stream_target_half` |
| Readout words while `m_data_ready` is high and a word is due | one per cycle | no drop in 156,554 cycles | `make test T=stream_target_full` |
| Channels within ±2.5 ns at every check after the first convergence, drift tracking on, boards drifting up to ±6 bins at most one bin per four tracking periods, 16 boards | 99% | 53 checks, 256 of 256 channels (100%) at every check, worst 2 bins, no misses | `make test T=drift_target` |
| Channels outside ±2.5 ns with the same drift and tracking off, 16 boards | more than 1% | 62.5% at the worst check, worst 6 bins | `make test T=drift_target_off` |
| Phase scan with drift tracking on | within 2 bins | -4 bins injected, -3.4 found | `make test T=drift_phase_scan` |
| Tests of the lists | | 200 of 200 pass, none listed as a known issue | `make test` |
| Line coverage of the RTL by the coverage list | 90% | 95.6% (1,650 of 1,726 points), 125 runs | `make coverage` |
| Branch coverage of the RTL by the coverage list | 90% | 92.6% (2,888 of 3,118 points) | `make coverage` |
| Cover-point bins of the test plan | the test plan's cover points | 96 of 96, each hit by a passing test of the whole list | `make test` |
| Proofs of ordering, completeness, slot ownership, frame outcome, queue bounds, bounded progress and drift moves | decided | 10 of 14 proved by k-induction in 363 s, each task inside its time-out (longest `derand:slots`, 106 s), among them `cfg_move:move` and the slot store's `derand:store`; the matcher's two queue bounds and the two port-level stream proofs are open and run as bounded checks of 6 and 12 cycles, listed as known issues | `make formal` |
| Mutants killed | 30 drawn, then the stream logic's and the drift tracker's shares, at most 2 waived | 39 of 40 killed, 1 waived as equivalent (M042), 169 s | `make mutants` |
| Wall time of a clean `.ci/run` on 8 cores | about 30 minutes | 35.0 minutes (2,100 s): tests 1,197 s, coverage 2,100 s, lint 698 s, proofs 363 s, mutants 169 s, elaboration 27 s, side by side | `make ci` |
| Worst setup slack, full design, slow corner, ideal clocks | 0 ps or more at 2,495 ps | +263.1 ps | `make synth` |
| Cells, flops and area of the full design | | 564,639 cells, 112,811 flops, 145,391 µm² | `make synth` |
| Flops in each configuration copy | three equal copies | 3,125, 3,125, 3,125 | `make synth` |

The full design of `make synth` is broken down by unit in the following
table. Slacks are in ps with ideal clocks, before any repair.

| Unit | Cells | Flops | Macros | Area µm² | Worst slack |
|---|---|---|---|---|---|
| u_timing | 8,387 | 2,057 | 0 | 1,185.1 | 308.4 |
| u_cfg | 137,997 | 18,136 | 0 | 17,700.5 | 395.0 |
| u_edge | 68,686 | 9,235 | 0 | 8,321.3 | 663.0 |
| u_deskew | 172,635 | 42,671 | 0 | 26,461.4 | 653.7 |
| u_coinc | 18,359 | 3,791 | 0 | 2,669.7 | 1059.1 |
| u_l1buf | 15,708 | 3,955 | 8 | 24,392.5 | 565.9 |
| u_match | 14,048 | 3,905 | 0 | 2,081.5 | 563.7 |
| u_derand | 11,394 | 2,934 | 8 | 18,678.2 | 395.7 |
| u_pack | 1,921 | 262 | 0 | 253.0 | 337.4 |
| u_tpgen | 6,122 | 980 | 0 | 783.0 | 635.0 |
| u_scanmon | 61,882 | 11,280 | 10 | 35,581.8 | 263.1 |
| u_drift | 47,442 | 13,605 | 0 | 7,274.1 | 496.2 |

The layout results of `make pnr` at the slow (WC) and fast (BC) corners are
given in the following table. Slacks are in ps after routing. In release 1.2
the edge extractor, deskew unit, scan monitor and derandomizer were laid
out, and before them the timing unit, test-pulse generator, configuration
unit and drift tracker. The rows of the coincidence unit and level-1 buffer
are those of release 1.0, and those of the matcher and packer of release
1.1. The four-board top did not close (see the known issues), so its timing
and equivalence were not run.

| Block | Routed cells | DRC | WC setup | WC hold | BC setup | BC hold | Equivalence |
|---|---|---|---|---|---|---|---|
| ctc_top, 4 boards | 199,757 synthesized | 494 | not run | not run | not run | not run | not run |
| ctc_timing | 10,241 | 0 | 887.8 | 62.6 | 1200.2 | 7.1 | proved |
| ctc_cfg, 4 boards | 40,153 | 0 | 819.1 | 61.0 | 1399.1 | 6.8 | proved |
| ctc_edge, 128 channels | 34,154 | 0 | 970.6 | 55.3 | 1486.3 | 5.9 | proved |
| ctc_deskew, 2 boards | 35,042 | 0 | 1126.9 | 53.9 | 1573.5 | 6.1 | proved |
| ctc_coinc | 21,458 | 0 | 1637.7 | 59.5 | 1791.6 | 6.7 | proved |
| ctc_l1buf | 23,193 | 0 | 872.5 | 31.6 | 1246.3 | 5.4 | proved |
| ctc_match | 20,148 | 0 | 1238.5 | 59.6 | 1353.6 | 5.1 | proved |
| ctc_derand | 18,220 | 0 | 802.5 | 55.0 | 1245.0 | 6.2 | proved |
| ctc_pack | 3,015 | 0 | 1070.9 | 62.1 | 1268.2 | 7.3 | proved |
| ctc_tpgen | 5,111 | 0 | 992.3 | 60.8 | 1227.6 | 7.8 | proved |
| ctc_scanmon, 4 boards | 39,165 | 0 | 1032.4 | 34.6 | 1542.2 | 6.9 | proved |
| ctc_drift | 65,656 | 0 | 1242.5 | 44.4 | 1630.2 | 5.8 | proved |

The gate-level runs of `make pnr` (also `make gls`) on the synthesized
four-board netlist are given in the following table. They were run on
release 1.2 before the derandomizer's single-port slot store and the frame
counter change, and not again after them.

| Run | Result | Make target |
|---|---|---|
| Reset from X: every reset flip-flop known after reset, control outputs known for 600 cycles | pass, 13,590 flip-flops | `make gls` |
| Top-level smoke test against the reference model | pass, 125,276 cycles | `make gls` |
| Single-bit upsets in each configuration copy, repaired by the scrub with no effect at the outputs | not finished: bits drawn from all 893 bits of a copy, every flip seen to land and be repaired, the run stopped before its final register reads | `make gls` |

## Known issues

No test of the lists fails. The following misses, limits and weaknesses are
known.

- The drift tracker's void window covers an entry made open by an irregular
  strobe and one dead time after it (specification, section 16.2). A chain
  of noise hits each within the dead time of the last could carry an open
  entry further, into a measured crossing, and a move could then differ
  from the reference model. No test builds such a chain.
- `GAP_BCID` takes 3444 to 3563, but a pulse at a BCID above 3538 is always
  skipped, because its hits could reach the next orbit (section 16.1).
- The latched gap settings are voted and rewritten every cycle. The
  test-pulse unit test flips their copies, but no top-level test does.
- The alignment figures of drift_target and drift_target_off are computed
  from the reference model's offsets. The block's offsets are compared with
  them through the L1A that reads every pulse's measured crossings (32 hits
  and the map) and through I2C reads that cover each channel about twice a
  run, not at every check.
- The reference model takes every accepted commit as loaded. A commit group
  that fails its load check (`LOAD_ERR`) is not followed by the model for
  the base of a move or for an enabling commit. The configuration unit
  test covers those cases against its own reference.
- The proof `cfg_move:move` shows that an active offset never changes
  except at a commit load or by one bin at a move, for one channel the
  solver picks, with upsets excluded. It does not show that a move that is
  neither dropped nor refused is always applied, which the top-level tests
  check against the model.
- Mutant M042 (the reset value of the tracker's per-pulse reject count)
  survives and is waived as equivalent by reasoning, not by a proof: every
  pulse starts with a gap pulse that clears the register before it is read.
- The copy width of the gate-level upset run is read from the netlist and
  checked against the register map. Its run on release 1.2 did not finish:
  the netlist runs at about 34 cycles a second on a loaded machine, so the
  run takes two to three hours. Its closing reads cover the voted globals and
  test-pulse delays, not the 64 channel registers, whose reads would take
  some 120,000 more cycles. Every flip is still checked at the flip-flop.
- stream_reset no longer checks `READOUT_STATUS` in its read under L1A
  traffic, where the free-slot count races the read. Its read after the
  queues drain is checked.

- The four-board top does not close in `make pnr`. With the two-port slot
  store of release 1.1 the router left 494 violations at 40% core
  utilization (M4 and V4 spacing), every one at the pin edges of the
  register-file macros of the derandomizer's slot store and descriptor queue,
  and 562 with 5 um cell-row halos beside the macros. Its signoff timing and
  equivalence were not run. The slot store is now single-port RAM, and the
  derandomizer alone closes with it, but the top was not laid out again. The
  descriptor queue's register file, where 314 of the 494 violations sat,
  remains. The gate-level runs use the top's synthesized netlist.
- The single-port slot store holds every row in both of its banks, so the
  derandomizer's area grew from 4,727 to 18,678 µm² (`make synth`), about
  10% of the block.
- The full-size design is synthesized and timed by `make synth` with ideal
  clocks and fan-out wire loads, but not laid out.
- Equivalence is proved only for the routed blocks of `make pnr`, not for the
  full-size netlist. The check takes an x in the RTL as any value and lets the
  RTL start in any state.
- The fast corner ignores the fast library's extra XOR and XNOR timing arcs,
  which the timer reports as STA-1122.
- `make elab` reports three SV-217 warnings on the macro simulation models of
  `dv/models`, which compare their controls with x on purpose and are not
  synthesized. The elaboration check has no waiver, so they stay listed here.
- `make coverage` runs the tests of `dv/coverage.list`, every unit, wrapper
  and proof-harness test but the long configuration and matcher wrap tests,
  and five 4-board top-level tests. The other top-level tests are not run in
  the coverage build (Top-Level Test Plan, section 3.1), so their points are
  not counted and the coverage list alone hits 62 of the 96 cover-point
  bins. Every bin is judged over the whole test list by `make test`.
- The coverage figures are the coverage tool's totals of points, which count
  a module once for each parameter setting and each testbench that holds it.
  A point that only another testbench reaches is therefore a miss, most of
  them in the scan monitor and configuration registers of the top level.
- A waived arm of the RTL is not built in the coverage build, so a test that
  starts to reach it is not seen.
- The clean `.ci/run` quoted above took 35 minutes on 8 cores, against the
  half hour aimed at. Coverage bounds it, most of it in the builds of 58
  testbench settings (the top-level one alone 24 minutes). The parts run on
  fixed shares of the cores, because on one shared job server the coverage
  builds' make took nearly every slot from the test runner.
- `STREAM_SLOTS` takes 0 to 16. The zero-busy figure of the half-rate
  link holds at the default of 8, and above 8 L1As can become busy while
  frames back up, as the specification states.
- A write that completes in the parity-check cycle of a refused commit lands
  one cycle later than at other times (specification, section 13.4). The
  reference model applies it at once. No test reads the register in that
  one cycle.
- The word-rate check of the streaming tests starts a frame's or event's
  due time from a bound derived from the matcher's queue, about 20 cycles
  after the block sends the first word, so a late first word inside that
  margin is not seen. Gaps inside and between events and frames are
  checked exactly.
- The frame counter's wrap at 2^24 is not simulated.
- A commit whose shadow takes an upset inside its load window is no longer
  taken whole. The group checked on the upset register keeps its old values
  while the others load, and `LOAD_ERR` and `LOAD_ERR_CNT` say so.
- The matcher's bounds with stream requests (three requests queued, one
  cycle of record wait) are asserted in every simulation but not proved.
  k-induction of `match:queue` and `match:wait` fails at depths 4 and 8
  with reachability invariants from the timing model, so both tasks run as
  bounded checks of 6 cycles and are listed as known issues in
  `dv/formal/match.sby`.
- The slot proof `derand:slots` needs about 140 s of processor time, so its
  time-out was raised to 480 s. The other proofs finish inside 170 s. The
  release-queue proof runs one queue, the one with the payload (Top-Level
  Test Plan, section 7).
- The top-level checkers of the deskew, matcher, derandomizer and scan
  monitor assume ten cycles per crossing and are off in strobe_error,
  strobe_l1a, stream_strobe and stream_strobe_cut.
- Wrong-phase strobes closer than two full crossings in ten can let a window
  record be read before it is written. It then reads as no data and is not
  counted in `L1_STALE_CNT`.
- During the switch window the configuration unit holds one write per
  source. A second one cannot arrive there from either source at the
  specified rates, which is asserted.
- More than 15 ECRs within one readout stall set `RUN_LOST`, and the L1IDs of
  that stall's busy events are then wrong.
- The fine-time histogram holds two waiting increments per channel. A third
  hit on one channel before the first is counted is lost and counted in
  `HIST_LOST_CNT`. scan_corners checks that every increment is counted or
  counted as lost, but not which ones are lost, which the specification
  leaves open.
- The reference model follows the descriptor entries under two views of the
  packer's progress, with at most one descriptor read ahead. Where the views
  disagree on a demotion or on `RUN_LOST` the outcome is reported as open,
  so l1a_dense still pauses its L1As before 100 events are queued. The
  specification does not say whether the last-two-entries rule is judged at
  the slot decision (as the model does) or when the descriptor enters, nor
  how many descriptors the packer may read ahead.
- With the random stimulus of reset_traffic_seed2 shifted (by model objects
  that drew from the test's random state), the matcher's checker failed
  `a_response_on_time` (a level-1 buffer answer not 3 cycles after its read)
  near cycle 10,690 under reset. The stimulus of the listed test passes. The
  cause was not found.
- The gate-level reset check cannot see register bits that synthesis turned
  into constants.
- The proofs hold under the assumptions stated in the test plan, at four
  boards, with record contents left free, and without `RUN_LOST`.
- The frame-ordering property (every stream request yields one frame or one
  counted loss, in order with the L1A events) is proved in parts, by
  `derand:stream`, `derand:outcome` and `pack:events`, and its composition
  rests on the matcher's queue bound, which is not proved. The port-level
  tasks `stream:order` and `stream:outcome`, which run the three units
  together, run as bounded checks of 12 cycles and are listed as known
  issues in `dv/formal/stream.sby`. The port-level property runs in the
  simulator in the `fv_stream` tests.
