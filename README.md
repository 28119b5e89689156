# Clarksdale-TTC

Clarksdale-TTC is the digital core of a 256-channel front-end ASIC for a muon
trigger chamber. It runs on one 400.8 MHz clock, ten core cycles per 24.95 ns
bunch crossing, and is written in Verilog-2005 for ASAP7.

```
 i_samples (256 x 4 bits/cycle)                         s_fcmd_frame (16 bits/crossing)
        |                                                     |
   +----v-----+   +------------+   map    +-----------+  +----v------+    I2C
   | ctc_edge |-->| ctc_deskew |--------->| ctc_coinc |  | ctc_timing|   |
   +----------+   | 256 x 6    |          +-----+-----+  +----+------+ +-v-------+
                  | pending    |                |  m_trig_*   | L1A    | ctc_cfg |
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
- 512-crossing level-1 buffer in SRAM with SECDED, trigger matching over 1 to
  5 crossings, a 16-event derandomizer that never skips an L1ID, and a 32-bit
  valid/ready readout stream.
- Fast-command frames with an extended Hamming code, stamped in-order release
  queues for the L1A delay and two command skews, and addressed writes.
- Test-pulse generator with per-board coarse and fine delay and calibration
  bursts.
- Fine-time, hits-versus-BCID and three-bunch histograms, double-buffered with
  a swap at the orbit boundary.
- I2C and fast-command configuration into shadow registers committed at the
  orbit boundary, with triplicated and scrubbed active registers.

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

It runs `make lint`, `make test`, `make elab` and `make mutants`. One test
runs with `make test T=name`. The other targets are `make coverage`,
`make formal`, `make synth` and `make pnr`. The tools behind each step and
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
| Phase scan with the three-bunch counters | within 2 bins | 4 bins injected, 4.5 found | `make test T=phase_scan` |
| BCR placement from the hits-versus-BCID histogram | found | 2546 injected, 2546 found | `make test T=bcr_place` |
| Line coverage of the RTL by the test list | 90% | 99.6% (2,171 of 2,180) | `make coverage` |
| Branch coverage of the RTL by the test list | 90% | 98.3% (968 of 985) | `make coverage` |
| Proofs of ordering, completeness, slot ownership and bounded progress | decided | 6 of 6 proved by k-induction | `make formal` |
| Mutants killed | 30 drawn, at most 2 waived | 30 of 30 | `make mutants` |
| Worst setup slack, full design, slow corner, ideal clocks | 0 ps or more at 2,495 ps | +191.5 ps | `make synth` |
| Cells, flops and area of the full design | | 458,105 cells, 92,436 flops, 122,550 µm² | `make synth` |
| Flops in each configuration copy | three equal copies | 3,076, 3,076, 3,076 | `make synth` |

The full design of `make synth` is broken down by unit in the following
table. Slacks are in ps with ideal clocks, before any repair.

| Unit | Cells | Flops | Macros | Area µm² | Worst slack |
|---|---|---|---|---|---|
| u_timing | 7,127 | 1,694 | 0 | 986.8 | 249.6 |
| u_cfg | 89,677 | 13,879 | 0 | 11,845.0 | 301.3 |
| u_edge | 68,587 | 9,235 | 0 | 8,343.7 | 368.9 |
| u_deskew | 169,484 | 42,309 | 0 | 26,176.6 | 579.7 |
| u_coinc | 18,374 | 3,791 | 0 | 2,665.5 | 852.9 |
| u_l1buf | 15,607 | 3,921 | 8 | 24,376.3 | 697.6 |
| u_match | 13,111 | 3,645 | 0 | 1,948.8 | 654.0 |
| u_derand | 7,223 | 2,005 | 5 | 9,847.4 | 313.2 |
| u_pack | 1,942 | 258 | 0 | 251.3 | 283.5 |
| u_tpgen | 3,127 | 419 | 0 | 377.5 | 658.6 |
| u_scanmon | 63,786 | 11,280 | 10 | 35,719.2 | 191.5 |

The layout results of `make pnr` at the slow (WC) and fast (BC) corners are
given in the following table. Slacks are in ps after routing.

| Block | Routed cells | DRC | WC setup | WC hold | BC setup | BC hold | Equivalence |
|---|---|---|---|---|---|---|---|
| ctc_top, 4 boards | 196,008 | 0 | 131.8 | 30.0 | 281.2 | 5.4 | proved |
| ctc_timing | 8,422 | 0 | 881.5 | 61.4 | 1196.4 | 6.1 | proved |
| ctc_coinc | 21,458 | 0 | 1637.7 | 59.5 | 1791.6 | 6.7 | proved |
| ctc_l1buf | 23,206 | 0 | 902.8 | 42.2 | 1270.5 | 6.4 | proved |
| ctc_match | 18,908 | 0 | 1291.9 | 55.8 | 1383.1 | 5.2 | proved |
| ctc_derand | 11,920 | 0 | 1118.8 | 52.9 | 1295.1 | 6.9 | proved |
| ctc_pack | 2,992 | 0 | 1144.8 | 60.9 | 1308.8 | 7.2 | proved |
| ctc_tpgen | 3,305 | 0 | 1192.0 | 61.9 | 1597.8 | 7.4 | proved |

The gate-level runs of `make pnr` (also `make gls`) on the synthesized
four-board netlist are given in the following table.

| Run | Result | Make target |
|---|---|---|
| Reset from X: every reset flip-flop known after reset, control outputs known for 600 cycles | pass, 10,196 flip-flops | `make gls` |
| Top-level smoke test against the reference model | pass | `make gls` |
| Single-bit upsets in each configuration copy, repaired by the scrub with no effect at the outputs | pass, 9 flips | `make gls` |

## Known issues

No test of the lists fails. The following limits and weaknesses are known.

- The units above 40,000 cells (configuration, edge, deskew and scan
  monitor) are laid out only inside the four-board top level. The full-size
  design is synthesized and timed by `make synth` with ideal clocks and
  fan-out wire loads, but not laid out.
- Equivalence is proved only for the routed blocks of `make pnr`, not for the
  full-size netlist. The check takes an x in the RTL as any value and lets the
  RTL start in any state.
- The fast corner ignores the fast library's extra XOR and XNOR timing arcs,
  which the timer reports as STA-1122.
- `make coverage` leaves out the four longest tests (zero_loss, hist_swap,
  bcr_place and phase_scan) and the random-start runs, each with its reason in
  `dv/coverage_exclusions.txt`. Their cover points are not counted. Of the
  test plan's cover-point bins 61 of 71 are hit, and cover points do not gate
  the target. The scan monitor has no covergroup.
- CI takes about half an hour on 8 cores and over an hour on 2, mostly in
  `make coverage`.
- The matcher drops an L1A that finds its 16-entry queue full, with only an
  assertion. This cannot happen while the derandomizer takes records within
  the asserted bound of 150 cycles, and no status counter shows it.
- If the derandomizer held records beyond that bound, the oldest window
  records could be overwritten in the level-1 ring. This is asserted, not
  prevented.
- The commit's parity check covers the shadow as it stood at the boundary.
  An upset in the shadow during the switch window of about 36 cycles is not
  caught by that commit.
- The I2C target takes a reset released with SCL high and SDA low for a
  START condition.
- During the switch window the configuration unit holds one write per
  source. A second one cannot arrive there from either source at the
  specified rates, which is asserted.
- More than 15 ECRs within one readout stall set `RUN_LOST`, and the L1IDs of
  that stall's busy events are then wrong.
- The fine-time histogram holds two waiting increments per channel. A third
  hit on one channel before the first is counted is lost and counted in
  `HIST_LOST_CNT`. At the specified load none was lost in the tests.
- The records of crossings next to an irregular strobe are not specified.
  One test saw a stale record read there.
- The gate-level reset check cannot see 148 register bits that synthesis
  turned into constants.
- write_race cannot tell the order of an I2C and a fast-command write in one
  cycle from a one-cycle shift of the I2C latency, which the specification
  does not fix.
- The proofs hold under the assumptions stated in the test plan, at four
  boards, with record contents left free, and without `RUN_LOST`.
