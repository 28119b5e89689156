# Clarksdale-TTC

Clarksdale-TTC is the digital core of a 256-channel front-end ASIC for a muon
trigger chamber. It runs on one 400.8 MHz clock, ten core cycles per 24.95 ns
bunch crossing, and is written in Verilog-2005 for ASAP7.

This is release 1.1. It contains every unit of the block below, wired at
the top level and tested there against one reference model: fast-command
decoding and timing, edge extraction, deskew and crossing assignment,
coincidence, the level-1 buffer with SECDED and crossing tags, trigger
matching, the derandomizer and packer, the test-pulse generator, the
timing-scan monitor and the triplicated configuration. Release 1.1 adds the
triggerless streaming readout to release 1.0. Its version register reads
0x0110.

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

It runs `make lint`, `make test`, `make elab`, `make mutants`,
`make formal` and `make coverage`. One test runs with `make test T=name`.
`make synth` and `make pnr` run outside CI. The tools behind each step and
their versions are listed in `tools/README.rst`.

`make synth` takes the full 256-channel design through synthesis at the slow
corner. `make pnr` lays out the four-board top level and the units below
40,000 cells at full size, each alone, from one configuration and one
constraint file. The units above 40,000 cells (configuration, edge, deskew
and scan monitor) are laid out only inside the four-board top level.

## Measured results

Each figure names the make target that measured it. Target figures are the
requirements' own.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Channels within ±2.5 ns after one calibration pass, 16 boards | 99% | 256 of 256 (100%), no misses | `make test T=cal_align` |
| Trigger-primitive latency from the start of the assigned crossing | one constant, at most 30 cycles | 24 cycles for every primitive | `make test T=trig_latency` |
| Lost or busy events at 1 MHz Poisson L1As, 2-crossing spacing, serializer at one word per two cycles, 16 boards | 0 | 20,000 events, 0 lost, 0 busy | `make test T=zero_loss` |
| Phase scan with the three-bunch counters | within 2 bins | 2 bins injected, 2.5 found | `make test T=phase_scan` |
| BCR placement from the hits-versus-BCID histogram | found | 2930 injected, 2930 found | `make test T=bcr_place` |
| Streaming with a serializer at one word per cycle, 1 MHz Poisson L1As, 2-crossing spacing, 2% occupancy, 16 boards, every frame and event matching the model | 0 lost frames, 0 busy events | 21,367 crossings, 5,342 frames and 541 events, 0 lost frames, 0 busy events | `make test T=stream_target_full` |
| Streaming as above with a serializer at one word per two cycles | lost frames counted and flagged as the model predicts, 0 busy events | 3,379 frames and 523 events, 1,963 lost frames each counted and flagged as predicted, 0 busy events | `make test T=stream_target_half` |
| Readout words while `m_data_ready` is high and a word is due | one per cycle | no drop in 156,917 cycles | `make test T=stream_target_full` |
| Tests of the lists | | 174 of 174 pass, none listed as a known issue | `make test` |
| Line coverage of the RTL by the test list | 90% | 97.1% (1,739 of 1,791 points) | `make coverage` |
| Branch coverage of the RTL by the test list | 90% | 94.3% (3,197 of 3,390 points) | `make coverage` |
| Cover-point bins of the test plan | reported | 96 of 96 | `make coverage` |
| Proofs of ordering, completeness, slot ownership, frame outcome, queue bounds and bounded progress | decided | 8 of 12 proved by k-induction; the matcher's two queue bounds and the two port-level stream proofs are open, listed as known issues | `make formal` |
| Mutants killed | 30 drawn, then the stream logic's share, at most 2 waived | 34 of 34 (two rows left with their lines) | `make mutants` |
| Worst setup slack, full design, slow corner, ideal clocks | 0 ps or more at 2,495 ps | +81.6 ps | `make synth` |
| Cells, flops and area of the full design | | 469,737 cells, 93,348 flops, 118,008 µm² | `make synth` |
| Flops in each configuration copy | three equal copies | 3,082, 3,082, 3,082 | `make synth` |

The full design of `make synth` is broken down by unit in the following
table. Slacks are in ps with ideal clocks, before any repair.

| Unit | Cells | Flops | Macros | Area µm² | Worst slack |
|---|---|---|---|---|---|
| u_timing | 8,519 | 2,056 | 0 | 1,182.0 | 81.6 |
| u_cfg | 88,611 | 13,636 | 0 | 11,555.1 | 278.1 |
| u_edge | 68,481 | 9,235 | 0 | 8,318.7 | 796.6 |
| u_deskew | 178,791 | 42,671 | 0 | 26,722.4 | 509.8 |
| u_coinc | 18,572 | 3,791 | 0 | 2,685.7 | 1044.2 |
| u_l1buf | 15,670 | 3,955 | 8 | 24,390.3 | 556.4 |
| u_match | 14,030 | 3,905 | 0 | 2,079.4 | 639.9 |
| u_derand | 8,109 | 2,138 | 13 | 4,727.1 | 494.1 |
| u_pack | 1,923 | 262 | 0 | 252.0 | 273.4 |
| u_tpgen | 3,096 | 419 | 0 | 375.9 | 607.3 |
| u_scanmon | 63,876 | 11,280 | 10 | 35,708.7 | 84.1 |

The layout results of `make pnr` at the slow (WC) and fast (BC) corners are
given in the following table. Slacks are in ps after routing. In release 1.1
the units that changed (timing, matcher, derandomizer and packer) were laid
out again, and the other rows are those of release 1.0. The four-board top
and the derandomizer did not close (see the known issues), so their timing
and equivalence were not run, and the top was not laid out again.

| Block | Routed cells | DRC | WC setup | WC hold | BC setup | BC hold | Equivalence |
|---|---|---|---|---|---|---|---|
| ctc_top, 4 boards | 164,882 synthesized | 124 | not run | not run | not run | not run | not run |
| ctc_timing | 10,246 | 0 | 684.2 | 60.6 | 1172.1 | 6.5 | proved |
| ctc_coinc | 21,458 | 0 | 1637.7 | 59.5 | 1791.6 | 6.7 | proved |
| ctc_l1buf | 23,193 | 0 | 872.5 | 31.6 | 1246.3 | 5.4 | proved |
| ctc_match | 20,148 | 0 | 1238.5 | 59.6 | 1353.6 | 5.1 | proved |
| ctc_derand | 8,015 synthesized | 1,251 | not run | not run | not run | not run | not run |
| ctc_pack | 3,015 | 0 | 1070.9 | 62.1 | 1268.2 | 7.3 | proved |
| ctc_tpgen | 3,305 | 0 | 1192.0 | 61.9 | 1597.8 | 7.4 | proved |

The gate-level runs of `make pnr` (also `make gls`) on the synthesized
four-board netlist are given in the following table. They were run again on
release 1.1 with `make gls`.

| Run | Result | Make target |
|---|---|---|
| Reset from X: every reset flip-flop known after reset, control outputs known for 600 cycles | pass, 10,364 flip-flops | `make gls` |
| Top-level smoke test against the reference model | pass | `make gls` |
| Single-bit upsets in each configuration copy, repaired by the scrub with no effect at the outputs | pass, 9 flips | `make gls` |

## Known issues

No test of the lists fails. The following misses, limits and weaknesses are
known.

- The derandomizer does not close in `make pnr`. Its two-port slot store is
  eleven register-file macros, and the router leaves violations at their pin
  edges: 1,523 at 30% utilization with 5 um halos, 1,251 at 20% with 8 um
  halos (the setting kept) and 2,189 with a hand placement that gave each
  pin edge a 20 um channel. Its signoff timing and equivalence were not run.
  It closed in release 1.0 with a single-port store, which could not keep
  the readout at one word per cycle.
- The four-board top does not close in `make pnr`. The router leaves 124
  violations (metal and cut spacing on M4 and V3 in one spot) at 40% core
  utilization and 441 at 36%, so the final report stops for want of
  parasitics, and its signoff timing and equivalence were not run. The
  previous layout of the top closed at 40% with 196,008 routed cells. Every
  unit laid out alone closes with no violation, positive slack and proved
  equivalence, and the gate-level runs pass on the top's synthesized netlist.
- The units above 40,000 cells (configuration, edge, deskew and scan
  monitor) are laid out only inside the four-board top level. The full-size
  design is synthesized and timed by `make synth` with ideal clocks and
  fan-out wire loads, but not laid out.
- Equivalence is proved only for the routed blocks of `make pnr`, not for the
  full-size netlist. The check takes an x in the RTL as any value and lets the
  RTL start in any state.
- The fast corner ignores the fast library's extra XOR and XNOR timing arcs,
  which the timer reports as STA-1122.
- `make elab` reports three SV-217 warnings on the macro simulation models of
  `dv/models`, which compare their controls with x on purpose and are not
  synthesized. The elaboration check has no waiver, so they stay listed here.
- `make coverage` leaves out the four longest tests (zero_loss, hist_swap,
  bcr_place and phase_scan), the random-start runs and the model self-check,
  each with its reason in the Top-Level Test Plan, section 3.1. Their cover
  points are not counted.
- The coverage figures are the coverage tool's totals of points, which count
  a module once for each parameter setting and each testbench that holds it.
  A point that only another testbench reaches is therefore a miss, most of
  them in the scan monitor and configuration registers of the top level.
- The coverage waivers of unreachable RTL name line numbers. After the RTL
  above them changes, `make coverage` stops until
  `python3 scripts/coverage.py waivers --refresh` moves them. A waived arm is
  not built, so a test that starts to reach it is not seen.
- CI took about 95 minutes on this 8-core machine while other runs shared
  it, about an hour of it in `make coverage`.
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
  The k-induction of `match:queue` and `match:wait` fails on unreachable
  backlog states and PDR did not finish in 600 s, so both tasks are listed
  as known issues in `dv/formal/match.sby`. The L1A-only proofs of release
  1.0 (one L1A queued, one cycle of wait) were replaced by these tasks. The
  slot store now has two ports, so slot reads are never held.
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
- The reference model does not follow the descriptor entries, so it would
  give a slot to an L1A that the last-two-entries rule turns busy.
  l1a_dense and ready_held pause their L1As before 100 events are queued.
- The gate-level reset check cannot see register bits that synthesis turned
  into constants.
- The proofs hold under the assumptions stated in the test plan, at four
  boards, with record contents left free, and without `RUN_LOST`.
- The frame-ordering property (every stream request yields one frame or one
  counted loss, in order with the L1A events) is proved in parts, by
  `derand:stream`, `derand:outcome` and `pack:events`, and its composition
  rests on the matcher's queue bound, which is not proved. The port-level
  tasks `stream:order` and `stream:outcome`, which run the three units
  together, do not close at depth 24 and are listed as known issues in
  `dv/formal/stream.sby`. The port-level property runs in the simulator in
  the `fv_stream` tests.
