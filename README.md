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

The specification is `doc/interface.rst`. Software uses `sw/ctc_regs.h`.

## Build and test

The test command, which CI runs, is:

```
make ci
```

It runs `make lint`, `make test`, `make elab` and `make mutants`. Other
targets are `make coverage`, `make formal`, `make synth` and `make pnr`. The tools behind each step and their versions are listed in
`tools/README.rst`.

## Measured results

Each figure names the make target that measured it.

## Known issues
