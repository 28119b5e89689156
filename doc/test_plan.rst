.. ===========================================================================
.. test_plan.rst : top-level verification plan of Clarksdale-TTC
.. ===========================================================================

==========================================
Clarksdale-TTC Top-Level Test Plan
==========================================

The top-level testbench drives ``ctc_top`` through its ports alone and
compares every output with a transaction-level reference model written from
the Clarksdale-TTC Interface Specification. No expected value is taken from
the design. The testbench is class-based SystemVerilog and runs in the
simulator on fixed seeds.

1 Environment
=============

1.1 Reference model
-------------------

The model (``dv/model/ctc_model_pkg.sv``) is one package with one class
hierarchy, used by every top-level test. It is stepped once per crossing of
the input stream with the 40 bins of every channel and the frame sampled in
phase 0, so it sees exactly the stimulus the block sees. From these it
computes the following:

* the frame check, addressed-write assembly, command stamping and in-order
  release, bunch counter, orbit check and event counter;
* leading edges, dead time, double flags, ToT and completion per word, the
  carry rule, the assigned crossing, the pending queues with merge and drop,
  the record close at (A+3, 0) and the trigger map;
* road finding and the primitive of every crossing;
* the window of every L1A, the no-data records, zero suppression and every
  event word, with the slot decision at (r, 9) made from the trailer
  transfers that the monitor has seen;
* the pulses of every TP and CAL, the generator's busy window and ignored
  commands, and so every ``m_tp_samples`` word;
* the shadow and committed configuration with range handling, and the
  register values that software can read in a quiet state.

The model has its own directed self-check (``tb_model``), whose expected
values were worked out by hand from the specification.

1.2 Drivers and monitors
------------------------

The drivers and monitors are listed in the following table.

.. table:: Testbench components

   ==================  =========================================================
   Component           Function
   ==================  =========================================================
   Hit generator       Per-channel cable and flight time of 65 to 116 ns, tracks
                       over four layers, noise at a set occupancy (2% per
                       channel per crossing by default), double and long pulses,
                       directed pulses at chosen bins
   Command driver      One frame per crossing with its own extended Hamming
                       encoder. Poisson L1As with a minimum spacing, a BCR once
                       an orbit, ECR, addressed writes, injected single and
                       double bit errors, random frames outside phase 0
   I2C master          Bit-level and open drain, 50 core cycles per SCL half
                       period, writes with auto-increment, reads with a
                       repeated start
   Serializer sink     Ready every other cycle, random, always, or held low
   Reset driver        Initial reset and resets in mid-traffic at any phase
   Readout monitor     Valid/ready rules, event assembly, trailer times for the
                       slot decisions
   Primitive monitor   Content and cycle of every primitive
   Test-pulse monitor  Every ``m_tp_samples`` word of every cycle
   ==================  =========================================================

1.3 Checks
----------

Every test applies the checks of the following table.

.. table:: Scoreboard checks

   ============================  ================================================
   Check                         Rule
   ============================  ================================================
   Event stream                  Every event equals the model's word for word,
                                 in order. This covers one event per L1A,
                                 consecutive L1IDs across ECRs, flags and hits.
   Busy runs                     A busy event may carry BCID_NA with BCID 0 only
                                 when it follows a busy event with the previous
                                 L1ID (a run)
   Primitives                    One per crossing, equal to the model's, at
                                 (A, 0) + 24 cycles
   Test-pulse samples            Every word equals the model's, every cycle
   Busy output                   ``m_busy`` equals the free-slot comparison of
                                 one of the last three cycles
   Readout protocol              Valid held and data stable until the transfer
   Reset                         Outputs idle from the second cycle of reset
   Registers                     I2C reads equal the model in a quiet state
   Drain                         No event or primitive left expected at the end
   Unspecified cases             A stimulus that falls where the specification
                                 leaves the outcome free fails the test
   Cycle watchdog                Every test has a cycle limit
   ============================  ================================================

2 Tests
=======

The tests are listed in ``dv/tb/tests.list`` and run with
``python3 scripts/run_tests.py --list dv/tb/tests.list``. Each one is a
fixed seed of the following table.

.. table:: Top-level tests

   ===================  ======  ========================================================
   Test                 Boards  Content
   ===================  ======  ========================================================
   model_selfcheck      4       Hand-worked cases of the model alone
   smoke                4       Default settings, a few tracks, twelve L1As
   random_main          4       Aligned channels, random latency, window, road width,
                                phase and dead time, 2% noise, tracks, 1 MHz L1As, BCRs,
                                frame errors (two seeds)
   random_main_16       16      The same at full size
   reset_traffic        4       Two resets in mid-traffic, an L1A frame and a hit in the
                                first crossing after each, an I2C read starting in the
                                first cycle after each (two seeds)
   config_commit        4       I2C and fast-command writes, refused and clamped values,
                                shadow and active reads, commits at a natural boundary
                                and at a BCR boundary, CMD.CLEAR, a foreign address
   phase_change         4       Six committed phase changes under traffic
   boundary_wrap        4       Sums of exactly 39, 40, 79 and 80 bins on channels at
                                every coarse offset, through the bunch counter wrap
   evcnt_rollover       4       ECR_RESET near 2^24, L1As through the wrap, ECR and L1A
                                in one frame
   derand_full          4       L1As with ``m_data_ready`` held low, busy events and runs
   slot_edge            4       With every slot held, trailers released exactly one and
                                two cycles before the slot decision of an L1A
   test_pulse           4       Random board delays, width, mask, burst count and spacing
                                and skew B, TPs and CALs at random times, some while the
                                generator is busy
   l1_upset             4       Bit flip in the level-1 SRAM (see section 5)
   cfg_upset            4       Bit flip in one copy of a configuration triplet
                                (see section 5)
   trig_latency         16      Random coarse and fine offsets, dense tracks, K of every
                                primitive
   zero_loss            16      20,000 events at 1 MHz with 2% occupancy and ready every
                                other cycle
   ===================  ======  ========================================================

3 Cover Points
==============

The covergroups of ``dv/tb/ctc_coverage.svh`` hold the cover points of the
following table.

.. table:: Cover points

   ===========================  ==================================================
   Cover point                  Bins
   ===========================  ==================================================
   Carry of a hit               0, 1, 2
   Coarse offset of a hit       0 to 15
   Pending-queue outcome        pushed, merged, dropped
   Event flags                  BUSY, run form, BCID_NA, NODATA, SBE, TRUNC,
                                OVERFLOW, each 0 and 1
   Window length                0 (busy) to 5
   Event size                   header only, 4 to 10, 11 to 40, over 40 words
   Primitive candidates         0 to 4, crossed with road width 0 to 2
   Primitive overflow           0 and 1
   ===========================  ==================================================

4 Customer Corner Cases and Targets
===================================

The customer's corner cases map to tests as follows.

.. table:: Corner cases

   ===============================================  =================================
   Corner case                                      Test
   ===============================================  =================================
   Corrected time exactly on a crossing boundary    boundary_wrap
   Assigned crossing past BCID 3563                 boundary_wrap
   L1A while the derandomizer is full               derand_full
   Global phase change under traffic                phase_change
   Event-counter rollover at 2^24                   evcnt_rollover
   Single-bit upset in the level-1 SRAM             l1_upset
   Single-bit upset in a configuration triplet      cfg_upset
   ===============================================  =================================

The measured targets are written into the test log as ``TARGET`` lines, as
the following table shows.

.. table:: Targets

   =====================  ==================================  ===================
   Target                 Figure                              Test
   =====================  ==================================  ===================
   Trigger latency        One constant K, at most 30 cycles,  trig_latency
                          equal to the specification's 24
   Zero loss              No lost and no busy event over      zero_loss
                          20,000 events
   =====================  ==================================  ===================

The figures measured by ``python3 scripts/run_tests.py --list dv/tb/tests.list
--only "trig_latency zero_loss"`` are given in the following table.

.. table:: Measured targets

   =================  ==============================================  ===========
   Test               Result                                          Wall time
   =================  ==============================================  ===========
   trig_latency       K = 24 cycles for all 5,622 primitives          27 s
   zero_loss          20,000 events, 0 lost, 0 busy (8.08 M cycles)   238 s
   =================  ==============================================  ===========

5 Limitations
=============

The following items are not yet verified at the top level:

* The calibration target, the phase scan and the histograms. The model does
  not yet predict the scan monitor, so its registers are not compared, and
  the test pulses are not yet fed back through the cable model.
* The upset tests fail on purpose until the design documents a hierarchical
  reference for the bit flip. They are listed as known issues.
* Runs from a random initial state of the design wait for a make variable
  of the simulator include that selects it.
* Irregular strobes (``STROBE_ERR``) and refused commits are not stimulated.
* Descriptor-queue overflow (``RUN_LOST``), double errors in the level-1
  buffer and the ``READOUT_STATUS``, ``TP_STATUS``, ``BCID`` and ``XING``
  registers are not compared.
* I2C and fast-command writes completing in one cycle are not aimed at.
