# Clarksdale-TTC

Clarksdale-TTC is the digital core of a 256-channel front-end ASIC for a muon
trigger chamber. It runs on one 400.8 MHz clock, ten core cycles per 24.95 ns
bunch crossing, and is written in Verilog-2005 for ASAP7. Release 1.5 adds
regional readout requests from a second trigger level to the noise monitors
of release 1.4, the command-input failover of release 1.3, the drift
tracking of release 1.2 and the triggerless streaming readout of release
1.1, and its version register reads 0x0150.

The block is specified in the
[Clarksdale-TTC Interface Specification](doc/interface.rst) and verified as
the [Clarksdale-TTC Top-Level Test Plan](doc/test_plan.rst) describes. The
[Clarksdale-TTC Design Review Findings](doc/design_review.rst) and the
[Clarksdale-TTC Mutant Check](doc/mutants.rst) have documents of their own,
and software takes the register map from `sw/ctc_regs.h`.

```
 i_samples (256 x 4 bits/cycle)              s_fcmd_frame, s_fcmd_b_frame (16 bits/crossing each)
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
   ctc_noise <-- i_samples; AUTO_MASK bits --> ctc_cfg at the orbit boundary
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
  per cycle while words are queued. The L1As of a busy run that a full
  descriptor queue cannot keep in sequence are sent flagged `L1ID_NA`, so no
  event carries another L1A's L1ID.
- Slot decisions that absorb crossings cut short by wrong-phase strobes, and
  request admission: while 16 admitted requests wait for records, a further
  request is refused, gets no reads and leaves as a busy event, lost frame or
  lost R3, counted and flagged by `REFUSED`. No request is refused in
  crossings of full length.
- Triggerless streaming readout (`STREAM_EN`): every crossing is read out in
  frames of 4 crossings that tile the orbit, through the same level-1 ring,
  matcher, slots and packer as events. Frames hold at most `STREAM_SLOTS`
  slots, so L1As keep the others, and a frame that finds no slot it may take
  is lost, counted in `STREAM_LOST_CNT` and flagged in the next frame. Frames
  carry their own header markers and a 24-bit frame number.
- Regional readout requests (R3) from a second trigger level: a fast-command
  frame with WR_FIRST and no WR_VALID asks for one crossing,
  `R3_LATENCY` before its stamp, of the regions in its 4-bit mask (boards
  q, q+4, q+8 and q+12 for bit q at 16 boards). An R3 pauses an addressed
  write instead of breaking it, has its own release queue and 24-bit request
  number, and reads its record through the matcher beside L1As and frames.
  Packets have `R3_BUFFERS` single-record buffers of their own in the slot
  store, so events and frames keep all 16 slots, and an R3 that finds none
  is lost, counted in `R3_LOST_CNT` and flagged in the next packet with a
  buffer, as is a fast-command frame dropped or missing before it. At every
  unit boundary the packer sends a waiting packet first unless it has just
  sent one and an event or frame waits, so the two kinds alternate. A packet
  carries the region's hits, their count and the region's map words. The
  matcher keeps 6 entries for window records, so requests of every kind in
  every crossing fit at every window length.
- Fast-command frames with an extended Hamming code sent XORed with a
  non-codeword pattern, so a stuck link checks as a double error, stamped
  in-order release queues for the L1A delay and two command skews, and
  addressed writes.
- Two redundant fast-command inputs (A and B) with failover. Each crossing
  uses one frame: a clean frame of the active input, then a clean frame of
  the standby, then a corrected one of each. The standby is used only while
  it is up and trusted, and a crossing in which the two usable frames differ
  untrusts it until the inputs agree on a new command frame, so a link one
  crossing apart never repeats or drops a command. An input is down after
  `FAILOVER_LIMIT` crossings without a clean frame and up after as many clean
  ones. With `FAILOVER_EN` the block switches to an up standby when the
  active input goes down, and a commit of `FCMD_PRIMARY` moves it back.
  Per-input error counts, switches, substitutions and mismatches are
  readable.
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
- Noise monitors (`ctc_noise`): every channel's leading edges are counted
  before any mask in the quiet crossings of the orbit gap (`NOISE_FIRST` to
  `NOISE_LAST`, clamped at 3546 so that early channels' hits of the next
  orbit never count), leaving out the test-pulse generator's busy windows
  and 8 crossings after them. Intervals of 2^`NOISE_PERIOD` orbits latch
  their settings, and a commit that changes one cuts the interval. Each
  interval's counts go to a bank that is held until `CMD.NOISE_RELEASE`,
  with its interval number and a count of intervals skipped meanwhile. With
  `NOISE_AUTOMASK`, channels above `NOISE_THRESHOLD` in an uncut interval
  are masked at the first orbit boundary 1,024 cycles after its end, in
  ascending order up to `NOISE_MASK_LIMIT` set bits, and the others are
  flagged. The mask (`AUTO_MASK`) is triplicated and scrubbed in the
  configuration unit, ORed with `CH_MASK`, set only by the monitor and
  cleared only by software, by a write-one-to-clear acting at the next
  boundary.
- Fine-time, hits-versus-BCID and three-bunch histograms, double-buffered with
  a swap at the orbit boundary.
- I2C and fast-command configuration into shadow registers committed at the
  orbit boundary, with a parity check of every group at its own load, and
  triplicated and scrubbed active registers.

## Build and test

CI runs `make ci`, which runs `make test`, `make coverage`, `make formal`,
`make mutants`, `make lint` and `make elab` side by side, each with a job
count of its own (every core for the tests and for coverage, three proof
tasks and two mutants at once), and the parts share the cores by their
process counts. The test and mutant runners start the longest runs first,
from the measured seconds in `dv/run_seconds.tsv`, and the tests of one
simulator configuration share one build. One test runs with `make test T=name`.

`make synth` and `make pnr` run outside CI. `make synth` takes the full
256-channel design through synthesis at the slow corner. `make pnr` lays out
every unit alone and the four-board top level from one configuration and one
constraint file, and then runs the gate-level checks of `make gls`. The
timing, coincidence, level-1 buffer, matcher, derandomizer, packer,
test-pulse and drift units are laid out at full size. Units above 40,000
cells are laid out at a reduced size: the configuration unit and the scan
monitor at 4 boards, the noise monitor at 8 boards, the deskew unit at 2
boards and the edge extractor at 128 channels.

The tools behind each step and their versions are listed in
`tools/README.rst`.

## Measured results

Each figure names the make target that measured it, and the targets are the
requirements' own figures. The known issues of this release are listed, each
under a KI label, in the Clarksdale-TTC Top-Level Test Plan, section 8
(Known Issues).

The figures of the lists, coverage, proofs and mutants, and the wall time, are those of one `.ci/run` of a clean clone of this state. The target figures are those of the logs of an earlier clean `.ci/run` with the same RTL and testbench, whose coverage list held one more test.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Channels within ±2.5 ns after one calibration pass, 16 boards | 99% | 256 of 256 (100%), no misses | `make test T=cal_align` |
| Trigger-primitive latency from the start of the assigned crossing | one constant, at most 30 cycles | 24 cycles for every primitive | `make test T=trig_latency` |
| Lost or busy events at 1 MHz Poisson L1As, 2-crossing spacing, serializer at one word per two cycles, 16 boards | 0 | 20,000 events, 0 lost, 0 busy | `make test T=zero_loss` |
| Phase scan with the three-bunch counters | within 2 bins | -10 bins injected, -9.4 found | `make test T=phase_scan` |
| BCR placement from the hits-versus-BCID histogram | found | 2,468 injected, 2,468 found | `make test T=bcr_place` |
| Streaming with a serializer at one word per cycle, 1 MHz Poisson L1As, 2-crossing spacing, 2% occupancy, 16 boards, every frame and event matching the model | 0 lost frames, 0 busy events | 21,971 crossings, 5,493 frames and 563 events, 0 lost frames, 0 busy events | `make test T=stream_target_full` |
| Streaming as above with a serializer at one word per two cycles | lost frames counted and flagged as the model predicts, 0 busy events | 3,487 frames and 542 events, 2,006 lost frames each counted and flagged as predicted, 0 busy events | `make test T=stream_target_half` |
| Readout words while `m_data_ready` is high and a word is due | one per cycle | no drop in 161,568 cycles | `make test T=stream_target_full` |
| Channels within ±2.5 ns at every check after the first convergence, drift tracking on, boards drifting up to ±6 bins at most one bin per four tracking periods, 16 boards | 99% | 53 checks, 256 of 256 channels (100%) at every check, worst 2 bins, no misses | `make test T=drift_target` |
| Channels outside ±2.5 ns with the same drift and tracking off, 16 boards | more than 1% | 56.25% at the worst check, worst 6 bins | `make test T=drift_target_off` |
| Phase scan with drift tracking on | within 2 bins | 13 bins injected, 13.5 found | `make test T=drift_phase_scan` |
| Failover at 4 boards: input A with random missing, single-, double- and triple-error frames, a stuck-at-zero period and a dead period of 1,000 crossings, input B clean, 1 MHz L1As, BCRs, ECRs and addressed writes | every command as the model predicts, every L1A an event with consecutive L1IDs, failover within `FAILOVER_LIMIT` + 1 crossings of A going down | seed 422: 15,527 crossings, 372 of 372 L1As acted and gave events, every command as predicted, 202 substitutions, 2 switches, worst failover 16 crossings (limit 16); five idle crossings had A missing or carrying a double error while B was clean but untrusted after a triple-error mismatch (KI-55). Seed 503: 15,428 crossings, 391 of 391 L1As acted, worst failover 16 crossings | `make test T=failover_target`, `make test T=failover_target_seed2` |
| Independent random missing, single- and double-error frames on both inputs | commands lost only in crossings where neither input is usable | 855 substitutions, 24 crossings without a usable frame on either input, no command lost in any other | `make test T=failover_both_faults` |
| The same with triple-error frames on both inputs | as above | 146 crossings without a used frame while the standby's frame was usable, 11 of them carrying a command, each after a triple-error mismatch (KI-55) | `make test T=failover_both_triple` |
| Input B one crossing late, then early, with faults on A | no command repeated or dropped | 202 of 202 and 200 of 200 L1As usable on A acted once, B never used, `OFFSET` read back | `make test T=failover_b_late`, `make test T=failover_b_early` |
| Noise monitor at 16 boards: 2% occupancy in colliding crossings, a noise floor on every channel, 10 channels turning noisy at random times at ten times the threshold rate, calibration bursts and gap pulses running | every noisy channel masked at the boundary of its first interval above the threshold as the model predicts, no quiet channel masked (early channels included), no test-pulse edge counted, the limit held, no hit of a masked channel after its mask, every count read back equal to the model | 10 of 10 noisy channels masked at the model's boundary, 3,762 to 9,278 crossings after their noise began; none of the 246 quiet channels masked or flagged, the 7 quiet early channels at `COARSE_OFF` 14 to 15 included; 29,472 test-pulse edges in busy windows and 8,928 in the 8 crossings after them, none counted; at most 10 `AUTO_MASK` bits against a limit of 16; 1,585 hits of noisy channels read out before their masks and none after; 2 banks read, one whole, and 400 noise register words equal to the model | `make test T=noise_target` |
| Regional readout at 16 boards, 2% occupancy, 1 MHz Poisson L1As at 2-crossing spacing, R3s at a Poisson mean of one per 10 crossings with random masks, streaming off, serializer at one word per two cycles, 20,000 L1As, every event and packet matching the model | 0 lost or busy events, 0 lost packets | 20,002 events, 0 lost, 0 busy; 79,575 packets, 0 lost | `make test T=r3_target_half` |
| Packet trailer after its R3's release, same run | within 64 crossings, maximum and mean printed | 18.1 crossings at most, 3.30 on average | `make test T=r3_target_half` |
| Regional readout as above with streaming on, serializer at one word per cycle, at least 20,000 crossings | 0 lost frames, 0 lost packets, 0 busy events | 21,971 crossings, 0 lost frames, 0 lost packets, 0 busy events | `make test T=r3_target_stream` |
| An R3 in every crossing with mask 0xF, serializer at one word per two cycles | 0 busy events, packets lost only as the model predicts | 0 busy events, 12,344 packets lost, each as the model predicts | `make test T=r3_target_every` |
| Tests of the lists | | 349 pass; failover_both_triple fails and is listed as a known issue (KI-55) | `make test` |
| Line coverage of the RTL by the coverage list | 90% | 95.4%, 2,186 of 2,291 points, 149 runs | `make coverage` |
| Branch coverage of the RTL by the coverage list | 90% | 90.2%, 4,694 of 5,202 points | `make coverage` |
| Cover-point bins of the test plan | the test plan's cover points | 142 of 142 hit by passing tests of the whole list | `make test` |
| Proofs of ordering, completeness, slot ownership, frame outcome, queue bounds, bounded progress, drift moves, the failover frame choice, the automatic mask, regional readout outcomes, order and waits, and mutant M059's equivalence | decided | 21 of 30 proved, 9 open and run as bounded checks from reset, listed as known issues, as in the release before: the matcher's `match:queue` (30 cycles) and `match:wait` (24), the stream proofs (12) and the five regional readout proofs (20 to 35) | `make formal` |
| Mutants killed | 30 drawn, then the shares of each later feature, at most 2 waived | 57 rows: 54 killed, M059 proved equivalent, 2 waived as equivalent (M042, M052) | `make mutants` |
| Wall time of a clean `.ci/run` on 8 cores | about 30 minutes | 75.7 minutes (coverage 4,537 s, proofs 4,130 s, tests 3,275 s, mutants 855 s, lint 546 s, elaboration 22 s) on a machine where the tests took 1.9 times as long as in an earlier run of 42.4 minutes; the bounded check `r3:buffers` takes 2,311 s of it, `cfg_seed1` 2,091 s of the coverage run and `r3_target_half` 3,025 s of the tests (KI-78) | `make ci` |
| Worst setup slack, full design, slow corner, ideal clocks | 0 ps or more at 2,495 ps | +53.3 ps | `make synth` |
| Cells, flops and area of the full design | | 660,645 cells, 134,474 flops, 158,424 µm² | `make synth` |
| Flops in each configuration copy | three equal copies | 3,203, 3,203, 3,203 | `make synth` |

The full design of `make synth` is broken down by unit in the following
table. Slacks are in ps with ideal clocks, before any repair. Many paths
start at `rst_n`, whose fan-out the whole design shares, so the slacks of
unchanged units move from run to run of the synthesis. The worst path runs
from the configuration unit's held-write order to the parity of a channel
register.

| Unit | Cells | Flops | Macros | Area µm² | Worst slack |
|---|---|---|---|---|---|
| u_timing | 12,052 | 2,800 | 0 | 1,669.5 | 386.0 |
| u_cfg | 141,387 | 19,582 | 0 | 18,441.7 | 53.3 |
| u_edge | 68,547 | 9,235 | 0 | 8,305.5 | 656.0 |
| u_deskew | 178,840 | 42,671 | 0 | 26,675.7 | 598.2 |
| u_coinc | 18,125 | 3,791 | 0 | 2,649.1 | 1013.7 |
| u_l1buf | 15,666 | 3,955 | 8 | 24,387.1 | 528.5 |
| u_match | 19,307 | 5,353 | 0 | 2,878.6 | 506.0 |
| u_derand | 32,069 | 7,771 | 8 | 21,653.6 | 162.9 |
| u_pack | 5,671 | 791 | 0 | 739.5 | 326.5 |
| u_tpgen | 6,190 | 980 | 0 | 788.0 | 625.8 |
| u_scanmon | 63,483 | 11,280 | 10 | 35,655.4 | 259.6 |
| u_drift | 48,298 | 13,605 | 0 | 7,301.1 | 390.4 |
| u_noise | 50,954 | 12,660 | 0 | 7,270.5 | 578.6 |

The layout results of `make pnr` at the slow (WC) and fast (BC) corners are
given in the following table. Slacks are in ps after routing. Every block
was laid out again for this release, with the unit ports timed from the
clock's arrival at one of the unit's own registers on both the minimum and
the maximum side, and with a fast corner whose XOR2 and XNOR2 arcs take
delays no larger than the fast library's (test plan, KI-7 and KI-54). Each
unit ran with 2 cores (`make pnr-<block>`), and the top with 3. The
timing unit, the derandomizer and the top were laid out again after their
last RTL change, and the other units' RTL is unchanged since their rows were
taken. The derandomizer keeps a halo of 10 um round its macros and a core
utilization of 40%, because the pins of its descriptor register files were
otherwise hemmed in by the supply straps. The top places its two register files by the script
`syn/pnr/macro_place.tcl` in a column at the core's right edge, stepped left
until no M5 track crosses their pins, and repairs hold with a 20 ps margin
(`make pnr-ctc_top`).

| Block | Routed cells | DRC | WC setup | WC hold | BC setup | BC hold | Equivalence |
|---|---|---|---|---|---|---|---|
| ctc_top, 4 boards | 320,752 | 0 | 12.5 | 55.8 | 236.3 | 2.6 | proved |
| ctc_timing | 13,990 | 0 | 771.9 | 16.8 | 1182.8 | 6.4 | proved |
| ctc_cfg, 4 boards | 41,983 | 0 | 560.1 | 15.9 | 1269.4 | 6.7 | proved |
| ctc_noise, 8 boards | 32,400 | 0 | 1074.5 | 13.4 | 1525.0 | 5.3 | proved |
| ctc_edge, 128 channels | 34,548 | 0 | 821.3 | 17.1 | 1400.4 | 5.2 | proved |
| ctc_deskew, 2 boards | 35,478 | 0 | 1022.0 | 17.0 | 1474.7 | 5.6 | proved |
| ctc_coinc | 21,186 | 0 | 1714.8 | 16.2 | 1833.3 | 5.5 | proved |
| ctc_l1buf | 20,761 | 0 | 868.9 | 14.1 | 1241.4 | 6.0 | proved |
| ctc_match | 27,064 | 0 | 1074.2 | 30.5 | 1352.2 | 5.4 | proved |
| ctc_derand | 43,555 | 0 | 347.2 | 19.7 | 1183.2 | 5.7 | proved |
| ctc_pack | 8,823 | 0 | 926.6 | 20.3 | 1250.6 | 7.2 | proved |
| ctc_tpgen | 5,130 | 0 | 930.4 | 22.0 | 1204.5 | 7.2 | proved |
| ctc_scanmon, 4 boards | 37,477 | 0 | 842.6 | 20.2 | 1419.8 | 6.6 | proved |
| ctc_drift | 65,808 | 0 | 1057.1 | 19.2 | 1516.3 | 6.0 | proved |

The gate-level runs of `make gls` on the four-board top are given in the
following table, on the synthesized netlist of this release's
`make pnr-ctc_top` (`make gls GLS_NETLIST=` its `synth/netlist.v`), the
netlist that `make pnr` runs them on. The cells' timing is not simulated.
The runs shared the machine with a `.ci/run`, which lengthens their times.

| Run | Synthesized netlist | Make target |
|---|---|---|
| Reset from X: every reset flip-flop known after reset, control outputs known for 600 cycles | pass, 15,454 flip-flops, 2 s | `make gls` |
| Top-level smoke test against the reference model | pass, 956 s | `make gls` |
| Single-bit upsets in the configuration copies, each of the 971 bits of a copy flipped once in a random copy plus 3 fixed flips, each seen to land and be repaired by the scrub with no effect at the outputs, then every static register read back | pass, 974 flips, 865,675 cycles, 3,715 s | `make gls` |
