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
phase 0, so it sees exactly the stimulus the block sees. Its record intake
is stepped in every cycle with the block's crossing and phase. From these it
computes the following:

* the frame check, addressed-write assembly, command stamping and in-order
  release, bunch counter, orbit check and event counter;
* leading edges, dead time, double flags, ToT and completion per word, the
  carry rule, the assigned crossing, the pending queues with merge and drop,
  the record close at (A+3, 0) and the trigger map;
* road finding and the primitive of every crossing;
* the window of every L1A, the no-data records, zero suppression and every
  event word, with the slot decisions of the specification's due rule
  (section 9.1) made from the trailer transfers that the monitor has seen;
* the arrival of every request a fixed number of cycles after the start of
  its release crossing, and so the order of the requests;
* the matcher's level-1 reads of every request in every cycle, refused in
  the buffer's write cycles, the window records taken by the derandomizer,
  and so the enqueue cycle of every request;
* the descriptor entries judged at each enqueue cycle against the entries in
  use, which follow from the enqueue cycles and from the first cycle of each
  trailer that the monitor sees on ``m_data``, and so every demotion, busy
  single event, busy run and its members, and ``RUN_LOST`` with the L1ID
  that an L1A joining the run anyway takes from it;
* the frames of the streaming readout, their stream requests and numbers,
  the stream decisions, lost frames and every frame word
  (section 5);
* the pulses of every TP and CAL, the generator's busy window and ignored
  commands, and so every ``m_tp_samples`` word;
* the shadow and committed configuration with range handling, shadow parity
  and refused commits, I2C and fast-command writes applied in the order of
  their completion cycles, and the register values that software can read in
  a quiet state;
* the scan monitor: both banks of the fine-time, BCID and three-bunch
  histograms, the swap crossing S, the frozen point after S+512, release,
  sweep and the waiting swap;
* level-1 words corrected or flagged after a bit flip, window records read
  after their overwrite and counted in ``L1_STALE_CNT``, strobe errors, the
  crossing that a strobe at a wrong phase inserts or cuts short, the records
  it voids and the hits it leaves open.

A crossing cut short by a wrong-phase strobe is stepped without its bins
from the strobe on, which never reach the block, and the testbench tells the
model of the cut two crossings ahead.

Around a strobe at a wrong phase the model marks every leading edge that
falls in the 16 cycles either side of each cut, or in the dead time of such
an edge, as open. The channel of an open hit is open in the record of its
assigned crossing and of the crossing after it, because the block's bins
after the cut run up to 36 bins ahead of the model's. The testbench compares
the other channels of such a record exactly.

The specification leaves the length of a sweep and of the drain after
S+512 open. The model takes them from what the testbench has seen in
``SCAN_STATUS``, and a prediction that depends on an unseen time is reported
as unknown, never compared.

The specification also leaves open which fine-time increments are lost
under a load above the one the monitor is sized for, because the timing of
the read-modify-write engines is not fixed. While a test overloads the
monitor, the model marks the active bank and ``HIST_LOST_CNT`` as unknown.
Once that bank is frozen, the test reads every fine-time word in which the
model counted and every word of two more channels. No word may exceed the
model's count, and the counts missing must add up exactly to the change of
``HIST_LOST_CNT``, so an increment counted in a wrong bin also fails. From
then on the model holds the count read.

The model also judges the load itself, over every 64 consecutive record
closes. The load that section 12.1 of the specification has counted in full
is taken as one crossing with every channel hit plus random hits at 2%
occupancy, whose count in 64 crossings stays within five standard deviations
of its mean. This allows 191 increments in a window at 4 boards and 674 at
16. Every increment of a window above it, of a window in which a test
overloads the monitor, and of the 64 record closes after such a window may be
lost. The bank that counted such an increment is then not predicted, and
``HIST_LOST_CNT`` must lie between the count the model holds and that count
plus every increment that may have been lost. Where the load stays within
the window, ``HIST_LOST_CNT`` is compared exactly. The window counts the
increments of all channels together, so a load within it that falls on a few
channels is still expected to be counted in full.

The model learns of a request released in a crossing that a strobe at a
wrong phase inserts only at the next regular strobe, so it starts that
request's reads late. A descriptor judgement at 110 entries or more within
1,000 cycles of such a request is reported as a stimulus error and fails the
test, because its enqueue cycle is then not exact. Every other busy event
is compared word for word, its L1ID and header 1 included.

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
   I2C master          Bit-level and open drain, SCL high for 50 core
                       cycles and low for 140 in every bit the target drives
                       and in the bit after it unless the master acknowledges
                       there, for 50 in the others, SDA moved 25 cycles after
                       SCL falls and sampled as SCL rises, writes with
                       auto-increment, reads with a repeated start, every
                       START after four idle cycles out of reset and every
                       write reported with its completion cycle
   Pulse driver        Feeds ``m_tp_samples`` of board b back to the 16
                       channels of board b, each through its own cable and
                       flight time, OR'ed with the other hits
   Fault injector      Bit flips in the level-1 storage and in the shadow or
                       one active copy of the configuration, by one-time
                       assignment
   Strobe driver       Missing strobes, extra strobes, and strobes at a wrong
                       phase with regular strobes from them
   Serializer sink     Ready every other cycle, random, always, or held low
   Reset driver        Initial reset and resets in mid-traffic at any phase
   Readout monitor     Valid/ready rules, event assembly, trailer times for the
                       slot decisions, captured events for the calibration
                       software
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
                                 L1ID (a run) or is sent with L1ID_NA
   Primitives                    One per crossing, equal to the model's, at
                                 (A, 0) + 24 cycles
   Test-pulse samples            Every word equals the model's, every cycle
   Busy output                   ``m_busy`` equals the free-slot comparison of
                                 one of the last three cycles
   Readout protocol              Valid held and data stable until the transfer
   Reset                         Outputs idle from the second cycle of reset
   Registers                     I2C reads equal the model in a quiet state,
                                 including ``READOUT_STATUS`` and
                                 ``TP_STATUS`` at the end of every test, where
                                 ``HIST_LOST_CNT`` lies in the range of
                                 section 1.1
   Moving counters               ``BCID`` and ``XING`` read a value the model
                                 held while the read ran
   Histograms                    Every frozen word read equals the model's bank
   Frozen point                  ``FROZEN_VALID`` is never read 1 before the
                                 model has closed crossing S+512
   Busy events of a lost run     Form without data words, one event per L1A
                                 (``run_lost`` only, where the L1IDs of runs
                                 are left open by the stall rules)
   Frame stream                  Every frame equals the model's word for word,
                                 in order with the events, including the LOST
                                 flag and the frame number
   Stream counters               ``STREAM_LOST_CNT`` and ``FRAME_NUM`` read a
                                 value the model held while the read ran
   Word rate                     ``m_data_valid`` stays high while an event or
                                 frame is due (stream_word_rate and
                                 stream_target_full, section 5.2)
   Drain                         No event, frame or primitive left expected at
                                 the end
   Unspecified cases             A stimulus that falls where the specification
                                 leaves the outcome free fails the test
   I2C SDA timing                Every change of ``o_sda_oe`` comes 121 to 180
                                 cycles after the first cycle that samples the
                                 SCL fall, in the configuration checker and the
                                 configuration unit test
   Cycle watchdog                Every test has a limit on its cycles outside
                                 I2C transactions
   Bound checkers                The checkers of ``dv/sva`` run in every test.
                                 Their timing properties hold at irregular
                                 strobes too, as delays from a phase 0 or judged
                                 outside a window around the strobe
   ============================  ================================================

2 Tests
=======

The tests are listed in ``dv/tb/tests.list`` and run with
``python3 scripts/run_tests.py --list dv/tb/tests.list``. Each one is a
fixed seed of the following table.

.. table:: Top-level tests

   ==========================  ======  ========================================================
   Test                        Boards  Content
   ==========================  ======  ========================================================
   model_selfcheck             4       Hand-worked cases of the model alone
   smoke                       4       Default settings, a few tracks, twelve L1As
   random_main                 4       Aligned channels, random latency, window, road width,
                                       phase and dead time, 2% noise, tracks, 1 MHz L1As, BCRs,
                                       frame errors (two seeds)
   random_main_16              16      The same at full size
   reset_traffic               4       Two resets in mid-traffic, an L1A frame and a hit in the
                                       first crossing after each, an I2C read begun in the first
                                       cycle after each, its START in the fifth (two seeds)
   i2c_reset_states            4       Four resets released with the bus held in each SCL and
                                       SDA state. From SCL high and SDA low, and from both low
                                       with SCL raised first, an address clocked at once must not
                                       be acknowledged. From the other two states a START in the
                                       fifth cycle after reset. An identifier read after each
   config_commit               4       I2C and fast-command writes, refused and clamped values,
                                       shadow and active reads, commits at a natural boundary
                                       and at a BCR boundary, CMD.CLEAR, a foreign address
   phase_change                4       Six committed phase changes under traffic
   boundary_wrap               4       Sums of exactly 39, 40, 79 and 80 bins on channels at
                                       every coarse offset, through the bunch counter wrap
   evcnt_rollover              4       ECR_RESET near 2^24, L1As through the wrap, ECR and L1A
                                       in one frame
   derand_full                 4       L1As with ``m_data_ready`` held low, busy events and runs
   slot_edge                   4       With every slot held, trailers released exactly one and
                                       two cycles before the slot decision of an L1A
   test_pulse                  4       Random board delays, width, mask, burst count and spacing
                                       and skew B, TPs and CALs at random times, some while the
                                       generator is busy
   l1_upset                    4       Single flips in every word of the level-1 storage, double
                                       flips in one word with and without a single flip in
                                       another, records read by one and by two L1As
   cfg_upset                   4       40 flips in the active copies under traffic (scrub
                                       count, voted reads), a shadow flip that refuses a commit,
                                       the commit after the register is rewritten
   strobe_error                4       Three missing strobes and three strobes at a wrong
                                       phase under traffic, status and counter reads
   strobe_l1a                  4       21 missing strobes and 21 strobes at a wrong phase
                                       under traffic, with L1As released next to each strobe
                                       and windows over every crossing from 12 before to 24
                                       after it, three window settings
   strobe_cut_repeat           4       L1_LATENCY 30, windows of one crossing, DEAD_TIME 1,
                                       streaming, an L1A in every crossing and one pulse in
                                       every crossing A on channel A mod N_CH, ready always
                                       high, and from then on a strobe in phase 1 every 121
                                       cycles, each cutting a crossing to one cycle, 24 times
   strobe_cut_repeat_16        16      The same with 20 cuts and only the status registers
                                       read at the end
   strobe_cut_single           4       The same traffic with one cut each at phase 1, 2 and 3,
                                       1,000 cycles apart
   strobe_phases               4       One wrong-phase strobe at each phase 1 to 9, 2,000
                                       cycles apart, under random L1As, frames, R3s, noise and
                                       tracks, with no R3 reading a record that holds an open
                                       hit
   strobe_cut_refuse           4       L1_LATENCY 30, WIN_LEN 5 with WIN_PRE 0, DEAD_TIME 1,
                                       streaming, an L1A and an R3 in every crossing and one
                                       pulse in every crossing, ready always high, and a cut at
                                       phase 1 to 5 every 3 to 6 crossings until every kind of
                                       request is refused twice or 2,000 cuts are taken (1,017
                                       at seed 235). Then regular strobes until the backlog
                                       drains, ``CMD.CLEAR``, and 600 crossings of the same
                                       load with no refusal. ``REFUSED`` is read after the cuts
                                       and after the clear
   strobe_bcr_cut              4       The traffic of strobe_cut_repeat with tracks, 0.2% noise
                                       and ``SKEW_A`` 1, and BCRs released in crossings of one
                                       and two cycles inserted by an extra strobe, in crossings
                                       cut to one, two and three cycles, in the first of two
                                       consecutive crossings of one cycle and in each of two
                                       consecutive crossings of two cycles. Each case is placed
                                       once so that the crossing before the first one made 0
                                       has BCID 3563 and once so that it has BCID 0.
                                       ``TIMING_STATUS`` to ``STROBE_ERR_CNT`` are read after
                                       each case, then ``CMD.CLEAR``
   refuse_sustained            4       The load of strobe_cut_refuse with a cut to one cycle
                                       every 3 to 12 crossings, drawn at random, for
                                       4,000 crossings, then regular strobes and a drain. Apart
                                       from the model, the events are checked for consecutive
                                       L1IDs from 0, the frames and packets for rising numbers
                                       with LOST exactly after a gap, and the frames and packets
                                       sent and lost against those numbered
   refuse_sustained_16         16      The same at full size
   refuse_dense                4       The same with a cut every 2 or 3 crossings, so that
                                       refused L1As merge into refused runs
   refuse_stall                4       refuse_dense with ``m_data_ready`` held low for 400
                                       crossings from the 1,000th, so that refused runs enter
                                       the descriptor queue at 112 entries or more and join
                                       busy runs
   refuse_stall_ecr            4       refuse_stall with ``ECR_RESET`` 0x6303bb and an ECR in
                                       every crossing of the stall, so that runs fill all 128
                                       entries, refused runs join the tail run anyway and
                                       ``RUN_LOST`` is set. Only events with L1ID_NA are
                                       checked apart from the model, for L1ID 0
   l1a_dense                   4       L1As in every crossing and every second crossing, window
                                       length 5 with WIN_PRE 0, 2 and 4, no-data windows from
                                       the first crossing after reset, records at 5% and 40%
                                       occupancy, ready always high, at random and held low,
                                       two resets. Both occupancies lie above the load the
                                       monitor is sized for, so ``HIST_LOST_CNT`` is unknown
                                       from the 5% records to the next reset
   ready_held                  4       ``m_data_ready`` held low for 6,000, 8,000 and 3,000
                                       crossings under 1 MHz L1As at the longest latency, busy
                                       events and runs, ``L1_STALE_CNT``
   derand_last_two             4       ``m_data_ready`` held low while 16 slotted and 104 busy
                                       L1As and 15 ECRs, each followed by an L1A, fill all 128
                                       descriptor entries, then single events let out. Two L1As
                                       with a free slot are demoted at 127 entries in use and
                                       join the tail run, one after an ECR is demoted at 127 and
                                       opens a run in the last entry, one at 124 keeps its slot,
                                       ``BUSY_EVENT_CNT`` read after each step
   run_lost                    4       130 L1As with ``m_data_ready`` low, then 24 ECRs each
                                       followed by two L1As, ``RUN_LOST`` and its clear
   busy_run_ecr                4       ``ECR_RESET`` 0x6303bb and ``m_data_ready`` held low
                                       while 120 L1As in consecutive crossings fill every slot
                                       and descriptor entry, then 17 ECRs each in a frame with
                                       an L1A and followed by a frame with an L1A. Every
                                       header 0 is checked against the L1ID its L1A took at
                                       release, or L1ID_NA with L1ID 0
   busy_ecr_na                 4       The stall of busy_run_ecr. A count of the descriptor
                                       entries made by the test from the stall alone
                                       gives the events with L1ID_NA and ``RUN_LOST``, and every
                                       header 0 and trailer must match it exactly
   busy_run_random             4       Four to six stalls of 150 to 700 crossings under random
                                       L1As and ECRs, one with an L1A in every crossing and an
                                       ECR in 90% of them, each followed by a release of one
                                       to four crossings or of 20 to 400, random ``ECR_RESET``
                                       (near the L1ID wrap at half the seeds), every header 0
                                       checked as in busy_run_ecr (two seeds)
   i2c_sda_hold                4       Writes of ``BUSY_THRESHOLD`` alone and with
                                       ``TP_BOARD_MASK``, reads of one and several words and the
                                       final reads, under traffic. A monitor on the pins
                                       requires every new value of ``o_sda_oe`` in port cycle
                                       F + 128 after the sampled SCL fall F, never with SCL
                                       high
   write_race                  4       I2C writes completing one cycle before, in and one cycle
                                       after the cycle of a fast-command write, to the same
                                       register and to another one, the shadow read back
   hist_swap                   4       Swaps under noise, tracks, L1As and test pulses fed back
                                       through the cable model, a swap waiting for the release,
                                       a reset a few cycles after a release, the frozen banks
                                       read under noise and tracks and compared
   scan_corners                4       A plain swap and a second request while it is armed,
                                       taken at a natural wrap, a request in the drain after S
                                       waiting over a BCR boundary, L1As with T = S-1, S and
                                       S+1, a release under a storm of every channel in every
                                       crossing, the waiting swap taken at a BCR boundary, the
                                       fine-time words of the storm bank against the lost count
   smoke_random_start          4       Smoke from a random initial state of ``ctc_top``
   random_main_random_start    4       random_main from a random initial state
   reset_traffic_random_start  4       reset_traffic from a random initial state
   trig_latency                16      Random coarse and fine offsets, dense tracks, K of every
                                       primitive
   zero_loss                   16      20,000 events at 1 MHz with 2% occupancy and ready every
                                       other cycle
   cal_align                   16      Alignment target (section 4)
   phase_scan                  4       Phase-scan target (section 4)
   bcr_place                   4       BCR placement by the BCID histogram (section 4)
   coinc_features              16      Aligned channels, 2% noise and tracks, road widths 0, 1
                                       and 2 in turn, each with 48 directed crossings: 1 to 7
                                       straight tracks, two tracks whose roads touch, strips
                                       16 to 47 of every layer hit and every channel hit, the
                                       last two read by L1As
   trunc_windows               16      Crossings of 33, 64 and 256 hits each read by L1As with
                                       the crossing at window position 0, WIN_PRE and
                                       WIN_LEN - 1, under windows of 5/2, 4/3, 3/0 and 1/0
                                       (length/pre), one channel hit in ten crossings in a row
                                       so that its queue drops hits, a merged double pulse
   window_sweep                4       Each of the 15 legal WIN_LEN and WIN_PRE pairs committed
                                       in turn with L1_LATENCY 16 or random up to 80, 2% noise,
                                       L1As at 1 in 8 crossings and in pairs one or two
                                       crossings apart, every coarse offset and PHASE 39
   ==========================  ======  ========================================================

The streaming tests are given in section 5.3, the failover tests in section
9.2 and the noise monitor tests in section 10.2.

3 Coverage
==========

3.1 Line and branch coverage
----------------------------

``make coverage`` builds the testbenches of the tests of the coverage list
``dv/coverage.list`` a second time with the coverage of the open simulator
and runs those tests again. The simulator's coverage tool merges the data of
the passing runs and prints the totals of each coverage type. Line coverage
counts blocks of statements and else-if arms, and branch coverage counts if
and else arms, case items and both sides of every conditional operator. A
module is counted once for each parameter setting and each place in the
hierarchy of a testbench, so a module that a unit testbench and the top level
both hold is counted twice, and only the testbenches of the listed tests are
counted. Line and branch coverage of the RTL must each reach 90%. The
target also fails when a listed test fails, when the totals hold a design
unit that is no RTL module and when no passing run builds one of the RTL
files.

The testbenches, checkers, macro models and the simulator's own ``std``
package are left out of the line and branch count by the plan step of
``make coverage``, and their covergroups still count. RTL that no test can
reach is waived in the RTL itself, between ``verilator coverage_off`` and
``verilator coverage_on`` comments under a comment that gives the reason. A
waived arm is not built, so a test that starts to reach it is not seen. The
waived RTL is given in the following table.

.. table:: Waived RTL

   =========================  ===================================  ====================================
   Module                     Code                                 Reason
   =========================  ===================================  ====================================
   ``ctc_scanmon``,           Function ``clog2``                   Runs only during elaboration
   ``ctc_scanmon_engine``
   ``ctc_pack``               Default items of the state case and  The state register holds only its
                              the word case                        six named states after reset
   ``ctc_scanmon``            Default item of the read state case  Only three named states after reset
   ``ctc_deskew_compact``     Both arms of ``item < GROUP``        The record has 32 slots, as many as
                                                                   a group has channels, so the else
                                                                   arm is never taken
   ``ctc_cfg_commit``         Both sides of the four commit-due    The commit delays are constants,
                              selections                           so one side of each is never taken
   =========================  ===================================  ====================================

The two default items of ``ctc_pack`` are waived by the plan step, which
finds them by their text, until the packer carries its own comments.

The coverage list ``dv/coverage.list`` holds the tests that ``make coverage``
runs, longest first, and the builds start in the order of their first runs.
The three builds of the longest runs (the top level, the configuration unit
and the deskew unit) are compiled before any other starts, so they have
every job slot, and each build starts its own runs as soon as it is done.
The deskew, test-pulse and timing testbenches are compiled without
optimization, because their builds take far longer than their runs. The
simulator of the coverage build copies the body of a task into each of its
calls, so the timing testbench encodes frames by a table and the
configuration testbench clocks the bits of its I2C master in one process,
which keeps their builds to about a minute each.

The list holds the unit, wrapper and proof-harness tests of every build
that hits a line or branch point that no other build of the list hits, each
build with all its tests but those named below, and the 4-board top-level
tests derand_full, window_sweep,
stream_lost_slots, failover_target, noise_smoke, noise_mask_pulse, r3_l1a,
r3_lost, r3_records, strobe_cut_single, strobe_cut_refuse, strobe_bcr_cut and
busy_run_ecr. The coverage build runs a top-level test about ten
times as long as the simulator, so the top-level tests are chosen for the
units that no unit test holds (the top level itself, the scan monitor's
wiring, the streaming path from frame to packer, both command inputs, the
regional readout path) and for points of the derandomizer, the failover and
the noise monitor that the unit tests miss. The figures of the whole list
are those of ``make coverage`` in the README.

The tests of the lists that the coverage list leaves out are the following,
with their reasons. Their points are not counted.

* model_selfcheck checks the reference model alone and holds no RTL.
* derand_refused_ecr builds the derandomizer and the packer in a
  testbench of its own, whose module copies the merge counts apart from
  those of the other builds, so its run adds new points rather than hits
  of the lines the derandomizer's testbench counts.
* cfg_seed2, cfg_seed3, cfg_boards2 and cfg_boards16 repeat the scenarios
  of cfg_seed1 at other seeds and sizes, and fv_automask_cfg and
  fv_automask_cfg_boards16 repeat them with the automatic-mask checker.
* match_wrap, match_stream_wrap and match_r3_wrap run 66,000 crossings each,
  over ten minutes in the coverage build.
* The short-reset tests of the matcher and level-1 buffer (l1buf_short_resets,
  l1buf_short_resets_macro, match_short_resets, match_short_resets_random,
  match_short_resets_derand, match_r3_short_resets and
  match_r3_short_resets_default) and the matcher's regional readout tests
  match_r3_every_default, match_r3_every_window1, match_r3_every_w4_pre3,
  match_r3_every_w5_pre0_min, match_r3_every_w5_pre4_max and
  fv_noise_random_boards16 each need a build of their own, and the builds
  bound the wall time of the coverage part.
* match_r3_every_random and match_r3_joint fail in the coverage build
  (KI-69).
* The builds of the following tests hit no line or branch point that the
  listed builds miss, as measured by ``make coverage`` runs with and without
  them, and each costs up to a minute of compilation: match_random,
  match_window1, match_default_window, match_early_records, match_stalls,
  match_two_apart_overlap, match_every_w5_pre0_min, match_every_w5_pre4_max,
  match_every_w5_derand, match_every_w5_pre4_derand, match_stream_alone,
  match_stream_short, match_stream_stalls, match_stream_short_derand,
  match_stream_every_w5_pre0_min, match_stream_every_w5_pre4_max,
  match_stream_every_w5_pre4_derand, match_r3_alone, l1buf_random_early,
  scanmon_same_cycle, scanmon_rec_first, the 4-board noise unit tests
  (noise_unit_*), fv_relq_random and fv_relq_delays, and the derandomizer's
  proof-harness tests (fv_derand_* and fv_pack_ready).
* timing_saturate, timing_fo_saturate and timing_stream_bcr (over a million
  cycles each, 3 to 14 minutes in the coverage build) and the top-level tests
  l1_upset, random_main, noise_bcr, noise_threshold_edge, r3_write_pause and
  r3_mask0 (2 to 5 minutes each) hit no line or branch point that the listed
  tests miss, as measured by ``make coverage`` runs with and without them.
  timing_r3_saturate saturates the regional readout counters in the same
  way and was not run in the coverage build.
* The other top-level tests take 15 minutes or more each in the coverage
  build, or repeat the cases of a listed test at another seed or setting.
  Every one of them runs in the simulator in ``make test``, which judges
  their cover-point bins (section 3.2).

``COV_ONLY="name ..."`` runs other tests of the lists instead of the
coverage list, for example to measure one test. Its figures are not
compared with the minimum.

3.2 Cover points
----------------

The covergroups of ``dv/tb/ctc_coverage.svh`` hold the cover points of the
following table. Every top-level test prints the bins it missed, and
``make test`` fails unless each bin is hit by at least one passing test of
the whole list. ``make coverage`` also reports the bins that its own runs
hit, without judging them.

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
   Event size                   no data word, 4 to 10, 11 to 40, over 40 words
   Primitive candidates         0 to 4, crossed with road width 0 to 2
   Primitive overflow           0 and 1
   Swap request                 Armed, ignored while another is armed
   ``SWAP_PENDING`` read        0 while a plain request is armed, 1 while the
                                frozen bank is valid, 1 during a sweep, 1 after
                                a request in the drain after S
   Swap taken                   At a natural wrap, at a BCR boundary
   Release and sweep            Release taken, sweep under traffic
   Lost increments              ``HIST_LOST_CNT`` equal to the increments
                                missing from the frozen bank
   Three-bunch split            T = S-1 (old bank), T = S and T = S+1 (new bank)
   ===========================  ==================================================

The failover bins of section 9.3 belong to the same covergroup file and are
named on the same ``BINS missed`` line.

The covergroups are counted only in the coverage build of ``make coverage``.
The testbench therefore also counts every bin itself, in every simulator,
and prints at the end of each test one ``BINS`` line per cover point with
its sample counts and a ``BINS missed`` line that names each bin without a
sample. Event bins are sampled on events that the scoreboard has compared,
and primitive bins on the model's primitives, each of which is compared
when it leaves the block.

Every bin is reached by a top-level test, and each bin named in the
following table is reached by a test that fails when it is not reached.
The table was read from the ``BINS`` lines of ``python3 scripts/run_tests.py
--list dv/tb/tests.list --only "coinc_features trunc_windows window_sweep
derand_full l1_upset"``.

.. table:: Bins and the tests that reach them

   ===============================  ========================  ===============================
   Bins                             Test                      Check in the test
   ===============================  ========================  ===============================
   Carry 0, 1, 2                    window_sweep              Each carry sampled
   Coarse offset 0 to 15            window_sweep              Each offset sampled
   Pushed, merged                   trunc_windows             Merged hit sampled
   Dropped, event OVERFLOW 1        trunc_windows             Hit dropped, OVERFLOW event
   Event TRUNC 1, over 40 words     trunc_windows             Each size at each position
   BUSY 1, window length 0,         derand_full               Busy events seen
   no data word
   Run form 1                       derand_full               Run-form events seen
   BCID_NA 1, NODATA 1              window_sweep              Each flag sampled
   SBE 1                            l1_upset                  Corrected words read
   Window length 1 to 5             window_sweep              Each length and WIN_PRE seen
   Candidates 0 to 4 crossed with   coinc_features            Each pair sampled
   road width 0 to 2
   Primitive overflow 1             coinc_features            Overflow at each width
   ===============================  ========================  ===============================

The bins of value 0 of every event flag, and events of 4 to 40 words, are
reached by every test with L1As.

The feature tests print ``FEATURE`` lines with what they reached. Their
figures and wall times in the ``make test`` stage of one clean ``.ci/run``,
which runs eight tests at a time, are given in the following table.

.. table:: Features reached

   ===============  ===============================================================  =========
   Test             Result                                                           Wall time
   ===============  ===============================================================  =========
   coinc_features   14 primitives with overflow at each road width, 12 of 12         55 s
                    crossings of 5 to 7 tracks with overflow, 16 of 16 touching
                    pairs at each width giving both candidates, 4 events with a
                    256-hit crossing, 29,002 primitives compared
   trunc_windows    24 events with TRUNC, a block of 33, 64 and 256 hits at each     60 s
                    of positions 0, WIN_PRE and WIN_LEN - 1 of all four windows, 3
                    hits dropped and one event with OVERFLOW
   window_sweep     870 events, 41 to 66 per setting, at least 5 pairs two           27 s
                    crossings apart per setting and at least 5 one apart at
                    lengths 1 and 2, every carry and coarse offset
   ===============  ===============================================================  =========

The scan-monitor points are sampled from the model's swap, release and
three-bunch events and from ``SCAN_STATUS`` reads that matched the
specification. The simulator of ``make test`` keeps no coverage, so
scan_corners also fails when one of its points was not reached.

Upsets and status registers have no covergroup yet. The tests that reach
each of their features are given in the following table.

.. table:: Features reached by directed tests

   =============================================  ===============================
   Feature                                        Tests
   =============================================  ===============================
   Fine-time, BCID and three-bunch banks read     hist_swap, phase_scan, bcr_place
   Swap at a BCR boundary and at a natural one    hist_swap, bcr_place
   Swap waiting for the release and the sweep     hist_swap, scan_corners
   Swap ignored while another is armed            scan_corners
   Fine-time increments lost under overload       scan_corners
   Reset a few cycles after a release             hist_swap
   Test pulses through the cable model            hist_swap, cal_align
   Level-1 single and double errors, re-reads     l1_upset
   Scrub of an active copy, refused commit        cfg_upset
   Missing and early strobes                      strobe_error, strobe_l1a
   Windows over a strobe at a wrong phase         strobe_l1a
   Crossings cut short, decisions of cut          strobe_cut_repeat,
   crossings, requests in arrival order           strobe_cut_single,
                                                  strobe_phases
   Requests refused under dense cuts, their       strobe_cut_refuse,
   outcomes, ``REFUSED`` and its clear            refuse_sustained
   BCR released in a crossing cut short or        strobe_bcr_cut
   inserted, the orbit check at the wrap and
   past it
   L1As in every crossing, matcher queue          l1a_dense
   Demotion at 127 or 128 entries, busy runs      derand_last_two,
                                                  stream_lost_limit
   L1ID_NA runs, L1IDs over many ECRs in a stall  busy_run_ecr, busy_run_random,
                                                  busy_ecr_na
   ``L1_STALE_CNT``                               every test (final reads),
                                                  ready_held
   ``RUN_LOST`` and its clear                     run_lost
   More than 15 ECRs in one stall, L1ID_NA        derand_ecr_stall,
                                                  derand_ecr_stall_macros
   Refused L1As out of sequence behind 16         derand_refused_ecr
   admitted requests, follow-on runs, L1ID_NA
   L1As, R3s and stream requests that become the  derand_held_due
   oldest undecided request in their own phase
   cycle, behind runs of one-cycle crossings
   I2C and fast-command write on one address      write_race
   I2C START after reset in each bus state        i2c_reset_states
   SDA hold and valid time after SCL falls        i2c_sda_hold
   ``READOUT_STATUS``, ``TP_STATUS``, ``BCID``,   every test (final reads)
   ``XING`` and ``HIST_LOST_CNT`` reads
   =============================================  ===============================

4 Customer Corner Cases and Targets
===================================

The customer's corner cases map to tests as follows.

.. table:: Corner cases

   ===============================================  =================================
   Corner case                                      Test
   ===============================================  =================================
   Corrected time exactly on a crossing boundary    boundary_wrap
   Assigned crossing past BCID 3563                 boundary_wrap
   L1A while the derandomizer is full               derand_full, run_lost
   Global phase change under traffic                phase_change, phase_scan
   Event-counter rollover at 2^24                   evcnt_rollover
   Single-bit upset in the level-1 SRAM             l1_upset
   Single-bit upset in a configuration triplet      cfg_upset
   ===============================================  =================================

The targets are measured as follows.

* Alignment. Each board in turn fires three test pulses with a random board
  delay (0 to 7 crossings and 0 to 39 bins), the pulse driver feeds them to
  the board's channels through a random cable and flight time of 104 to 186
  bins, and an L1A with a five-crossing window reads them back. The
  testbench's calibration software takes the median arrival of each
  channel, writes the fine and coarse offsets through I2C and commits them
  at a BCR boundary. Physics-like pulses (the same cable model plus 0 to 3
  bins of jitter) then read back through L1As must sit within 4 bins of
  bin 20 of the triggered crossing.
* Phase scan. The channels are aligned, every arrival is shifted by a random
  16 bins or less, and ``PHASE`` is stepped from 0 to 39. Each point is
  committed with a swap at one BCR boundary and gets 1,000 L1As two
  crossings apart with a track in every triggered bunch. The frozen
  three-bunch counters give the ratio of T hits to T-1, T and T+1 hits, and
  the phase where it falls through half height gives the shift.
* BCR placement. Tracks fill a random set of bunch trains of the machine
  orbit, and the machine's BCR is sent with a random offset. One orbit of
  the BCID histogram of a random board is read whole, and its correlation
  with the train pattern gives the offset.
* Swap under traffic. Four banks in a row are read, and per channel their
  sum must equal the model's count of entries removed since ``HIST_READY``.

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
   Alignment              99% of channels within 4 bins       cal_align
                          (2.5 ns) of the common target
   Phase scan             Injected shift found within 2 bins  phase_scan
   BCR placement          Injected offset found exactly       bcr_place
   Swap under traffic     Every entry in exactly one bank     hist_swap
   =====================  ==================================  ===================

The figures and wall times of trig_latency and zero_loss in the ``make
test`` stage of one clean ``.ci/run``, which runs eight tests at a time, are
given in the following table.

.. table:: Measured targets

   =================  ==============================================  ===========
   Test               Result                                          Wall time
   =================  ==============================================  ===========
   trig_latency       K = 24 cycles for all 5,622 primitives          20 s
   zero_loss          20,000 events, 0 lost, 0 busy (8.25 M cycles)   1,200 s
   =================  ==============================================  ===========

The figures and wall times of cal_align, phase_scan, bcr_place and
hist_swap in the same ``make test`` stage are given in the following table.

.. table:: Measured scan targets

   =================  ==============================================  ===========
   Test               Result                                          Wall time
   =================  ==============================================  ===========
   cal_align          256 of 256 channels within 4 bins, 0 misses     151 s
                      (16 boards)
   phase_scan         Shift -10 bins injected, -9.4 found             185 s
   bcr_place          Offset 2468 injected, 2468 found                272 s
   hist_swap          433,899 entries of 18 channels over four        509 s
                      banks, each counted exactly once
   =================  ==============================================  ===========

5 Streaming
===========

5.1 Model
---------

The model tiles the crossings it steps into frames by the BCID of each
crossing and the ``STREAM_EN`` in force in it, so a BCR at a wrong count or
a commit ends a frame where the block must. A frame closed at crossing L is
released in L+13 with the next frame number. The model takes one slot
decision per cycle in arrival order, each request once it is due, which is
(r, 2) for a stream request and (r, 9) for an L1A in crossings of full
length, so a stream request goes ahead of the L1A of its crossing. After a
strobe at a wrong phase it follows the block's phase counter, so a request
whose crossing ended before its decision phase is decided once the next
crossing has started and the request has arrived.

A stream decision applies the three slot conditions with counts taken from
the readout monitor. A slot, and a frame's hold on one, is released for
decisions two cycles or more after its trailer transfer. A request stops
waiting two cycles after its header 0 transfer, and a busy L1A counts until
the header 0 of its own busy event, whether it left alone or in a run. A
lost frame still reads its records, so a corrected or double-error record
of a lost frame is counted. The next frame that takes a slot carries LOST.
The model keeps the values of ``STREAM_LOST_CNT`` and of the frame counter
with the cycle each was set, and a read taken while streaming runs must
return a value held in the cycles of the read or the ten before it.

The model self-check (``tb_model``) holds hand-worked streaming cases: the
frame words of the first frame after a commit, a frame lost at the frame
slot cap and the LOST flag on the next one, a frame of two crossings ended
by a BCR, a frame lost at 112 waiting requests with a slot free, a frame and
an L1A released in one crossing, and the clamp of ``STREAM_SLOTS``.

5.2 Word rate
-------------

With ``m_data_ready`` high, ``m_data_valid`` must not drop while an event or
frame is due. The oldest expected event or frame is due from the later of
two cycles: (r+3, 5), where r is its release crossing, and the cycle after
the previous trailer. Once its header 0 has left it is due until its
trailer. The first cycle bounds the time by which the last record of a
request is written. The matcher's queue holds at most 3 requests (section
8.3 of the specification), so at most 16 reads (12 ahead of it and 6 of its
own) are issued from (r, 1), with one refused read per crossing, 3 cycles of
buffer latency and 1 cycle of wait, which ends by (r+3, 4). Every drop is
printed as a ``DROP`` line with its cycle and the event or frame that was
due.

5.3 Tests
---------

The streaming tests are given in the following table. Each one compares
every frame and event with the model, and ends with streaming off and the
counters read in a quiet state.

.. table:: Streaming tests

   ===================  ======  ===========================================================
   Test                 Boards  Content
   ===================  ======  ===========================================================
   stream_basic         4       Streaming alone for 4,000 crossings with random latency,
                                window, road width, phase, dead time, frame slots and
                                occupancy, ready every other cycle or always
   stream_l1a           4       Streaming with Poisson L1As at 1 MHz for 5,000 crossings,
                                random knobs and frame slots
   stream_backpressure  4       Streaming and L1As at 2 MHz, 3% occupancy, ready at
                                random at 25% to 90% in 500-crossing steps
   stream_reset         4       Two resets under streaming and L1As, an I2C read begun in
                                the first cycle after each, the stream registers and the
                                frame number read back at their reset values
   stream_enable        4       ``STREAM_EN`` set and cleared eight times under L1As at
                                BCR and natural boundaries, by fast command and I2C, with
                                random ``STREAM_SLOTS``
   stream_bcr           4       24 BCRs at a wrong count placed at each position of a
                                frame, so frames of 1 to 4 crossings
   stream_ecr           4       30 ECRs under streaming and L1As, some in the frame of an
                                L1A, with a random ``ECR_RESET``
   stream_strobe        4       Four missing and four wrong-phase strobes while
                                streaming, half of them with hits left open in frames
   stream_trunc         4       Crossings of 33 and 64 hits at each frame position, one
                                of each size also read by an L1A
   stream_dbe           4       Double flips in the level-1 storage, some with a single
                                flip in another word, and single flips, in records that
                                only frames read
   stream_lost_slots    4       5% occupancy, ready 20% of cycles, ``STREAM_SLOTS`` 2, 0
                                and 16 in turn, lost frames at the cap, ``CMD.CLEAR``
                                with streaming off while a LOST flag waits, which the
                                first frame after it must still carry
   stream_lost_limit    4       ``STREAM_SLOTS`` 16, L1As every second crossing with
                                ready held low until 200 requests wait and a busy run
                                forms, then 8 ECRs that each open a run. Events are then
                                let out one at a time while L1As go on at random gaps,
                                so each freed slot takes an L1A that enters as a single
                                event or is demoted at 127 or 128 entries in use, and
                                frames are lost at the 112-request limit with slots
                                free. All 128 entries and a demotion must be reached.
   stream_word_rate     16      Word-rate check over 6,000 crossings of streaming and
                                1 MHz L1As, ready always high
   stream_target_full   16      Target, serializer at one word per cycle (section 5.5)
   stream_target_half   16      Target, serializer at one word per two cycles (section 5.5)
   stream_slots_commit  16      Ready every other cycle until 8 frames hold slots, then the
                                serializer stopped and ``STREAM_SLOTS`` committed from 8
                                to 2, so the held frames keep their slots and new frames
                                are lost until fewer than 2 hold slots, then a commit to
                                16 and 4,000 crossings at the same rate with 1 MHz L1As,
                                where busy events occur
   stream_lost_clear    4       ``STREAM_SLOTS`` 1 and the serializer stopped until frames
                                are lost, ``CMD.CLEAR`` by fast command 1 to 3 crossings
                                after a lost frame, so the next frame takes a slot and
                                carries LOST while ``STREAM_LOST`` and ``STREAM_LOST_CNT``
                                read 0, then a second clear with no loss, after which
                                the next frame carries no LOST, three times
   stream_bcr_short     4       BCRs released in the three crossings after a full frame,
                                60 times in a row, so frames of 4, 1, 1 and 1 crossings,
                                with L1As in every crossing at ``L1_LATENCY`` 16 and
                                ``WIN_LEN`` 5 (``WIN_PRE`` 0, then 4), and the word-rate
                                check
   stream_strobe_cut    4       A strobe at phase 2 of a crossing r that releases a stream
                                request and an L1A, with every slot held and one trailer
                                let through in (r, 0) or (r, 1), so the frame's decision
                                in (r+1, 0) sees the freed slot or misses it, eight times
                                with a frame or an event at the head of the queue, and
                                from the fifth time a second trailer in (r+2, 5) that
                                only the L1A's decision can see
   ===================  ======  ===========================================================

5.4 Cover points
----------------

The streaming cover points are sampled from the model's stream decisions,
whose frames and counters are then compared, and from frames that the
scoreboard has compared. Each test prints a ``COVERAGE stream`` line with
the count of every bin and a ``BINS stream missed`` line. The bins and the
tests that fail when they miss them are given in the following table.

.. table:: Streaming bins

   ===============================  ==================  ==============================
   Bin                              Test                Check in the test
   ===============================  ==================  ==============================
   Frame lost at the frame-slot     stream_lost_slots   Bin sampled
   cap
   Frame lost at 112 waiting        stream_lost_limit   Bin sampled
   requests
   Frame with LOST                  stream_lost_slots,  Flag seen in a compared frame
                                    stream_lost_limit
   Frame of 1, 2 and 3 crossings    stream_bcr          Each length sampled
   Frame with a truncated record    stream_trunc        Two blocks at each position
   Frame with a double-error        stream_dbe          One block at each position
   record
   Stream request and L1A released  stream_l1a          Bin sampled
   in one crossing
   ``STREAM_SLOTS`` 0 and 16        stream_lost_slots   Both sampled
   ===============================  ==================  ==============================

5.5 Targets
-----------

The streaming targets run 16 boards at 2% occupancy with Poisson L1As at
1 MHz and a 2-crossing minimum spacing, default ``STREAM_SLOTS``, for at least
20,000 crossings of streaming, and every frame and event is compared with
the model. With the serializer taking one word per cycle no frame may be
lost and no event may be busy, and the word-rate check runs. With one word
every two cycles frames are lost, each counted and flagged as the model
predicts, and no event may be busy. Each test prints one ``TARGET`` line
with the crossings streamed, the frames and events compared, the lost
frames, the busy events and the most slots that frames held.

The figures and wall times of the ``make test`` stage of one clean
``.ci/run``, which runs eight tests at a time, are given in the following
table.

.. table:: Measured streaming targets

   ==================  ===========================================================  =========
   Test                Result                                                       Wall time
   ==================  ===========================================================  =========
   stream_target_full  21,971 crossings, 5,493 frames and 563 events compared, 0    94 s
                       frames lost, 0 busy events, at most 3 slots held by frames,
                       no drop of ``m_data_valid`` in 161,568 cycles with a word
                       due
   stream_target_half  21,971 crossings, 3,487 frames and 542 events compared,      104 s
                       2,006 frames lost (all at the frame-slot cap) and counted,
                       1,719 frames carrying LOST, 0 busy events, at most 8 slots
                       held by frames
   ==================  ===========================================================  =========

The directed streaming tests of the same run reached the features of the
following table.

.. table:: Streaming features reached

   ==================  ==============================================================
   Test                Result
   ==================  ==============================================================
   stream_trunc        Two truncated blocks at each of the four frame positions
   stream_dbe          40 double-error and 46 corrected records read by frames,
                       double-error blocks at positions 0 to 3: 8, 12, 15 and 5
   stream_lost_slots   3,080 frames lost (2,577 at the cap, 503 with no slot free),
                       854 frames carrying LOST, 113 busy events, at most 16 slots
                       held by frames
   stream_lost_limit   77 frames lost at the 112-request limit, 276 busy events, 23
                       L1As demoted, 159 run members, 128 entries in use at most
   stream_word_rate    2,941 frames and 287 events, 85,734 cycles with a word due, no
                       drop
   stream_strobe       Four missing and four wrong-phase strobes, frames holding
                       void records and hits left open compared
   ==================  ==============================================================

6 Drift Tracking
================

6.1 Environment
---------------

The model follows section 16 of the specification at the crossing and cycle
level of the rest of the model. It decides every gap pulse in its crossing G,
forms the gap strobes compared on ``m_tp_samples``, takes the tracker's
samples from its own record closes, applies the void rules, accumulates and
decides per channel, and applies the waiting moves at the boundary that
takes them. Its channel offsets therefore move when it predicts, and every
record, event, primitive and histogram the scoreboard compares afterwards
is checked against the moved offsets. The drift registers are compared with
the value history of the model, so a read passes only with a value the
model held during the transaction.

The hit generator gives every board a drift in bins on top of each
channel's cable and flight time. A test sets it at any time, and it moves
every later pulse of the board, physics hits and test-pulse strobes fed
back from ``m_tp_samples`` alike. The alignment of a channel is its arrival
time with the board drift, plus its offsets in the model, against the common
time of the calibration (bin 20 of crossing k0 after the bunch). The gap
delays of the tests are chosen equal on every board, so that the error the
tracker measures equals this alignment and tracking holds the calibration.

6.2 Tests
---------

The drift-tracking tests are given in the following table. Every test fails
when the event it names is not reached, as counted by the model, and reads
the drift registers, offsets and net moves it touches against the model.

.. table:: Drift-tracking tests

   ===================  ======  ===========================================================
   Test                 Boards  Content
   ===================  ======  ===========================================================
   drift_random         4       Tracking for 24 orbits under 2% noise, tracks, L1As, BCRs
                                and frame errors, with random D, target, averaging,
                                threshold, capture, GAP_BCID and period, boards drifting
                                a bin at a time within 6 bins, commits of the drift
                                settings, TP_DELAY and PHASE, and GAP_BCID past its
                                limit for two orbits (two seeds)
   drift_reset          4       A reset with moves waiting and one during a measurement,
                                under traffic, tracking off after each until a new
                                enabling commit, then moves again
   drift_reset_access   4       An I2C read of the drift registers in the first cycle
                                after a reset that followed applied moves, then tracking
                                set up again by I2C
   drift_commit_meet    4       A channel written and committed at the boundary of its
                                move (move dropped), a commit of another register at a
                                boundary with moves, and an I2C write completing after
                                (B, 0) of a move, which lands after the move
   drift_sw_pending     4       A channel written without a commit while moves are due,
                                its moves dropped at two boundaries, then moves on the
                                committed value
   drift_coarse_limits  4       Channels at offsets 0 and 639 with moves out of the range
                                (refused, ``MOVE_REFUSED``), and at offsets 39 and 40 with
                                moves across the coarse step
   drift_phase_tpdelay  4       PHASE committed to 13 while tracking, offsets unchanged
                                over three pulses, then a drift step tracked under it.
                                TP_DELAY, TP_BOARD_MASK and TP_WIDTH committed while
                                tracking: the latched mask stays, so a board outside it
                                keeps its offsets while drifting and a board that left
                                the new mask is still tracked. Test pulses after the
                                change use the new values
   drift_mask_noise     4       A board outside the latched mask with a noise pulse 2
                                bins from the target on every channel in every pulse,
                                which must not move it. Noise on the tracked boards in
                                the other measured crossings, just after them and ahead
                                of the gap hit outside the capture, so that
                                ``DRIFT_REJ_CNT`` counts as the model does
   drift_gap_late       4       GAP_BCID one crossing past its limit and at its limit for
                                D = 20 (the measurement bound, with moves ready 10 cycles
                                before the boundary that takes them), D = 31 and D = 10
                                (the bound on the pulse's hits). A TP released in the
                                crossing of a skipped pulse fires
   drift_cal_meet       4       A CAL whose busy window ends in G and one ending in G-1, a
                                TP in G-1, a CAL in G, a TP and a CAL in G, a TP in G+10
                                and one in G+11
   drift_strobe         4       Missing strobes in G+D-21, G+D-22, G+D+5 and G+D+6, and
                                wrong-phase strobes making crossings G+D, G+D+6, G+D-22
                                and G+D-23 irregular with the one after each, so pulses
                                void at both edges of the window and clean just outside
                                it, with a move due in each pulse. A wrong-phase strobe
                                in (G, 1), which leaves G without a decision, and one in
                                (G, 2), which voids the pulse just fired
   drift_upset          4       A single flip in one active copy of a channel register
                                whose move is waiting, in (B, 0) + 2, (B, 0) + 1,
                                (B, 0) - 3 and (B, 0) + 3, on a fine and a coarse bit,
                                in each of the three copies. Copy A must take the move
                                at the end of (B, 0) + 2 and not before, and the
                                repair counts once in ``SCRUB_CNT``
   drift_gap_upset      4       Tracking with one board outside the gap mask, a random
                                gap width and L1As under noise and tracks. Six single
                                flips per orbit over ten orbits, in a random copy of the
                                latched gap settings, with every bit flipped at least
                                once: far from the pulse, in the three crossings before
                                (G, 1), in (G, 1) or (G, 2), between the decision and the
                                rise, while the strobe is high and during the
                                measurement. Each flip must show in its copy alone and
                                be gone one cycle later, every output must match the
                                model, and ``SCRUB_CNT`` must not count the repairs
   drift_target         16      Drift target, tracking on (section 6.3)
   drift_target_off     16      The same drift with tracking off (section 6.3)
   drift_phase_scan     4       Phase-scan target with tracking on (section 6.3)
   ===================  ======  ===========================================================

6.3 Targets
-----------

The drift target takes one calibration pass as the alignment target does
(section 4), at k0 = 6 and with the offsets written by fast command, and
then enables tracking with D = 10, target 20,
``DRIFT_AVG`` 2, threshold 1, capture 4, a gap pulse in every orbit and
0.1% noise. Every board drifts one bin at a time to its amplitude, holds it
for three orbits and returns halfway. A quarter of the boards go to +6 bins,
a quarter to -6 bins and the rest to a random amplitude within 6 bins. A
board steps at most once every four orbits, which is four tracking periods.
Once per orbit, after the moves of the last pulse, the alignment of every
channel is checked. From the first check with 99% of the channels within
4 bins on, every check must hold 99% of the channels within 4 bins
(2.5 ns). Every miss is printed as a ``DRIFT MISS`` line with the check,
the channel and the error, and the test prints one ``DRIFT TARGET`` line
with the checks, channels, worst error, the fraction over all checks and the
lowest fraction of one check. An L1A reads the measured crossings of every
pulse, and the offsets and net moves of four channels at a time are read
back throughout the run.

drift_target_off runs the same drift with tracking off and fails unless
some check finds more than 1% of the channels outside 4 bins, so the
target test can fail.

The phase-scan target is met again with tracking on. Every board drifts 3
bins late, which would take the scan past its target, and tracking (capture
15) takes it out before the scan. The injected shift is the beam's own phase
and moves the physics tracks only, not the test pulses. Each point is
committed with its swap at a natural boundary, so that every orbit of the
scan holds a gap pulse under a new ``PHASE``. The shift must be found within
2 bins, as in section 4.

The targets are given in the following table.

.. table:: Drift targets

   =================  ========================================  ================
   Target             Figure                                    Test
   =================  ========================================  ================
   Drift alignment    99% of channels within 4 bins (2.5 ns)    drift_target
                      at every check after the first
                      convergence
   Drift without      More than 1% of channels outside 4 bins   drift_target_off
   tracking           at some check
   Phase scan         Injected shift found within 2 bins        drift_phase_scan
   =================  ========================================  ================

The figures and wall times of the ``make test`` stage of one clean
``.ci/run``, which runs eight tests at a time, are given in the following
table.

.. table:: Measured drift targets

   ================  ==============================================  =========
   Test              Result                                          Wall time
   ================  ==============================================  =========
   drift_target      53 checks of 256 channels, every check 100%     373 s
                     within 4 bins, worst error 2 bins, 1,662 moves
                     applied, boards drifting up to 6 bins
                     (2.24 M cycles)
   drift_target_off  52 checks, 83.9% within 4 bins over all         321 s
                     checks, 43.8% at the worst check, worst error
                     6 bins, no move
   drift_phase_scan  Shift 13 bins injected, 13.5 found, 164 gap     239 s
                     pulses and 10,486 samples during the scan
   ================  ==============================================  =========

The directed drift tests of the same run reached the features of the
following table.

.. table:: Drift features reached

   ===================  ==========================================================
   Test                 Result
   ===================  ==========================================================
   drift_phase_tpdelay  128 moves applied around a PHASE and a TP change, no
                        offset moved by either, untracked board kept
   drift_mask_noise     160 noise pulses near the target on the untracked board,
                        none taken, 161 entries rejected as the model counted
   drift_gap_late       Late pulses skipped at D = 20, 31 and 10, pulses at each
                        limit fired, 16 moves of the pulse at the D = 20 limit
                        applied at the next boundary
   drift_cal_meet       2 gap pulses skipped while busy, 4 requests ignored in a
                        gap pulse's window, 5 gap pulses fired
   drift_upset          Six copy flips of one channel register around its move,
                        96 moves applied
   drift_strobe         Void and clean pulses at both edges of the strobe window.
                        After a wrong-phase strobe in (G, 2) the gap strobe is
                        left open, as section 2.1 of the specification states
   ===================  ==========================================================

6.4 Limits
----------

The alignment of the drift target is computed from the model's offsets.
The block's offsets are compared with them through the L1A that reads the
measured crossings of every pulse, which carries 32 hits of a crossing and
the map of the others, and through the I2C reads of four channels at a
time, which cover every channel about twice over the run. A check therefore
does not read every channel of the block at that check.

Reading one frozen bank of the phase scan over I2C takes several
orbits, so each point of drift_phase_scan spans several orbits and holds a
gap pulse in each.

drift_gap_upset compares the latched gap settings with the model only by
their count of ones before each flip, because the testbench does not know
the bit layout of the copies. Every output is still compared with the model
exactly. Each test runs at one seed, drift_random at two.

7 Proofs
========

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` at four boards,
with record contents left free, on the job slots of make (``FORMAL_JOBS``
tasks without a job server, four by default). It prints one line per task
with its seconds and engine, and fails on any failed, undecided or timed-out
proof. A proof that is still open is listed in its ``.sby`` file as a known
issue with a bounded depth and a reason. It runs only as a bounded check
from reset to that depth, is printed as open and never as passed, and does
not fail the target, but a counterexample, an error or a time-out of that
check does. Every other proof is closed by k-induction or by PDR.

The proofs are listed in the following table.

.. table:: Proofs

   ======================  ===============================================  ==============
   Proof                   Property                                         Result
   ======================  ===============================================  ==============
   ``cfg_move:move``       A channel's active offsets change only in the    induction k=5
                           deskew load cycle of an accepted commit, to the
                           loaded value or one bin from it toward a taken
                           move, or in the move cycle of a boundary that
                           took moves, by one bin toward the move
   ``derand:order``        Every accepted L1A leaves the descriptor queue   induction k=2
                           once, in order, including busy events and runs
   ``derand:slots``        Every slot is in exactly one place, and the      induction k=1
                           packer is never handed a slot it holds
   ``derand:stream``       Descriptors leave in request order, each         induction k=2
                           stream request with a slot as one frame
                           descriptor with its frame number, and lost
                           frames are skipped
   ``derand:outcome``      A stream request gets a slot or one step of the  induction k=1
                           lost count, never both, and a descriptor holds
                           until the packer takes it
   ``derand:count``        The free count equals the number of free slots   induction k=1
   ``derand:store``        No bank of the slot store is read and written    induction k=4
                           in one cycle, every read and write is served,
                           and a read returns the row's newest record and
                           holds it until the next read
   ``fsel:used``           At most one frame is used in a step, a usable    induction k=1
                           frame of the input it is taken from, with that
                           input's data
   ``fsel:progress``       A step with a usable active frame, or a usable   induction k=1
                           frame of an up and trusted standby, uses a
                           frame
   ``fsel:choice``         The used frame follows the order of              induction k=1
                           specification 4.8.2, with its flags
   ``fsel:active``         The active input changes only by the commit or   PDR
                           switch rule of specification 4.8.6, and the
                           change flag says so
   ``fsel:model``          Every output and state of the frame choice       PDR
                           equals a reference of specification 4.8.2 to
                           4.8.6 at full width
   ``noise:hold``          ``AUTO_MASK`` (the vote and each copy) changes   induction k=2
                           only in a boundary's load cycle, where all
                           three copies load the vote without the clears,
                           with the new bits. Elsewhere every copy takes
                           the vote, so an upset copy is repaired and the
                           vote never moves. A load without new bits sets
                           no bit
   ``noise:limit_take``    In the cycle that takes a decision with new      induction k=1
                           bits, ``AUTO_MASK`` with them counts at most
                           the ``NOISE_MASK_LIMIT`` the deciding interval
                           latched, and the take comes no earlier than
                           (E,0) + 1,025
   ``noise:limit_load``    After that load ``AUTO_MASK`` counts at most     induction k=1
                           that limit
   ``noise:noisy``         A decision waits only after an uncut interval    induction k=1
                           with ``NOISE_AUTOMASK`` 1, and its new bits are
                           on channels whose count, kept by the harness
                           from the samples and its own quiet rule and
                           interval ends, exceeded that interval's
                           threshold
   ``match:queue``         The matcher's request queue holds at most 3      open, bounded
                           requests, and no request finds it full           check depth 6
   ``match:wait``          A window record waits at most 1 cycle for the    open, bounded
                           derandomizer                                     check depth 6
   ``pack:events``         Headers L to L+count-1 in order, a frame header  induction k=2
                           0 with its number for each frame, one trailer
                           per event, each slot freed once after its
                           trailer
   ``pack:progress``       With ``m_data_ready`` high, a trailer leaves     induction k=1
                           within 178 cycles of its header 0
   ``relq:release``        Each command leaves once, in order, in crossing  induction k=1
                           max(t, r_prev+1), with its payload
   ``stream:order``        Each header 0 at the port in request order,      open, bounded
                           with matcher, derandomizer and packer            check depth 12
   ``stream:outcome``      Each stream request yields one frame or one      open, bounded
                           lost count at the port                           check depth 12
   ======================  ===============================================  ==============

The frame-choice proofs run ``ctc_timing_fsel`` alone from reset, with
the step, the frames, their data and the settings free in every cycle. They
assume only one outcome per frame and a limit of 1 to 255 in a step.
``fsel:active`` and ``fsel:model`` keep the ports of the previous step,
which no number of cycles bounds before the first step, so k-induction
cannot close them and PDR does.

The noise proofs run ``ctc_noise`` with ``ctc_cfg_automask`` at four
boards (64 channels) with full counter widths. The time base is a copy of
the timing unit's phase counter with a free strobe and a free BCR, and the
samples, the busy state, the commands, the reads, the clear writes and
reset are free. Every ``NOISE_*`` setting is free at every boundary within
its clamped range. ``noise:hold`` runs the mask unit alone with a free
decision and upsets given by cutting the copies' registers, never one bit
in two copies. The limit proofs cut the channels' noisy flags to free
values, which is sound because the bound holds for any set of candidates,
and they and ``noise:noisy`` inject no upset. The harness's induction
invariants name registers inside the monitor and the mask unit, so a
rename there must follow in ``dv/formal/ctc_fv_noise.sv``. Each proof was
seen to fail on a fault planted in a copy of the RTL.

The drift move proof runs the configuration unit with every input free,
the move vectors and their ready flag included, and follows one watched
channel, which is free and constant, so it holds for every channel. The
shadow parity check and the writes of the I2C target are cut to free values,
which allows any commit outcome and any write sequence. No upset is
injected, so the proof asserts as invariants that the three copies of the
offsets agree and that every fine offset is legal. It also checks that moves
are taken only in a cycle with the boundary mark, ``i_run`` and
``i_move_ready``.

The ordering and stream proofs hold in traces without ``RUN_LOST``, which
drops L1As by design. The stream proof follows two consecutive requests of
either kind, the first chosen by the prover, and lets a second that is
decided lost go for the request after it. It assumes that every frame
enters the descriptor queue below entry 112, which follows from the limit
of 112 requests waiting for their header 0 and is checked in simulation
only. The slot proof follows one watched slot, which is free and
constant, so it holds for every slot. The count proof assumes the
exclusivity that the slot proof establishes. The packer proofs assume a descriptor source that holds each
descriptor until it is taken and sends a count of one with every slotted
descriptor and every frame. The progress figure is the 178 words of the longest event, as every
slot read returns in the next cycle. The derandomizer proofs other than
``derand:store`` read the slot store's banks as RAMs of free contents,
because their properties depend on no stored record. They release
requests in crossings of full length and assume every request admitted,
as section 8.3 of the specification gives for such crossings, so the
refused queue and the run queue stay empty there and refusals are
checked in simulation only. The release-queue
proof assumes one step per crossing and runs one queue, the one with the
payload, because the five queues are copies of one generate body that
share only the step and the crossing, and each other copy is that one
without its payload.

The port-level stream proofs run the matcher, the derandomizer and the
packer together and are not closed at depth 24, because the invariants
that place the watched request in all three units are not written. Their
property is proved in parts instead. ``derand:stream`` gives the
descriptor order with a count of one for every frame, for any slot
decision, and ``derand:outcome`` the slot or lost count of every stream
request and a descriptor held until the packer takes it. ``pack:events``
turns each descriptor into its headers in descriptor order under those
conditions and a nonzero count for every busy descriptor, which is checked
in simulation only. The matcher sends the records of its requests in
release order, as its order checker shows, so the derandomizer's records
reach the request they belong to. Together these give that every stream
request yields exactly one frame or one counted loss, in order with the L1A
events, in traces without ``RUN_LOST`` and with the matcher's queue bounds
of ``match:queue``, which is still open. The port-level property runs in
the simulator in the ``fv_stream`` tests, and the properties of the parts
in ``fv_derand_stream``, ``fv_derand_stream_lost`` and
``fv_derand_stream_limit``.

The matcher proofs run the matcher and the derandomizer together. The
level-1 buffer is replaced by a port that refuses reads at most in one
fixed phase of each crossing, chosen by the prover, and answers 3 cycles
after a read with free contents. The phase counter is regular, and L1As
arrive at most one per crossing in the release phase with legal windows.
Stream requests arrive at most one per crossing in their own phase, each at
least its frame length in crossings after the previous one. The packer side
is free: descriptors are taken, slots released, header-0 transfers reported
and the slot store read at any time. The wait proof assumes the queue bound
that the queue proof establishes.

With stream requests neither matcher proof is closed. The harness asserts
invariants that hold in every reachable state of the timing model, written
so that a third request kind adds one row to each:

* every queued read plan is legal for its kind and matches the kind of the
  derandomizer's request at the same place
* the derandomizer holds the newest of the requests released in this
  crossing and the two before it, in release order, and none older
* a request of this crossing waits for its decision until its decision
  phase, and a frame is complete no earlier than phase 7
* window reads are never split by another read, and the read in issue is
  the one before the head's position
* the window reads on the way after the last complete window are no more
  than the head has issued, and this crossing's window reads are no further
  on than their release phase allows
* occupancy, held requests per kind, output entries, backlog and older reads
  are limited by phase and by the phase of the refused read
* a best-case schedule (reads accepted except in the refused phase, records
  taken at once, each window read waiting for the record four places ahead)
  meets a per-kind deadline for every held request and for the longest frame
  the next stream phase may bring

The limits are the largest values that ``dv/formal/match_timing.py`` finds.
k-induction with them still fails at depths 4 and 8, where the counterexample
breaks the limit on reads left by an L1A of the previous crossing from a
state whose best-case schedule met every deadline, so the schedule is not yet
tight enough. PDR was stopped after 600 seconds on an earlier harness. The
tasks run as bounded checks of 6 cycles. The port-level stream proofs were
not tried again, because the matcher bounds do not close, and run as bounded
checks of 12 cycles.

``dv/formal/match_timing.py`` models the harness timing without record
contents and explores all 400,337 reachable timing states. It finds at most 3
queued requests, a record wait of at most 1 cycle and no held request older
than two crossings. This is a result of the model, not a proof of the
design. The bounds also hold in the simulator in
``match_stream_every_w5_derand``, ``match_stream_every_w5_pre4_derand`` and
``match_stream_short_derand``.

The same properties are written as concurrent assertions in ``dv/sva`` and
``dv/formal`` and run in the simulator, by the tests of
``dv/formal/tests.list`` and by every test that binds the checkers. The
queue and wait bounds of the matcher's checker hold only with the
derandomizer as the consumer of its records, so the matcher unit tests
that drive ``m_rec_ready`` at random turn them off, and the cases
``match_every_w5_derand`` and ``match_every_w5_pre4_derand`` run them with
the derandomizer and packer attached.

The matcher proofs of release 1.5 (``match:queue``, ``match:wait``) run a
smaller harness, the matcher alone with a consumer that takes records by the
take rule of section 9.3 of the specification, with L1As, stream requests and
R3s in every crossing. They are open and run as bounded checks from reset of
30 and 24 cycles. With the matcher's 6 entries for window records,
``match_timing.py --r3`` finds at most 4 queued requests and a record wait of
at most 1 cycle at every window length (8,721 states at WIN_LEN 3, 19,668 at
WIN_LEN 5). With 4 entries, the number of release 1.4, it found 5 requests
at WIN_LEN 4 and an unbounded backlog at WIN_LEN 5, and the unit tests
``match_r3_every_w5_pre0_min``, ``match_r3_every_w5_pre4_max`` and
``match_r3_every_random`` overflowed the queue. A copy of the matcher with 3
entries fails the queue check at step 14.

The regional readout proofs of ``dv/formal/r3.sby`` see the derandomizer and
the packer at their ports only. They are given in the following table. None
closes by k-induction, because no invariant inside a unit is named, and PDR
on the packer alone was stopped after about 400 seconds, so each runs as a
bounded check from reset, with a regular phase, no ``CMD.CLEAR``, reset only
at the start and at most 8 requests waiting for records. Each was seen to
fail on the deliberate faults of ``dv/formal/r3_faults.sby``, which wrap
unchanged copies of the units and are not part of ``make formal``. The same
properties run as concurrent assertions (``dv/sva/ctc_r3_sva.sv``) in every
top-level simulation and in the tests ``fv_r3_*``.

.. table:: Regional readout proofs

   ==========  ==========================================================  =====
   Task        Property                                                    Depth
   ==========  ==========================================================  =====
   r3:buffers  Every accepted R3 gives one packet descriptor or one step   35
               of ``R3_LOST_CNT``, never both, with the mask and the LOST
               and FRAME_LOSS flags of the R3s lost before it (R3s alone)
   r3:order    Descriptors in request order, each once, no buffer given    26
               twice, an offered descriptor held (R3s alone)
   r3:mixed    Both of the above with L1As and stream requests             20
   r3:packets  Header 0, header 1 and trailer of every packet in order,    20
               its buffer read and released
   r3:wait     The choice of section 18.5 at every boundary, an event or   20
               frame waiting for at most one packet and a packet for at
               most one event or frame
   ==========  ==========================================================  =====

``dv/formal/m059.sby`` proves mutant M059 equivalent (Clarksdale-TTC Mutant
Check, section 3).

8 Known Issues
==============

The misses, limits and weaknesses known in release 1.5 are listed in this
section. Every test of the lists passes in ``make test`` except
failover_both_triple, which is listed as a known issue in
``dv/tb/tests.list`` for KI-55.
failover_target_seed2 is listed for KI-55 and passes at present, as no
crossing of its run loses a command. Each issue carries a label
that later changes cite. A label stays with its issue when the issue changes
and is not reused once the issue is closed.

8.1 Layout and gate level
-------------------------

The known issues of synthesis, layout and the gate-level runs are listed in
the following table.

.. table:: Known issues of layout and gate level

   =====  =========================================================================
   Label  Issue
   =====  =========================================================================
   KI-1   The four-board top places its two register files (the descriptor
          queue's) in one column at the right core edge, pins towards the core, by
          its own script, because the macro placer put their pin edges 2 µm from
          other macros and the router left 96 violations there. The channel in
          front of their pins is a soft blockage, because a hard or partial one
          over the rows' end caps and taps fails the placement check, so cells
          still enter it (220 in a placement check). The column is stepped left
          by M3 tracks until no M5 track crosses the pin strip, because its
          place follows the die size, and with a track across the pins the
          release 1.3 top left 544 violations there.
   KI-2   ``make pnr`` runs the gate-level checks on the netlist of the layout's
          own synthesis, not on the routed netlist. The routed netlist passes the
          same runs with ``make gls GLS_NETLIST=`` its ``6_final.v``. The runs
          check function only, because the cells' timing is not simulated.
   KI-3   The gate-level upset run took 2,089 s on the synthesized netlist of
          release 1.2 but 4,257 s on its routed one, over the hour it is sized
          for, because the routed netlist with its hold buffers and clock tree
          simulates at about 130 cycles a second against about 270. About
          334,000 of its 559,606 cycles are set-up, drain and the register
          read-back, so fewer flips alone cannot bring it under the hour. The
          release 1.3 synthesized netlist runs it in 1,213 s on a quiet
          machine, and its routed netlist was not run.
   KI-4   The gate-level reset check of ``make gls`` cannot see register bits that
          synthesis turned into constants (193 bits in the four-board top),
          because no flip-flop of the netlist holds them.
   KI-5   The full-size design is synthesized and timed by ``make synth`` with
          ideal clocks and fan-out wire loads, but it is not laid out.
   KI-6   Equivalence is proved only for the routed blocks of ``make pnr``, not for
          the full-size netlist. The check takes an x in the RTL as any value and
          lets the RTL start in any state.
   KI-7   The fast library gives XOR2 and XNOR2 an unconditional timing arc from
          each input beside the two conditional arcs of the slow library, and
          the timer refuses it (Clarksdale-TTC Tools, section 3). ``make pnr``
          therefore reads a copy of the fast library in which each such arc is
          folded into the conditional ones by the smaller value of every table
          entry, so the fast-corner delays of those cells are no larger than the
          fast library's inside its tables, and hold through them is repaired
          and signed off at that corner. The worst fast-corner hold slack
          through them is 6.0 ps in the drift tracker (``make pnr-ctc_drift``)
          and 14.6 ps (``make pnr-ctc_tpgen``) to 42.4 ps (``make
          pnr-ctc_edge``) in the other units, of which the coincidence unit
          uses none. The fold also lowers the output slews, and a flop's hold
          time depends on its data slew, so the slack itself is not bounded in
          the same way. Outside the range of the tables the delays are
          extrapolated, and the bound does not hold there. Fast-corner setup takes the same smaller delays, which can
          be under half the library's larger arc, so it is not checked with the
          library's own values there.
   KI-8   The single-port slot store holds every row in both of its banks, so the
          derandomizer's area grew from 4,727 to 18,678 µm² in ``make synth``,
          about 10% of the block.
   KI-54  A unit laid out alone in ``make pnr`` has its ports timed from the
          clock's arrival at one of its own registers, at each corner, as if
          its neighbours' registers were clocked at the same time. The skew
          between units inside the top is therefore not in the units' figures,
          and the paths between units are timed whole only by ``make synth``,
          with ideal clocks (KI-5).
   KI-65  No gate-level run sends an R3. The upset run reads back
          ``R3_LATENCY`` and ``R3_BUFFERS`` among the static registers.
   =====  =========================================================================

8.2 Design
----------

The limits of the block's own behaviour are listed in the following table.

.. table:: Known issues of the design

   =====  =========================================================================
   Label  Issue
   =====  =========================================================================
   KI-9   ``GAP_BCID`` takes 3444 to 3563, but a pulse at a BCID above 3538 is
          always skipped, because its hits could reach the next orbit
          (specification, section 16.1).
   KI-10  ``STREAM_SLOTS`` takes 0 to 16, but the zero-busy figure of the half-rate
          link (``make test T=stream_target_half``) holds at the default of 8.
          Above 8, L1As can become busy while frames back up, as section 9.4 of
          the specification states.
   KI-11  A commit whose shadow takes an upset inside its load window is no longer
          taken whole. The group checked on the upset register keeps its old
          values while the others load, and ``LOAD_ERR`` and ``LOAD_ERR_CNT``
          report it.
   KI-12  A readout stall can hold only 16 busy runs, so with more than 15 ECRs
          within one stall the event of the L1A that joins the last run out of
          sequence and every later event of that run carry L1ID_NA and L1ID 0
          instead of their L1IDs (specification, section 9.2). The events that
          joined the run before keep theirs. A busy L1A that meets a full tail
          run of 2^32 - 1 L1As at 128 entries yields no event.
   KI-13  Wrong-phase strobes closer than two full crossings in ten can let a
          window record be read before it is written (specification, section
          2.1). The record then reads as no data and is not counted in
          ``L1_STALE_CNT``.
   KI-14  During the switch window the configuration unit holds one write per
          source. A second one cannot arrive there from either source at the
          specified rates, which is asserted.
   KI-55  After a mismatch the standby is untrusted until the next agreement
          (specification, section 4.8.4). A three-bit error on either input
          decodes as a corrected frame with wrong data and makes such a mismatch,
          so until both inputs next carry a clean command frame, a crossing whose
          active frame is missing or double loses its commands although the
          standby's frame is clean. failover_both_triple (``make test
          T=failover_both_triple``) counts 146 such crossings in 13,856, 11
          of them with commands, at 0.5% triple errors on each input. The
          failover target meets its figures at seed 422, where five idle
          crossings are lost in this way, and at seed 503, where none is. Of
          five seeds tried in release 1.3, two lost one L1A sent in this way
          (seeds 503 and 504, 0.1% triple errors on A). failover_a_faults,
          which does not check it, loses 53 idle crossings so.
          failover_both_triple and failover_target_seed2 (seed 503) are listed
          as known issues in ``dv/tb/tests.list``.
   KI-56  A three-bit error decodes as a single error at a wrong position, so a
          frame with wrong data is used wherever no clean frame comes before it,
          and its commands act (failover_both_triple has 333 events for 332 L1As
          sent). Such a frame also sets ``OFFSET`` when its data equal the other
          input's previous command frame, and no switch is then made until the
          next agreement, which a dead active input never gives. No test builds
          this case.
   KI-57  While ``OFFSET`` is set no switch is made (specification, section
          4.8.6), so a standby one crossing apart never replaces a dead active
          input, and every command is lost until a commit makes the standby
          active. failover_late_switch checks that no switch follows.
   KI-60  The noise monitor keeps the settings it latched for an interval, and
          ``AUTO_MASK``'s waiting clears, in single flip-flops. An upset there
          changes one interval's window, threshold or limit, or clears or keeps
          a mask bit at the next boundary, until the next interval or boundary.
          Only the active settings and ``AUTO_MASK`` itself are triplicated.
   KI-61  Two interval ends less than 6 cycles apart, which need orbit
          boundaries in consecutive crossings cut short by wrong-phase strobes,
          find the first end's bank copy still on its way, and the second is
          counted as skipped. The specification does not give this case and no
          test builds it.
   KI-66  The packer leaves one cycle without a word between two events of a
          busy run, where release 1.4 sent them back to back, because the next
          event of a run waits only from the cycle after the trailer before it
          is first offered (specification, section 18.5). A run of busy
          events therefore drains at three words in four cycles. The first
          event without an L1ID in a run whose descriptor is taken twice
          follows with no gap.
   KI-70  Refused L1As wait as refused runs, at most one per admitted request
          and 15 follow-on runs (specification, section 9.1). More than 15 ECRs
          among refused L1As while admitted requests wait flag the later
          refused L1As with L1ID_NA and set ``RUN_LOST``. A refused run of
          65536 L1As, or a refused queue filled by crossings cut to one cycle
          in most cycles, drops further refused requests with ``RUN_LOST``
          set. An L1A dropped at a full run was decided, so the count of
          requests waiting for header 0 (specification, section 9.4) stays one
          too high until reset. derand_refused_ecr drives the first case.
          No test drives the others, and the derandomizer's checker reports
          a dropped refused request as an error.
   =====  =========================================================================

8.3 Reference model and checks
------------------------------

The limits of the reference model and of the checks of the tests are listed
in the following table.

.. table:: Known issues of the model and the checks

   =====  =========================================================================
   Label  Issue
   =====  =========================================================================
   KI-18  The drift tracker's void window covers an entry made open by an
          irregular strobe and one dead time after it (specification, section
          16.2). A chain of noise hits, each within the dead time of the last,
          could carry an open entry further into a measured crossing, and a move
          could then differ from the model. No test builds such a chain.
   KI-19  The alignment figures of drift_target and drift_target_off (``make test
          T=drift_target``, ``make test T=drift_target_off``) are computed from
          the model's offsets. The block's offsets are compared with them through
          the L1A that reads every pulse's measured crossings (32 hits and the
          map) and through I2C reads that cover each channel about twice a run,
          not at every check (section 6.4).
   KI-20  The model takes every accepted commit as loaded, so it does not follow a
          commit group that fails its load check (``LOAD_ERR``) for the base of a
          move or for an enabling commit. The configuration unit test covers those
          cases against its own reference.
   KI-21  A write that completes in the parity-check cycle of a refused commit
          lands one cycle later than at other times (specification, section
          13.4), but the model applies it at once. No test reads the register in
          that one cycle.
   KI-22  stream_reset does not check ``READOUT_STATUS`` in its read under L1A
          traffic, because the free-slot count races the read. Its read after
          the queues drain is checked.
   KI-23  The word-rate check (section 5.2) takes (r+3, 5) as the time by which a
          request's last record is written, a bound derived from the matcher's
          queue bound rather than a time the specification gives. This is about
          20 cycles after the block sends the first word, so a late first word,
          or a gap between two events, before that cycle is not reported. Gaps
          after it, inside and between events and frames, are checked exactly.
          The check would also report the cycle without a word that section
          18.5 of the specification allows between two events of a busy run.
          The tests that run it pass, so none of them meets such a pair.
   KI-25  Around a strobe at a wrong phase, the hits that the specification leaves
          open are checked only in form (channel order and field ranges), and the
          primitives of the crossings that hold them, and of crossings X-2 to X,
          are not compared. A truncated record that holds open hits is outside the
          check and fails the test. strobe_error goes quiet around each strobe,
          and strobe_l1a covers the windows next to it.
   KI-26  The model steps the crossing that a strobe at a wrong phase inserts only
          at the next regular strobe, so it decides a stream request released in
          that crossing at phase 2 of the crossing after it. stream_strobe_cut
          releases nothing there, and stream_strobe does not avoid it.
   KI-27  The model applies a fast-command ``CMD.CLEAR`` at phase 0 of the decode
          crossing of its eighth frame rather than in phase 3, so
          stream_lost_clear places no clear in a crossing that releases a stream
          request.
   KI-28  The model counts the corrected and double-error words of a lost frame's
          records in ``L1_SBE_CNT`` and ``L1_DBE_CNT``, since its records are
          read and dropped. No test places an upset in a record that only a lost
          frame reads.
   KI-29  Which busy L1As of a stall become runs is left open by the
          specification, so run_lost checks the form and number of busy events,
          not their L1IDs.
   KI-30  ``SWAP_PENDING`` between the end of a sweep and the boundary of a swap
          that waited for it is not compared, because the specification does not
          say whether that request still waits.
   KI-31  ``SWAP_PENDING`` is read 1 during a sweep only when the same read shows
          ``SWEEP_BUSY``, because the length of a sweep under traffic is open.
   KI-58  The block's frame choice is seen only through what it does: events,
          commands, writes and the failover registers. Which input gave a used
          frame whose data both inputs carried shows only in ``SUBST_CNT`` and
          the counters. A failover register read under traffic passes with any
          value the model held while the read ran, which spans many crossings.
          The reads after the drain at the end of every failover test compare a
          quiet state.
   KI-32  The fine-time histogram holds two waiting increments per channel, and a
          third hit on one channel before the first is counted is lost and
          counted in ``HIST_LOST_CNT``. scan_corners (``make test
          T=scan_corners``) checks that every increment is counted or counted as
          lost, but not which ones are lost, nor the rule that the engines serve
          channels holding two increments first, because the specification leaves
          the engine timing open.
   KI-62  The model applies an I2C write at the falling clock edge of the port
          cycle in which the write completes. ``DROP_CNT`` keeps no value
          history, so a ``CMD.CLEAR`` sent by I2C during heavy drops leaves the
          model behind (a probe read 15 to 21 more drops in the block), and
          noise_main pauses its noisy channels before each clear. Aimed
          AUTO_MASK clears at a boundary are driven and reported by
          noise_clear_meet itself.
   KI-64  The packer's choice and the descriptor take cycles are not checked from
          50 cycles before to 1,000 cycles after an irregular strobe, where the
          model accepts the unit the block sends. The packet words and their
          order are still checked there. The record intake checker times an
          R3's record take only through the request order it shares with L1As.
          After a crossing cut short the matcher's queue bound of 4 is not
          checked until the cycle that section 8.3 of the specification gives,
          before which up to 16 requests may legally wait and only the queue
          depth is checked.
   =====  =========================================================================

8.4 Stimulus
------------

The cases that no test applies, or applies only in part, are listed in the
following table.

.. table:: Known issues of the stimulus

   =====  =========================================================================
   Label  Issue
   =====  =========================================================================
   KI-33  drift_gap_upset checks the latched gap copies against the model only by
          their count of ones, because the testbench does not know the copies'
          bit layout (section 6.4). No flip lands in the load cycle of the
          enabling commit, where the specification does not say whether the
          load or the scrub wins.
   KI-34  The frame counter's wrap at 2^24 is not simulated.
   KI-35  Only the frozen fine-time words of the BCID board and two more channels
          are read in each bank of hist_swap, and the BCID bins up to 16 past the
          last bin the model has filled, because a full read of the fine-time
          histogram takes 2,560 I2C reads at 4 boards and 10,240 at 16.
   KI-36  L1As two crossings apart have overlapping windows only at window lengths
          of 3 and more. At lengths 1 and 2 window_sweep also sends pairs one
          crossing apart, whose windows touch (length 1) or share one crossing
          (length 2).
   KI-37  window_sweep finds WIN_PRE from the BCIDs in each event, so an event
          whose window holds no block, or crosses a BCR, is not counted for its
          setting.
   KI-38  boundary_wrap places no hit at a sum of exactly 80 bins, because the raw
          fine time this needs is 40 or more for every channel, so its carry-2
          side of the boundary is reached only by random hits (window_sweep,
          random_main).
   KI-39  stream_lost_slots sends ``CMD.CLEAR`` while a LOST flag waits only with
          streaming off, so a clear in the cycle of a stream decision is not
          tried.
   KI-59  No failover test runs at 16 boards, with streaming or with strobes at a
          wrong phase, and the failover target keeps input B clean. ``b_offset``
          is fixed for a whole run, so the slip of a trusted link of section
          4.8.8 of the specification is not applied. Input B is dead in
          failover_reset only and never stuck.
   KI-63  The noise target reads 2 of its banks, one of them whole, because
          a whole-bank read takes many orbits at 16 boards. The other
          intervals are checked through their decisions only. The target runs
          one monitor setting with streaming off. The gate-level upset run
          flips no ``AUTO_MASK`` copy, and it flips the six ``NOISE_*`` words
          of the copies but does not read them back.
   KI-77  No derandomizer unit test holds an L1A directly behind a stream
          request that is decided in the L1A's own phase cycle. That takes at
          least nine crossings of one cycle in a row, beyond the strobe rule of
          section 2.1 of the specification. derand_held_due holds L1As behind
          L1As, and stream requests behind L1As, in their own phase cycle,
          which reaches the same due term of the decision registers.
   =====  =========================================================================

8.5 Coverage
------------

The limits of the figures of ``make coverage`` are listed in the following
table.

.. table:: Known issues of coverage

   =====  =========================================================================
   Label  Issue
   =====  =========================================================================
   KI-40  ``make coverage`` runs the tests of ``dv/coverage.list``, which are the
          unit, wrapper and proof-harness tests of the builds that add points,
          and thirteen 4-board top-level tests (section 3.1). The other tests are not
          run in the coverage build, so their points are not counted. A point that
          only a left-out test reaches is a miss, and the left-out builds were
          judged on the RTL of release 1.5, so a later change can make one of
          them add points again unseen. The
          coverage list alone hits part of the cover-point bins (``make
          coverage``). Every bin is judged over the whole test list by ``make
          test``.
   KI-41  The coverage figures are the coverage tool's totals of points, which
          count a module once for each parameter setting and each testbench that
          holds it. A point that only another testbench reaches is therefore a
          miss, most of them in the scan monitor and configuration registers of
          the top level.
   KI-42  A waived arm of the RTL is not built in the coverage build, so a test
          that starts to reach it is not seen.
   KI-69  The matcher tests match_r3_every_random and match_r3_joint, with an
          L1A, a stream request and an R3 in every crossing, pass in ``make
          test`` at their own seeds and at five more, but fail in the coverage
          build at cycles 265 and 175, where a window record's last flag differs
          from the testbench's model. The testbench's take rule and scoreboard
          share state between processes of one clock edge by blocking
          assignments, whose order the two simulators may choose differently,
          and its stimulus drivers are driven from more than one process. The
          cause was not traced, so a fault of the matcher is not ruled out. The
          two tests are left out of the coverage list.
   =====  =========================================================================

8.6 Proofs and mutants
----------------------

The limits of ``make formal`` and ``make mutants`` are listed in the following
table.

.. table:: Known issues of the proofs and mutants

   =====  =========================================================================
   Label  Issue
   =====  =========================================================================
   KI-43  The proofs of ``make formal`` hold under the assumptions stated in
          section 7, at four boards, with record contents left free, and without
          ``RUN_LOST``.
   KI-44  The matcher's bounds with stream requests (three requests queued, one
          cycle of record wait) are asserted in every top-level test, in crossings of full length, but not
          proved. k-induction of ``match:queue`` and ``match:wait`` fails at depths
          4 and 8 with reachability invariants from the timing model, so both tasks
          run in ``make formal`` as bounded checks of 6 cycles and are listed as
          known issues in ``dv/formal/match.sby``.
   KI-45  The frame-ordering property (every stream request yields one frame or
          one counted loss, in order with the L1A events) is proved in parts, by
          ``derand:stream``, ``derand:outcome`` and ``pack:events``, and its
          composition rests on the matcher's queue bound, which is not proved
          (KI-44). The port-level tasks ``stream:order`` and ``stream:outcome``,
          which run the three units together, run as bounded checks of 12 cycles
          and are listed as known issues in ``dv/formal/stream.sby``. A cover
          of a header 0 at the port is first reached in step 13 of a trace
          from reset, so within 12 cycles no header property can fail.
          ``stream:order`` then checks only the phase range and the admission
          of every request, and ``stream:outcome`` adds the lost counts. At
          depth 20 ``stream:order`` took about 50 s, and at depth 30 it did
          not end within 170 s. The port-level property runs in the
          simulator in the ``fv_stream`` tests.
   KI-46  The proof ``cfg_move:move`` shows that an active offset never changes
          except at a commit load or by one bin at a move, for one channel the
          solver picks, with upsets excluded. It does not show that a move that
          is neither dropped nor refused is always applied, which the top-level
          tests check against the model.
   KI-47  The time-outs of the proofs are wall-clock limits, and CI runs the
          proofs beside the other parts, which stretches them several times over
          (``r3:buffers`` takes about 340 s on a quiet machine and took 1,375 s
          in CI). Coverage yields to the other parts. Each task's limit is set
          in its ``.sby`` file: 480 s for most tasks, 960 s for
          ``derand:slots``, 1,200 s for the regional readout checks, 1,800 s for
          ``derand:order`` and the noise monitor's proofs, and 3,600 s for
          ``r3:buffers``. The runner's own guard ends a task only 120 s after
          that limit. A simulation ends at 5,400 s in ``make test`` and at
          3,600 s in ``make coverage``. A machine far slower than the 8-core one
          of the README can still time one out, which fails the target. The
          release-queue proof runs one queue, the one with the payload, because
          the five queues are copies of one generate body (section 7).
   KI-48  Mutant M042 (the reset value of the tracker's per-pulse reject count)
          survives in ``make mutants`` and is waived as equivalent by reasoning,
          not by a proof, although section 3 of the Clarksdale-TTC Mutant Check
          gives a survivor a new test or a proof of equivalence before a waiver.
          Every pulse starts with a gap pulse that clears the register before it
          is read.
   =====  =========================================================================

8.7 Flow
--------

The known issues of the elaboration check and of CI are listed in the
following table.

.. table:: Known issues of the flow

   =====  =========================================================================
   Label  Issue
   =====  =========================================================================
   KI-49  ``make elab`` reports three warnings on the macro simulation models of
          ``dv/models``, which compare their controls with x on purpose and are
          not synthesized (Clarksdale-TTC Tools, section 3). The elaboration
          check has no waiver, so they stay listed here.
   KI-78  A clean ``.ci/run`` took 75.7 minutes on 8 cores, against an aim of
          about 30 and a ceiling of 40, on a machine where the tests took 1.9
          times as long as in an earlier run of 42.4 minutes. The coverage
          part is the longest (4,537 s, with ``cfg_seed1`` at 2,091 s), the
          bounded check ``r3:buffers`` took 2,311 s of the proofs and
          ``r3_target_half`` 3,025 s of the tests. The run still passed
          because the time-outs now leave room for such a machine (KI-47).
          The limit of ``r3:buffers`` was 2,400 s in that run and is 3,600 s
          since. The work of CI was not reduced for this release.
   =====  =========================================================================

9 Failover
==========

9.1 Environment
---------------

The environment drives both fast-command inputs from one frame stream.
Input A carries the frame of generator crossing g and input B the frame of
crossing g - ``b_offset``, so that B can run one crossing late or early. In
the failover tests each input carries a frame in every crossing, the idle
frame when no command is due. Faults are applied to each input on its own
wire: missing frames and one, two or three flipped bits at set rates, and
windows of crossings in which an input is stuck at 0x0000 or 0xFFFF with its
valid high, or dead with its valid low. Three flipped bits decode as a
single error at a wrong position, so such a frame is usable with wrong data.

The model takes both inputs' sampled frames in every crossing and applies
section 4.8 of the specification: frame choice, counters, trust, health and
the active input. It logs every crossing with the class and data of each
input's frame, the rule that chose the used frame, the state in force and
the state from the next crossing, and it logs every change of the active
input. The scoreboard compares events, primitives and register reads with
the model as in section 1.3, so a frame that the block uses and the model
does not, or the reverse, shows as a differing event, command or write.
Every failover test ends with a read of ``FAILOVER_STATUS``, the nine
failover counters, ``FRAME_SBE_CNT``, ``FRAME_DBE_CNT`` and
``WRITE_ERR_CNT``, each compared with a value that the model held during the
read.

The tests add the checks of the following table on the model's logs.

.. table:: Failover checks

   ===================  ===========================================================
   Check                Rule
   ===================  ===========================================================
   Loss scan            A crossing without a used frame has no usable frame on
                        either input. Every other such crossing is printed as a
                        ``FAILOVER LOSS`` line with both classes, the state and the
                        last mismatch, and one that lost a command frame fails
   Failover delay       From the first crossing of the bad run that took A down to
                        the first crossing with B active, at most
                        ``FAILOVER_LIMIT`` + 1 crossings, printed as a
                        ``FAILOVER SWITCH`` line
   Events               As many events as L1As sent, or as L1As in usable frames
                        of A where B is never used
   L1ID sequence        The L1IDs of the events follow the L1As and ECRs of the
                        used frames in crossing order
   Commit steps         The boundary step of a commit moves, refuses or blocks
                        the switch as section 4.8.6 of the specification gives
   Cover points         The bins of section 9.3 named for the test are reached
   ===================  ===========================================================

9.2 Tests
---------

The failover tests are given in the following table. Each one runs with
L1As, a primitive in every crossing and light noise and tracks.

.. table:: Failover tests

   =====================  ======  ===========================================================
   Test                   Boards  Content
   =====================  ======  ===========================================================
   failover_clean         4       Both inputs clean and aligned for 12,000 crossings with
                                  1 MHz L1As, a BCR every orbit, ECRs and addressed writes
                                  every 150 to 450 crossings and one commit. No switch,
                                  substitution or mismatch, a used frame in every crossing,
                                  one event per L1A sent and the L1ID sequence
   failover_a_faults      4       A with 2% missing, 3% single-, 2% double- and 0.3%
                                  triple-error frames for 4,000 crossings, B clean, then
                                  ``FAILOVER_LIMIT`` 4 with 10% of each of the first three
                                  for 3,000 crossings, so that A goes down and up and the
                                  block fails over, under BCRs, ECRs and writes
   failover_stuck         4       A stuck at 0x0000 for 400 crossings while active, moved
                                  back by commit, stuck at 0xFFFF for 400 crossings, then
                                  stuck at 0x0000 for 200 crossings as the standby. Every
                                  stuck frame is a double error, each failover is measured,
                                  nothing moves while A is the standby, one event per L1A
   failover_dead          4       A dead for 1,000 crossings. The switch comes exactly
                                  ``FAILOVER_LIMIT`` crossings after the start, A is up
                                  again ``FAILOVER_LIMIT`` crossings after its return, B
                                  stays active, every crossing has a used frame and every
                                  L1A its event. Registers read during the dead period and
                                  after A's return
   failover_both_faults   4       Both inputs with independent 2% missing, 3% single- and
                                  2% double-error frames for 8,000 crossings after the
                                  first agreement, ECRs and writes, and the loss scan
   failover_both_triple   4       The same with 0.5% triple-error frames on each input
                                  (KI-55)
   failover_b_late        4       B one crossing late, A with 2% missing, 3% single- and 2%
                                  double-error frames, ECRs and writes whose repeated
                                  nibbles put equal frames in adjacent crossings. The
                                  inputs never agree, no frame of B is used, ``OFFSET`` is
                                  set and read back, one event per L1A of a usable A frame
   failover_b_early       4       The same with B one crossing early
   failover_late_switch   4       B one crossing late with ``OFFSET`` set, and A sending
                                  only corrected frames from ``FAILOVER_LIMIT`` crossings
                                  before an L1A block of 17 crossings, so that A goes down
                                  while its frames are still used. No switch may follow,
                                  and every L1A sent acts once
   failover_write         4       Four addressed writes back to back while A goes dead at
                                  frame k of the second, for k = 1 to 8, so that the switch
                                  falls at frame k of the fourth (in the eighth frame of the
                                  third for k = 1). Three more times A first sends 30%
                                  corrected and 30% double-error frames for 20 crossings.
                                  No write breaks, every register is read back and the
                                  block is moved back to A by commit each time
   failover_commits       4       ``FCMD_PRIMARY`` set to B while failed over (no move),
                                  written with its old value, and set to A with A up
                                  (move). With A dead, ``FCMD_PRIMARY`` set to A and
                                  ``FAILOVER_EN`` cleared, both refused. A dead with
                                  ``FAILOVER_EN`` 0 (no switch, B substitutes), then the
                                  enabling commit, which switches in its boundary step.
                                  ``FAILOVER_LIMIT`` 255 with A dead, then a commit of 16,
                                  which switches in its boundary step. Two commits aimed so
                                  that A's bad run reaches the limit in the boundary step:
                                  ``FCMD_PRIMARY`` set to B (moved by the commit, switch
                                  blocked) and ``FAILOVER_EN`` cleared (no switch, A stays
                                  active while down)
   failover_reset         4       Resets under L1As every 10 crossings with A dead and B
                                  active, with both inputs up and B active, and with B dead,
                                  each followed by the failover register read begun in the
                                  first cycle after reset and an L1A and a hit in the first
                                  crossing. A is still dead after the first, so the block
                                  fails over again from the reset values
   failover_target        4       Target (section 9.4)
   failover_target_seed2  4       The target at seed 503 (KI-55)
   =====================  ======  ===========================================================

9.3 Cover points
----------------

The failover cover point has 17 bins, sampled on the model's failover step
of every crossing. The bins and the tests that fail when they miss them are
given in the following table.

.. table:: Failover bins

   ================================  =====================  ==========================
   Bin                               Test                   Check in the test
   ================================  =====================  ==========================
   ``choice_clean_active``           every test             Sampled in every crossing
   ``choice_clean_standby``,         failover_both_faults   Each bin sampled
   ``choice_corr_active``,
   ``choice_corr_standby``,
   ``choice_none``,
   ``substitution``
   ``mismatch``, ``trust_regained``  failover_a_faults      Each bin sampled
   ``offset_set``                    failover_b_late,       Bin sampled
                                     failover_b_early
   ``switch_active``                 failover_a_faults,     Bin sampled
                                     failover_commits,
                                     failover_reset
   ``commit_move``,                  failover_commits       Each bin sampled
   ``commit_refused_down``,
   ``commit_and_switch``
   ``a_down``, ``a_up``              failover_a_faults,     Each bin sampled
                                     failover_reset
   ``b_down``, ``b_up``              failover_reset         Each bin sampled
   ================================  =====================  ==========================

9.4 Target
----------

The failover target runs 4 boards with input A at 2% missing, 2% single-,
1% double- and 0.1% triple-error frames, one period of 300 crossings stuck
at 0x0000 and one dead period of 1,000 crossings, and input B clean, under
1 MHz L1As, a BCR every orbit, ECRs and addressed writes. The block is moved
back to A by commit between the two periods. Every command must act as the
model predicts, every L1A of a used frame must yield its event with the L1ID
that the used frames and ECRs give, and the block must fail over within
``FAILOVER_LIMIT`` + 1 crossings of the first crossing of A's bad run.
Input B is clean and aligned, so its frame in each crossing is the frame
sent, and every crossing whose frame holds an L1A must act one. The test
prints one ``FAILOVER TARGET`` line with the crossings, L1As sent, acted,
lost and acted without being sent, events, substitutions, switches and the
worst failover delay.

The figures and wall times of the failover tests in the ``make test`` stage
of one clean ``.ci/run``, which runs eight tests at a time, are given in the
following table.

.. table:: Measured failover target

   =====================  ==========================================================  =========
   Test                   Result                                                      Wall time
   =====================  ==========================================================  =========
   failover_target        15,527 crossings, 372 L1As sent, all acted, 372 events in   22.6 s
                          L1ID sequence, 202 substitutions, 2 switches, worst
                          failover delay 16 crossings at ``FAILOVER_LIMIT`` 16 (17
                          allowed), 16 mismatches, 5 crossings lost with a clean
                          untrusted standby (KI-55), none of them with a command
   failover_target_seed2  15,428 crossings, 391 L1As sent, all acted, 391 events in   23.8 s
                          L1ID sequence, no crossing lost with a usable standby,
                          worst failover delay 16 crossings, 20 mismatches
   =====================  ==========================================================  =========

The directed failover tests of the same run reached the features of the
following table.

.. table:: Failover features reached

   ====================  ==============================================================  =========
   Test                  Result                                                          Wall time
   ====================  ==============================================================  =========
   failover_clean        15,044 crossings, 590 agreements, 337 L1As and events, 36 ECRs  25.5 s
                         and 36 writes, no switch, substitution or mismatch
   failover_a_faults     535 missing, 586 single-, 425 double- and 36 triple-error       27.4 s
                         frames on A, 592 substitutions, 36 mismatches, 1 switch, 310
                         L1As and events, 53 crossings lost with a clean untrusted
                         standby, none of them with commands (KI-55)
   failover_stuck        2 failovers 16 crossings after the start of a stuck period,     27.8 s
                         1,000 stuck frames counted as double errors, 302 L1As and
                         events
   failover_dead         Switch 16 crossings after the start of the dead period, A up    22.6 s
                         16 crossings after its return, 266 L1As and events
   failover_both_faults  13,700 crossings, 855 substitutions, 24 crossings with no       27.7 s
                         usable frame, none lost with a usable frame, 296 L1As sent
                         and 295 events
   failover_both_triple  13,856 crossings, 123 mismatches, 146 crossings lost with a     26.5 s
                         usable standby, 11 of them with commands (KI-55), 333 events
                         for 332 L1As sent (KI-56)
   failover_b_late       8,868 crossings with ``OFFSET`` set, 768 mismatches, no frame   32.5 s
                         of B used, 202 events for 202 L1As in usable frames of A
   failover_b_early      8,831 crossings with ``OFFSET`` set, 769 mismatches, no frame   25.8 s
                         of B used, 200 events for 200 L1As in usable frames of A
   failover_late_switch  A down with ``OFFSET`` set, no change of the active input,      28.2 s
                         145 L1As sent, acted and read out
   failover_write        11 failovers inside write sequences, 16 crossings each, no      38.4 s
                         write broken, 44 registers read back
   failover_commits      10 changes of the active input over 19 commits, every           26.4 s
                         boundary step as expected
   failover_reset        3 resets under traffic, the failover after the first 16         25.1 s
                         crossings after reset
   ====================  ==============================================================  =========


10 Noise Monitor
================

10.1 Environment
----------------

The model follows section 17 of the specification. It counts the leading
edges of every channel in the sampled words the block receives, before any
mask, and keeps the test-pulse generator's busy state of every crossing for
the quiet rule. It ends each interval by its length or by a cut, fills or
holds the bank, makes each decision with the room left at (E, 0) + 4, and
applies it at the first boundary 1,024 cycles or more after the interval
end. It holds ``AUTO_MASK`` with the waiting clears and removes the hits of
a channel masked by ``CH_MASK`` or ``AUTO_MASK`` from the expected trigger
maps, records, events, frames, histograms and drift samples from the first
crossing the mask covers. The noise registers are compared with the value
history of the model, so a read passes only with a value the model held
during the transaction.

The hit generator adds the sources of the following table for these tests.

.. table:: Noise stimulus

   ===============  ==========================================================
   Source           Function
   ===============  ==========================================================
   Colliding mode   Tracks and ordinary noise only for hits assigned to
                    bunches 0 to 3443
   Noise floor      A pulse of 2 to 6 bins on every channel in every crossing
                    at a set rate
   Noisy channel    A pulse of 2 to 6 bins at a set rate from a chosen
                    crossing on, until it is stopped
   Early channel    A cable and flight time for which the calibration gives
                    ``COARSE_OFF`` 13 to 15, so that the hits of the first
                    bunches arrive up to 17 crossings before the orbit ends
   ===============  ==========================================================

The noise tests add the checks of the following table to those of section
1.3.

.. table:: Noise monitor checks

   ================  ==========================================================
   Check             Rule
   ================  ==========================================================
   Decision rule     Every decision of the model is worked out again from its
                     interval's counts, the threshold and limit the interval
                     latched and the ``AUTO_MASK`` in force at its end. The
                     noisy channels not yet masked are taken in ascending
                     order, the first ones up to the room are masked and the
                     others flagged
   Apply boundary    The new bits are absent before and present in the first
                     crossing of the first boundary whose phase 0 comes 1,024
                     cycles or more after the interval end, no earlier
                     boundary qualified, and the bits set there stay within
                     the interval's limit
   Readout scan      Every hit and map word of a channel that a test makes
                     noisy is traced to the crossing of its block. A hit of
                     crossing A fails when the channel was masked in every
                     crossing from A-17 to A, which hold its leading edge
   Test-pulse edges  Every rising edge on ``m_tp_samples`` is traced through
                     each channel's delay to the crossing in which it reaches
                     ``i_samples``. An edge in a quiet BCID is counted as
                     inside a busy window, in the eight crossings after one,
                     or unguarded, and an unguarded one fails
   Registers         ``NOISE_STATUS`` with the interval numbers and the four
                     counters, ``NOISE_FLAGGED``, ``AUTO_MASK``, the settings
                     and ``NOISE_COUNT`` against the model's value history
   ================  ==========================================================

10.2 Tests
----------

The noise monitor tests are given in the following table. Every test runs
under tracks, noise and L1As, fails when a case it names is not reached in
the model, and ends with a read of every noise register against the model.

.. table:: Noise monitor tests

   ================  ======  ===========================================================
   Test              Boards  Content
   ================  ======  ===========================================================
   noise_smoke       4       Default window, one noisy channel, the bank read and
                             released, one decision and its mask
   noise_main        4       Six phases of random settings (window inside the gap,
                             empty or clamped at 3546, intervals of one or two orbits,
                             threshold 2 to 30, ``NOISE_AUTOMASK`` on and off, limit 1
                             to 8), committed at a BCR or at a wrap, two noisy channels
                             per phase at 0.2% or 10% to 100%, bank reads of eight
                             channels and releases by I2C and fast command,
                             ``AUTO_MASK`` clears, ``CMD.CLEAR``, streaming on in the
                             middle phases, the whole bank read at the end (two seeds)
   noise_limit       4       Eight channels noisy in one interval with
                             ``NOISE_MASK_LIMIT`` 3. The three lowest are masked, five
                             flagged, ``NOISE_FLAG_CNT`` 5 and ``LIMIT_HIT``, flagged
                             again in the next interval. ``CMD.CLEAR`` clears the flags
                             and counters but not ``AUTO_MASK``. Two masked channels
                             quiet and cleared leave room for the next two. A commit of
                             limit 2 below the three bits set clears none and sets none,
                             and two more clears leave room for one. Every decision is
                             compared with the sets the test keeps itself
   noise_commits     4       A chain of commits at wraps with intervals of four orbits.
                             Each ``NOISE_*`` setting changed at the end of an
                             interval's first orbit cuts it, with no decision although
                             a channel made noisy at the interval's start counts above
                             the threshold and is unmasked, then changed back at the
                             end of the next interval's second orbit (a second cut, or
                             a length end after ``NOISE_PERIOD`` 1). Then a commit of
                             unchanged values (no cut, its boundary counts), a commit
                             at a length end (no cut, a decision) and a commit at that
                             decision's boundary (the decision applies, the interval is
                             cut). ``BANK_CUT`` and ``NOISE_CUT_CNT`` read after each
                             cut
   noise_release     4       An empty bank (counts read 0, a release ignored), a cut
                             interval filling it, a bank held over three interval ends
                             (``NOISE_SKIP_CNT`` 3, counts unchanged), a release in
                             mid-interval and the next interval's number, releases
                             completed in the crossing before an interval end (taken)
                             and in the end crossing (skipped, then released),
                             ``CMD.CLEAR`` leaving the bank and numbers alone
   noise_target      16      Target (section 10.3)
   ================  ======  ===========================================================

The noise monitor corner tests are given in the following table. Each one
runs at 4 boards under light tracks, noise and L1As made only for colliding
crossings, so that the orbit gap holds the pulses the test places and no
others.

.. table:: Noise monitor corner tests

   ====================  ======  ===========================================================
   Test                  Boards  Content
   ====================  ======  ===========================================================
   noise_threshold_edge  4       Intervals of two orbits and a threshold of 4 to 9. One
                                 channel crosses the threshold by its last edge, in bin 39
                                 of the last quiet crossing (BCID 3546 of the second orbit),
                                 after an edge in bin 0 of the first quiet crossing and two
                                 edges in one word. A second channel ends exactly at the
                                 threshold, with edges in BCIDs 3443 and 3547 that do not
                                 count. The first is masked at the first boundary 1,024
                                 cycles after the end and not before, seen in the trigger
                                 map and an event around that boundary. The second is
                                 neither masked nor flagged
   noise_tp_window       4       TP_DELAY coarse 7 and fine 39 on every board, TP_WIDTH 63,
                                 the strobe returned 320 bins (199.7 ns) late on one board.
                                 A gap pulse and a TP with edges in their release crossing
                                 (counted), the first busy crossing, the last crossing of
                                 the margin (not counted) and the one after it (counted).
                                 A CAL burst of 53 pulses 2 crossings apart over the whole
                                 quiet window, which skips the gap pulse, and one from
                                 before the window to inside it with edges at the end of
                                 its margin. No pulse edge is counted, and the whole bank
                                 is read after each case
   noise_early           4       A board calibrated to COARSE_OFF 11 to 15, with tracks of
                                 the next orbit's first four bunches, and probe channels at
                                 COARSE_OFF 15, FINE_OFF 39 and PHASE 39, so that an edge
                                 of BCID 3547 is assigned to BCID 0 of the next orbit. Only
                                 the edge of BCID 3546 counts. NOISE_LAST written as 3563
                                 by fast command and 0x0FFF by I2C reads back 3546 from the
                                 shadow and the active copy, with ``RANGE_ERR_CNT``, and the
                                 case is repeated under the committed value
   noise_clear_meet      4       Five channels masked at one boundary B1. An I2C clear
                                 completing in (B1, 0) and a fast-command clear decoded in
                                 B1-8 meet their channels' new bits, which end masked. A
                                 fast-command clear decoded in B1 acts at B2, in the middle
                                 of a pulse. ``AUTO_MASK`` and the noise status are read in
                                 the orbits after B1, B2 and B3, one read in each. An I2C
                                 clear completing in (B4, 0) + 1 acts at B5 and not at B4,
                                 with ``CMD.CLEAR`` sent while it waits, which leaves
                                 ``AUTO_MASK`` and the clear alone. An I2C clear completing
                                 in (B5, 0) in the middle of a pulse gives a hit from bin 0
                                 of B5. B1 to B5 are consecutive boundaries, and each one
                                 but B3 is read out by an L1A
   noise_upset           4       Four channels masked and then noisy in 20% of crossings.
                                 Six single flips of the AUTO_MASK copies far from a
                                 boundary, two in each copy, on set and clear bits, then
                                 flips in (B, 0), in the load cycle (B, 0) + 1 on the bit
                                 that B clears and in (B, 0) + 2 on the bit that B sets.
                                 Each flip shows in its copy alone and is gone a cycle
                                 later (after the load, all three copies hold the new
                                 mask), the outputs match the model throughout and
                                 ``SCRUB_CNT`` counts each repair once
   noise_reset           4       Two masks and two flags under a limit of 2, the bank held
                                 and a clear waiting, then a reset in the middle of the
                                 quiet window with a count building. The I2C read of
                                 0x0260-0x0266 begun in the first cycle after reset reads
                                 the reset values. Interval 0 from crossing 0, cut at the
                                 first wrap by a commit, holds only the edges after reset.
                                 A second reset with a decision waiting, after which the
                                 first access reads ``AUTO_MASK`` 0 and the decision never
                                 applies
   noise_bcr             4       Intervals of two orbits, a BCR at a wrong count about
                                 1,000 crossings after the start. The boundary it makes
                                 counts as an orbit, and the quiet crossings follow the new
                                 count: edges where the old count had the window do not
                                 count, and those in the moved window do and mask their
                                 channel. Then every BCID up to 3546 quiet, no traffic
                                 hits, and a BCR making a boundary 50 crossings after an
                                 interval end with a decision waiting. The interval ending
                                 there is cut (its noisy channel not masked, the bank reads
                                 ``BANK_CUT``), the decision applies an orbit later, and the
                                 interval ending there decides normally
   noise_mask_pulse      4       One channel per layer on one strip masked at B, each high
                                 at the end of crossing B-1 from a different start (two
                                 crossings back to bin 39 of B-1), under a random
                                 ``DEAD_TIME``. Every hit ends at bin 0 of B, as L1As of
                                 B-1, B and B+1 show against the model, while a neighbour
                                 keeps its whole pulse
   ====================  ======  ===========================================================

10.3 Target
-----------

The noise target runs 16 boards calibrated at k0 = 16, eight channels early
at ``COARSE_OFF`` 13 to 15, 2% occupancy and tracks in colliding crossings
only and a floor of 200 ppm per crossing on every channel. Drift tracking
fires a gap pulse at BCID 3500 in every orbit, and a CAL burst of three
pulses 12 crossings apart is released at BCID 3450 in every orbit with
``TP_COARSE`` 7, so that the edges of its last pulse reach the channels in
the crossings after its busy window. The default window (3444 to 3546)
is used with ``NOISE_PERIOD`` 1, ``NOISE_THRESHOLD`` 3, ``NOISE_MASK_LIMIT``
16 and ``NOISE_AUTOMASK`` 1. Ten channels, one of them early, turn noisy
at random crossings of the first eleven orbits at ten times the threshold
rate of the quiet crossings left by the test pulses (36.6% per crossing).
The run lasts about 42 orbits under L1As, with a BCR in every orbit. The bank is
read and released at interval ends, the noisy and early channels with the
first two boards, and the whole bank once.

The target holds when each of the following holds, each printed as a
``NOISE TARGET`` line. Every noisy channel is masked at the boundary the
model gives for the first interval in which its count exceeds the
threshold. No other channel is masked or flagged, early ones included. No
test-pulse edge is counted, which shows as every ``NOISE_COUNT`` read
equal to the model's count, while pulse edges fall both inside busy
windows and in the eight crossings after them in quiet BCIDs, where a wrong
busy rule would count them. ``AUTO_MASK`` stays within the limit. No hit
of a masked channel reaches the readout after its mask (section 10.1), and
hits of every noisy channel are read out before it.

The targets are given in the following table.

.. table:: Noise monitor targets

   ====================  ===========================================  ============
   Target                Figure                                       Test
   ====================  ===========================================  ============
   Masking of noisy      Every noisy channel masked at the boundary   noise_target
   channels              of its first interval above the threshold
   Quiet channels        No quiet channel masked or flagged, early    noise_target
                         channels included
   Test pulses           No test-pulse edge counted, every            noise_target
                         ``NOISE_COUNT`` read equal to the model
   Limit                 ``AUTO_MASK`` bits within                    noise_target
                         ``NOISE_MASK_LIMIT`` at every boundary
   Masked hits           No hit of a masked channel in the readout    noise_target
                         after its mask
   ====================  ===========================================  ============

The figures and wall times of the ``make test`` stage of one clean
``.ci/run``, which runs eight tests at a time, are given in the following
table.

.. table:: Measured noise monitor target

   ============  ============================================================  =========
   Test          Result                                                        Wall time
   ============  ============================================================  =========
   noise_target  1.51 M cycles. 10 noisy channels, each masked at the          311.1 s
                 boundary of its first interval above the threshold (counts
                 11 to 35 against 3), 3,762 to 9,278 crossings after its
                 noise began. No quiet channel of 246 masked or flagged, the
                 7 quiet early channels included. 29,472 test-pulse edges in
                 busy windows and 8,928 in the eight crossings after them in
                 quiet BCIDs, none unguarded, from 42 gap pulses and 36 CAL
                 bursts. At most 10 ``AUTO_MASK`` bits against the limit of
                 16. 1,585 hits of noisy channels read out before their
                 masks and none after. 2 banks read, one of them whole, and
                 400 noise register words equal to the model
   ============  ============================================================  =========

The other noise tests of the same run reached the features of the following
table.

.. table:: Noise monitor features reached

   ================  ==========================================================  =========
   Test              Result                                                      Wall time
   ================  ==========================================================  =========
   noise_smoke       29 interval ends (1 cut), 4 banks taken, a release at an    49.0 s
                     interval end, 2 decisions with room and 19 beyond the
                     limit
   noise_main        60 interval ends (3 cut), 34 decisions checked, up to 3     107.5 s
                     ``AUTO_MASK`` bits, 9 bank reads and releases, 3 clears, 4
                     ``CMD.CLEAR``, 19,037 frames and 5,223 events
   noise_main_seed2  52 interval ends (2 cut), 47 decisions checked, up to 7     116.7 s
                     ``AUTO_MASK`` bits, 9 bank reads and releases, 4 clears, 4
                     ``CMD.CLEAR``, 17,255 frames and 5,120 events
   noise_limit       Channels 1, 4 and 16 masked and 31, 36, 40, 50 and 53       60.3 s
                     flagged, flagged again without room, 2 then 1 channels
                     masked after the clears, 28 decisions, 51 flags counted
   noise_commits     16 commits, 13 intervals cut (12 by a changed setting, one  67.6 s
                     at a decision's boundary), 2 commits at a length end, no
                     cut by unchanged values, 16 channels made noisy
   noise_release     A bank held over 3 interval ends, releases completed in     44.0 s
                     the crossing before an end (taken) and in the end crossing
                     (skipped), 16 intervals
   ================  ==========================================================  =========

10.4 Limits
-----------

The readout scan sees the crossings that L1As and frames read out, about
one in fifteen in the target. The trigger map of the other crossings is checked
only through the primitives, which the scoreboard compares in every
crossing. A whole-bank read takes many orbits at 16 boards, and the
intervals that end meanwhile are skipped, so the target reads 2 of its
banks. The counts of the other
intervals are checked only against the threshold, through the decisions
they make.

The test-pulse edges are classed from the strobe edges on ``m_tp_samples``
and the testbench's own channel delays, so an edge that merges with another
pulse on the channel is still counted in its class.

The model applies an I2C write once the acknowledge of its low byte has been
sampled, about two SCL half periods after the write completes. The noise
registers are compared with a value history and are not affected, but
``DROP_CNT`` has none. A probe run outside the test list, with four channels
pulsing in every crossing, read 15 to 21 more drops after each I2C
``CMD.CLEAR`` in the block than in the model. noise_main therefore pauses its noisy channels for 30 crossings
before each ``CMD.CLEAR``.

The main tests do not reach an interval cut by a waiting decision (a BCR
at a wrong count), a reset in mid-interval, a mask or clear in the middle of
a pulse, or a clear and a new bit of one channel at one boundary. The corner
tests reach each of them at 4 boards (noise_bcr, noise_reset,
noise_mask_pulse and noise_clear_meet). The target runs
one setting of the monitor with streaming off. Each test runs at one seed,
noise_main at two.

11 Regional Readout Requests
============================

11.1 Environment
----------------

The model follows section 18 of the specification. It decodes R3 frames in
the used-frame stream, pauses an active write on a nonzero mask and counts a
mask of 0, keeps the FRAME_LOSS condition from the crossings without a used
frame, and stamps, queues, releases and numbers every R3 as the timing unit
does. The R3 reads record T from the model's record stream through the same
intake timing as a window record, and its buffer decision at (r, 9) counts
the buffers whose packet trailers the monitor has seen less than two cycles
before, so every lost R3 and every pending LOST and FRAME_LOSS flag is
predicted. The model builds every packet word, with the region's hits, COUNT
and masked map words, and predicts the packer's choice at every boundary, so
the descriptor-in-use counts of section 9.2 follow it.

The scoreboard splits ``m_data`` by header marker into events, frames and
packets and checks every word of each against the model, packets in request
order. At every new unit it checks the kind against the predicted choice, and
in every cycle it checks the handshakes of both descriptor queues at the
packer's ports against the predicted take cycles. For 50 cycles before and
1,000 cycles after an irregular strobe the choice and the take cycles are
not checked, while the packet words and their order still are (KI-64). At
the end of a test every numbered R3 must have given exactly one packet or one
predicted loss. The tests also check every packet without the model:
markers, hits only inside the region and in slot order, map bits outside the
region cleared and matching COUNT, the trailer, and request numbers that
skip only where header 1 carries LOST.

The command driver sends R3 frames alone or with other command bits, inside
an addressed write at a chosen frame, with a double error or as a missing
frame, and random R3s at a Poisson mean with random masks. With
``frame_every_crossing`` set it sends an idle frame in every crossing without
a command, which the FRAME_LOSS checks need (section 18.1).

11.2 Tests
----------

The regional readout tests are given in the following table. Every test runs
under the scoreboard at 4 boards and fails when the case it names is not
reached.

.. table:: Regional readout tests

   ================  ============================================================
   Test              Content
   ================  ============================================================
   r3_basic          R3s alone with random masks and ``R3_LATENCY``, two seeds
   r3_l1a            R3s with L1As, in the same frames too
   r3_stream         R3s with streaming and L1As
   r3_backpressure   R3s, L1As and frames with the serializer held low at random
   r3_reset          Reset under R3 traffic with packets in flight
   r3_first_access   A read of every R3 register in the first cycle after reset
                     ends
   r3_write_pause    An R3 inside an addressed write at each of its eight frames
                     (DR-20)
   r3_dbe            A double-error R3 frame: no number taken, FRAME_LOSS on the
                     next packet (DR-21)
   r3_lost           Lost R3s at a full buffer pool, the LOST flag on the next R3
                     that takes a buffer, ``R3_BUFFERS`` 1 and 16 (DR-18, DR-22)
   r3_mask0          Mask 0 inside and outside a write
   r3_records        R3s reading a no-data, a truncated and a double-error record
   r3_latency_ends   ``R3_LATENCY`` 16 and 480
   r3_commit         Commits of ``R3_LATENCY`` and ``R3_BUFFERS`` with R3s queued
   r3_bcr_ecr        R3s in the crossing of a BCR and of an ECR
   r3_strobe         Wrong-phase strobes with R3s in flight
   ================  ============================================================

The units have tests of their own. The timing unit tests (``timing_r3_*``)
check decode, the write pause, FRAME_LOSS, stamps, release and numbering
against the testbench's own model of section 18.1. The matcher tests
(``match_r3_*``) check the R3's record and the queue and wait bounds with
L1As, stream requests and R3s in every crossing. The derandomizer and packer
tests (``derand_r3_*``) check every packet word, lost R3s and their flags,
``CMD.CLEAR`` in the cycle of a lost R3, the choice at every boundary and the
return of every buffer against the testbench's own model of sections 18.4 to
18.6.

11.3 Cover points
-----------------

The cover points of the regional readout are a packet with each header flag,
a LOST flag delivered after a loss, a packet alternating with an event or a
frame, an R3 and an L1A in one frame, and a write paused after each of frames
1 to 7, 17 bins in all. Only the regional readout tests print them, and
a bin counts as hit when one passing test that prints it hit it.

11.4 Targets
------------

The targets run 16 boards at 2% occupancy with 1 MHz Poisson L1As at
2-crossing spacing and R3s at a Poisson mean of one per 10 crossings with
random masks, and every event, frame and packet must match the model. Their
results in the ``make test`` stage of one clean ``.ci/run`` are given in the
following table.

.. table:: Regional readout targets

   ================  ==================================  ===============================================
   Test              Target                              Result
   ================  ==================================  ===============================================
   r3_target_half    1 and 2: streaming off, one word    Met. 20,002 events, none lost or busy. 79,575
                     every two cycles, 20,000 L1As,      packets, none lost. Trailer latency 18.1
                     zero lost or busy events and zero   crossings at most, 3.30 on average, none over
                     lost packets, every trailer within  64
                     64 crossings of its release
   r3_target_stream  3: streaming on, one word per       Met. 21,971 crossings, no lost frame, no lost
                     cycle, 20,000 crossings or more,    packet, no busy event
                     zero lost frames, lost packets and
                     busy events
   r3_target_every   4: an R3 in every crossing with     Met. No busy event. 12,344 packets lost, each
                     mask 0xF, one word every two        as the model predicts
                     cycles, zero busy events, packets
                     lost only as the model predicts
   ================  ==================================  ===============================================
