.. ===========================================================================
.. design_review.rst : review findings and the runs that cover them
.. ===========================================================================

=====================================
Clarksdale-TTC Design Review Findings
=====================================

1 Method
========

The plan was reviewed against the requirements by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. Each finding below was a fault of
the plan that a concrete case could show. The fix is in the specification and
the RTL, and the last column names the test or run that covers it. Tests are
entries of the test lists and run with ``make test``.

2 First Review
==============

The findings of the first review are listed in the following table.

.. table:: First review

   ====  ===============================================  ========  ==========================================  ==============================
   ID    Failing case                                     Severity  Fix                                         Covered by
   ====  ===============================================  ========  ==========================================  ==============================
   DR-1  A test pulse on all boards puts 256 hits in one  High      Fine-time histogram fed from the pops of    ``scanmon_swap``,
         crossing. The record keeps 32, so a histogram              all channels through per-channel slots and  ``scanmon_rec_first``,
         fed from records never counts channels 32 to               read-modify-write engines. Increments       ``deskew_directed``
         255, and a burst across a swap has no bank.                carry their bank.
   DR-2  The L1A delay changes from 12 to 2 under L1As    High      Commands stamped with their target at       ``timing_delays``,
         two crossings apart. Two L1As meet in one                  decode and released from in-order queues,   ``timing_random_seed1``
         crossing or leave out of order. Skews A and B              one per type and crossing.
         have the same fault.
   DR-3  L1_LATENCY changes while an L1A waits in the     High      T and the window are fixed at decode.       ``timing_delays``,
         matcher queue, so it reads the wrong crossings.            Test-pulse settings latch at release.       ``config_commit``,
                                                                                                                ``tpgen_boards4_seed1``
   DR-4  The serializer stalls or large events arrive at  High      Busy L1As merge into runs at the queue's    ``derand_stall``,
         the minimum spacing. The descriptor queue fills            tail, expanded one event per L1ID by the    ``derand_full``
         and an L1ID is skipped.                                    packer.
   DR-5  Reset under traffic. The first L1As point at     High      No-data records for crossings not written   ``l1buf_random``,
         ring entries written before reset, histograms              since reset. Both histogram banks swept     ``reset_traffic``,
         keep old counts and the phase starts off the               after reset. Nothing accepted before the    ``scanmon_swap``,
         strobe.                                                    first strobe.                               ``timing_reset``
   DR-6  Fine offset and phase written as 63, window      High      Ranges enforced at the shadow write. A      ``cfg_seed1``,
         length 6, and dead time 0 with the word 0101.              second edge in one word sets the double     ``deskew_directed``
                                                                    flag.
   DR-7  A swap during a phase scan. Three-bunch counts   Medium    The swap latches crossing S. An L1A's       ``scanmon_swap``
         arrive one level-1 latency after the records,              counts go to the new bank exactly when
         so old-phase data land in the new bank.                    T is at least S, and the old bank freezes
                                                                    after S+512.
   DR-8  A pending queue of 4 at coarse offset 15 drops   Medium    Depth 6, with push and removal cycles       ``deskew_directed``,
         about 4e-4 of the hits.                                    stated exactly so the model reproduces      ``deskew_dense_seed1``
                                                                    every drop.
   ====  ===============================================  ========  ==========================================  ==============================

3 Second Review
===============

The second review found the cases in the following table. Each held for the
plan.

.. table:: Second review

   ====  ===============================================  ========  ==========================================  ==============================
   ID    Failing case                                     Severity  Fix                                         Covered by
   ====  ===============================================  ========  ==========================================  ==============================
   SR-1  An ECR during a merged busy run. Later events    High      A busy L1A joins the tail run only when     ``derand_ecr``,
         of the run carry L1IDs that continue the old               its L1ID follows it. Otherwise it opens a   ``derand_run_lost``
         count, and a 24-bit count wraps.                           run in 16 reserved entries. The count is
                                                                    32 bits.
   SR-2  Synthesis merges the three configuration         High      Each copy is a separate module kept apart   ``make synth`` copy count,
         copies, which share clock, reset and next                  through synthesis. Synthesis fails when a   ``cfg_seed1``
         value. Every planned check still passes.                   copy loses its flops.
   SR-3  A delayed commit strobe copies a shadow write    High      Shadow writes from the boundary until the   ``cfg_seed1``,
         made after the boundary into the active                    last group has switched are held and        ``config_commit``
         register.                                                  applied afterwards.
   SR-4  The L1ID of an L1A near an ECR differs between   Medium    The L1ID is taken at release. An ECR        ``timing_evcnt``,
         decode and release.                                        released in the same crossing acts first.   ``evcnt_rollover``
   SR-5  The histogram frame buffer holds one fine time   High      Two waiting increments per channel, and     ``scanmon_swap``
         per channel, so background hits during a                   the engines serve channels holding two
         test-pulse drain are lost.                                 first.
   SR-6  Two tracks whose roads touch form one run and    High      Runs are cut into segments of 2W+1 roads,   ``coinc_boards4_seed1``,
         give one candidate at a strip neither hit.                 one candidate each.                         ``coinc_boards16_seed1``
   ====  ===============================================  ========  ==========================================  ==============================

4 Release Read
==============

A read of the RTL, the test lists and the coverage report found the cases
in the following table. Each was fixed in the specification and the RTL, and
the covering test failed on the design as it stood.

.. table:: Release read

   ====  ===============================================  ========  ==========================================  ==============================
   ID    Failing case                                     Severity  Fix                                         Covered by
   ====  ===============================================  ========  ==========================================  ==============================
   RR-1  L1As in every crossing with no-data windows      High      Record writes take the slot storage port    ``l1a_dense``,
         and the serializer always ready. Packer reads              first and a packer read waits a cycle, so   ``derand_random``,
         hold matcher records back, the 16-entry L1A                every record is taken once its L1A is       ``make formal``
         queue fills and 15 L1As leave no event.                    decided. The queue bound is proved.
   RR-2  A strobe at a wrong phase. A deskew record is    High      Each level-1 record stores bits 15:9 of     ``strobe_l1a``,
         skipped and its neighbour written twice, and               its crossing, and a read whose entry        ``l1buf_random``
         the skipped ring entry returns the record of               holds another crossing is no-data and
         the crossing 512 earlier.                                  counted. Deskew records are numbered by
                                                                    count, and the record whose crossing A+2
                                                                    was cut short is void.
   RR-3  A window record read after the ring overwrote    Medium    Such a read is no-data and counted in       ``l1buf_random``,
         it returns newer data.                                     ``L1_STALE_CNT``.                           ``ready_held``
   RR-4  A shadow register flips in the 36 cycles         Medium    Each commit group is checked again in its   ``cfg_seed1``
         between the commit's parity check and the                  own load cycle and keeps its old values
         load of its group, and reaches the active                  when the check fails, counted in
         copies unchecked.                                          ``LOAD_ERR_CNT``.
   RR-5  Reset released with SCL high and SDA low. The    Medium    The filter restarts low, and a START needs  ``cfg_seed1``,
         target takes it for a START and acknowledges               a filtered idle bus before it.              ``i2c_reset_states``
         the next byte.
   RR-6  An I2C and a fast-command write complete in one  Low       The completion cycle of an I2C write is     ``write_race``
         cycle. The order cannot be tested because the              given in port cycles from the SCL pin.
         I2C completion cycle was not specified.
   RR-7  A register-array RAM of 40, 160 or 223 words     Low       Addresses at or above the depth read        ``wrap_ram_sp_odd_flops``,
         read past its end gives x in simulation and                zeros.                                      ``make elab``
         any value in the netlist.
   RR-8  More than 15 ECRs within one readout stall. The  High      A busy L1A that joins a full queue's tail   ``derand_ecr_stall``,
         16 run entries are used up, a busy L1A at 128              run out of sequence flags the run L1ID_NA.  ``derand_ecr_stall_macros``
         entries joins the tail run anyway, and its                 Its event and every later one of the run
         events carry other L1As' L1IDs.                            carry L1ID_NA and L1ID 0 in header 0 and
                                                                    in the trailer.
   ====  ===============================================  ========  ==========================================  ==============================

5 Streaming Review
==================

The specification of the triggerless streaming readout was reviewed the same
way, against the requirements and the plan, together with finding DR-9 of the
plan's own review. IDs DR-10 to DR-13 belong to the plan's review of drift
tracking and are in section 6.

.. table:: Streaming review

   =====  ===============================================  ========  ==========================================  ==============================
   ID     Failing case                                     Severity  Fix                                         Covered by
   =====  ===============================================  ========  ==========================================  ==============================
   DR-9   Streaming with the serializer taking one word    High      Frames hold at most ``STREAM_SLOTS`` slots  ``stream_target_half``,
          every two cycles, 5 words per crossing against             (default 8), and an L1A may take any free   ``stream_lost_slots``
          the 6.9 of the frames. Frames back up until the            slot. A frame that finds no slot it may
          free slots sit at ``BUSY_THRESHOLD``, so                   take is lost, counted and flagged.
          ``m_busy`` is high most of the time from frames
          alone and L1As become busy. With
          ``BUSY_THRESHOLD`` 0 frames take all 16 slots.
   DR-14  ``STREAM_SLOTS`` written as 16, its clamped      Medium    Range kept at 0 to 16, which the feature    ``stream_slots_commit``,
          maximum, with the half-rate serializer. Frames             requires. The specification states that     ``stream_target_half``
          fill every slot and every L1A is busy, the case            above 8 L1As can become busy at the half-
          of DR-9. Any value above 8 leaves L1A events               rate link, and that frames holding slots
          fewer slots than their wait behind the frames              at a lowering commit keep them until their
          needs. A commit from 8 to 2 leaves 8 frames                trailers transfer.
          holding slots, against "frames hold at most
          ``STREAM_SLOTS``".
   DR-15  Frame n is lost, ``CMD.CLEAR`` is written and    Low       A lost-pending bit is set by a lost frame   ``stream_lost_clear``
          frame n+1 takes a slot. The lost flag "clears"             and cleared by reset and by the next frame
          once a header carries it, yet ``STREAM_LOST``              that takes a slot, which carries it.
          is a sticky bit cleared by ``CMD.CLEAR``. Bit              ``CMD.CLEAR`` leaves it alone, and only
          27 of frame n+1 and ``READOUT_STATUS`` bit 2               ``CMD.CLEAR`` clears ``STREAM_LOST``.
          after it each have two readings.
   DR-16  A full frame ends at L and BCRs are released in  Low       State the premise as tiling: stream         ``stream_bcr_short``,
          L+1, L+2 and L+3. Stream requests of 4, 1, 1               requests released in any n consecutive      ``match_stream_short``
          and 1 records leave in four consecutive                    crossings read at most n+3 records.
          crossings, so with L1As of 6 reads the four                Constrain the proof's stream requests the
          crossings need 31 reads, not the stated 28. The            same way. The proof does not close, a   
          proof is stated with stream requests in every              known issue, and the bound is asserted in
          crossing, where requests of 4 records need 10              simulation.
          reads per crossing against 9 and overflow the
          queue of 16.
   DR-17  A wrong-phase strobe cuts crossing r to 2        Low       Each decision is specified in the cycle     ``stream_strobe_cut``
          cycles, a stream request and an L1A are                    after its phase (8 for an L1A, 1 for a
          released in r and a trailer transfers in                   stream request) of its release crossing,
          (r, 1). The decisions of (r, 2) and (r, 9)                 which is (r+1, 0) after a cut right after
          cannot be taken and only "wait", so whether the            that phase. A decision cut off before it
          frame and the L1A find the freed slot depends              follows the same phase of the next
          on an unspecified cycle.                                   crossing, in release order.
   =====  ===============================================  ========  ==========================================  ==============================

6 Drift Tracking Review
=======================

The findings of the plan's review of drift tracking are fixed in section 16
of the specification. Each is covered by the tests named in the following
table.

.. table:: Drift tracking review

   =====  ===============================================  ========  ==========================================  ==============================
   ID     Failing case                                     Severity  Fix                                         Covered by
   =====  ===============================================  ========  ==========================================  ==============================
   DR-10  ``GAP_BCID`` 3563 puts the pulse's hits in       High      A gap pulse fires only when                 ``drift_gap_late``,
          BCID 0 to D-1 of the next orbit, among                     ``BCID(G) + D + 5 + P`` stays within 3563   ``tpgen_boards4_seed1``
          collisions. ``GAP_BCID`` 3540 with D = 10 ends             with the values in force at G (P = 4),
          the walk after the boundary, so moves apply one            otherwise it is skipped and counted.
          orbit late and a channel can swing by one bin
          for ever.
   DR-11  A ``PHASE`` commit makes every gap-pulse error   High      The error is taken with the ``PHASE`` in    ``drift_phase_tpdelay``,
          move with it, and the tracker undoes the phase             force at G, which is the one at every raw   ``drift_phase_scan``
          change or a phase scan. A ``TP_DELAY`` change              crossing of a non-void pulse. Gap pulses
          for a calibration run moves physics offsets.               use the mask, delays and width latched at
                                                                     the enabling commit.
   DR-12  Noise on a board outside the mask, or an early   High      Only boards of the latched mask are         ``drift_mask_noise``,
          noise hit on a pulsed channel, walks offsets at            sampled. The entry nearest the target       ``drift_random``
          random.                                                    counts, only within ``DRIFT_CAPTURE``, and
                                                                     every other entry is counted as rejected.
   DR-13  A wrong-phase strobe while the pulse's hits      Medium    A pulse is void for every channel when an   ``drift_strobe``
          arrive leaves their data unspecified, and a                irregular strobe falls in crossings
          move is permanent, so the model and the                    G+D-21 to G+D+5, which holds every strobe
          hardware part for the rest of the run.                     that can reach an entry of the four
                                                                     crossings, or an orbit boundary falls in
                                                                     G+1 to G+D+5. It is counted in
                                                                     ``GAP_VOID_CNT``.
   =====  ===============================================  ========  ==========================================  ==============================

The specification of drift tracking was then reviewed the same way as the
streaming readout, for cases that the text left undecided or that a model
and the block could read two ways. Its IDs start at DR-33, because DR-18 to
DR-32 belong to the plan's review of the regional readout, the command-input
failover and the noise monitors. The findings and their fixes are given in
the following table.

.. table:: Drift specification review

   =====  ===============================================  ========  ==========================================  ==============================
   ID     Failing case                                     Severity  Fix                                         Covered by
   =====  ===============================================  ========  ==========================================  ==============================
   DR-33  ``DRIFT_TARGET`` 30, ``PHASE`` 39 and a hit 12   High      Four crossings, G+D-1 to G+D+2, are         ``drift_phase_scan``,
          bins late put the entry in G+D+2, outside the              measured, which hold every entry within     ``drift_boards4_seed1``
          three measured crossings, so ``PHASE`` changes             the capture window for any ``PHASE`` and
          which entries are samples.                                 target. The skip, void and ready times
                                                                     move out by one crossing.
   DR-34  A ``CH_CFG`` write completes in (B, 0) + 1 at a  High      A boundary that takes moves holds later     ``cfg_seed1``,
          boundary with moves and no commit, and the move            writes and applies them after the moves,    ``drift_sw_pending``
          overwrites it in (B, 0) + 2 without a count.               also without a commit.
   DR-35  A commit is taken but its deskew group fails,    Medium    A move is dropped for a channel written     ``cfg_seed1``,
          so the software value never reaches the copies             since the last deskew load or whose shadow  ``drift_upset``
          and a later move overwrites it. A move also                fails its parity check, and the move's own
          repairs a shadow upset that should refuse the              shadow write is not a write.
          next commit.
   DR-36  ``GAP_BCID`` 3555 with D = 0 passes the skip     Medium    A pulse is also skipped when                ``drift_gap_late``,
          rule, yet a channel at coarse 15 takes the                 ``BCID(G) + 25`` passes 3563, the latest    ``tpgen_boards4_seed1``
          pulse's hit to BCID 16 of the next orbit.                  crossing a pulse hit can be assigned to.
   DR-37  A TP whose release step a cut delays into the    Medium    A TP or CAL that reaches the generator in   ``drift_cal_meet``,
          gap decision cycle fires beside the gap pulse.             the decision cycle or later in the busy     ``tpgen_boards16_seed1``
                                                                     window is ignored and counted.
   DR-38  A TP in the crossing of a skipped gap pulse,     Medium    A skipped pulse makes nothing busy and      ``drift_gap_late``
          and a pulse skipped for two reasons, have two              adds exactly one to ``GAP_SKIP_CNT``.
          readings.
   DR-39  The cycles in which the drift counters and       Medium    Each counter's cycle is given (16.1 to      ``drift_random``,
          ``DRIFT_NET`` change are not given, so a clear             16.4), and the model judges reads against   ``cfg_seed1``
          during the walk has no single outcome.                     the history of its values.
   DR-40  A commit with ``DRIFT_EN`` 1 whose load group    Medium    An enabling commit is one whose load        ``cfg_seed1``,
          fails: whether it enables, and which mask it               changes the active ``DRIFT_EN`` from 0 to   ``drift_random``
          latches, is open.                                          1, and it latches the active values.
   DR-41  A strobe 22 crossings before the measured ones   Low       Known issue KI-18 of the test plan. The     (none)
          starts a chain of noise hits each within the               void window covers one dead time after an
          dead time of the last, which reaches an entry.             unspecified entry.
   DR-42  ``DRIFT_AVG`` lowered mid-block decides a        Low       S and N clear at a commit that changes the  ``drift_boards4_seed2``
          channel whose mean is below the threshold.                 active ``DRIFT_AVG``.
   DR-43  A BCR removes G from an orbit, or leaves a       Low       Such an orbit has no pulse and counts       ``drift_strobe``,
          pulse's moves waiting for a whole orbit.                   nothing, and waiting moves skip the next    ``drift_boards16_seed1``
                                                                     gap pulse until a boundary takes them.
   DR-44  A wrong-phase strobe right after the gap         Low       The strobes of a pulse or burst whose busy  ``drift_strobe``
          decision shifts the generator's crossing count,            window holds an irregular strobe are left
          so the gap strobe comes one crossing late.                 open from (X-1, 0) on (section 2.1). The
                                                                     hits they cause are ordinary hits.
   =====  ===============================================  ========  ==========================================  ==============================

7 Failover Review
=================

The plan's review of the command-input failover found the cases below. The
fixes are in section 4.8 of the specification. DR-45 came from working the
DR-23 fix through a link one crossing late that repeats a command frame. The
findings, their fixes and the runs that cover them are given in the
following table.

.. table:: Failover review

   =====  ===============================================  ========  ==========================================  ==============================
   ID     Failing case                                     Severity  Fix                                         Covered by
   =====  ===============================================  ========  ==========================================  ==============================
   DR-23  Input B one crossing late, and A has a double    High      A mismatch (both usable, data differ)       ``failover_b_late``,
          error in the crossing after an L1A. B's clean              makes the standby untrusted until an        ``failover_b_early``,
          copy of the previous L1A is used, and the L1A              agreement. ``OFFSET`` shows the inputs one  ``failover_write``
          is released twice. A write across a dying                  crossing apart.
          input gets a repeated nibble.
   DR-24  A 3-bit burst turns the active input's idle      High      Frame choice: clean active, clean standby,  ``failover_a_faults``,
          frame into a corrected L1A while the standby's             corrected active, corrected standby.        ``failover_target``,
          frame is clean, and the corrected frame wins.                                                          ``fsel:choice``
   DR-25  A link stuck at 0x0000 with valid high checks    High      Frames travel XORed with 0x5A35, so both    ``failover_stuck``,
          as a clean idle frame forever, and 0xFFFF as a             stuck values check as double errors. An     ``failover_dead``,
          frame with every command.                                  input is down after ``FAILOVER_LIMIT``      ``failover_target``
                                                                     crossings without a clean frame.
   DR-26  What a commit does to the active input while     Medium    The active input moves to                   ``failover_commits``,
          failed over, whether the health runs count with            ``FCMD_PRIMARY`` only at a commit that      ``fsel:active``
          ``FAILOVER_EN`` off, and which of a switch and             changes it or clears ``FAILOVER_EN``,
          a commit wins in one crossing, were undefined.             never onto a down input. Runs always
                                                                     count. The commit wins.
   DR-27  ``FRAME_DBE_CNT`` with two inputs: a double      Medium    The released counters count the used frame  ``failover_both_faults``,
          error on A covered by B, double errors on both,            and the crossings without one. Per-input    ``failover_a_faults``
          and a missing A with a double-error B had no               counts are new registers.
          defined count.
   DR-45  B one crossing late, and the stream repeats a    High      An agreement also needs both inputs'        ``failover_b_late``,
          command frame in two crossings. Both inputs                previous frames usable and different from   ``failover_b_early``
          then carry equal clean command frames in one               the agreed frame, which a link one
          crossing, trust returns, and the next crossing             crossing apart never meets.
          with a corrected active frame uses B's stale
          copy.
   =====  ===============================================  ========  ==========================================  ==============================

8 Noise Monitor Review
======================

The findings of the plan's review of the noise monitor are fixed in section
17 of the specification. Each is covered by the tests named in the following
table.

.. table:: Noise monitor review

   =====  ===============================================  ========  ==========================================  ==============================
   ID     Failing case                                     Severity  Fix                                         Covered by
   =====  ===============================================  ========  ==========================================  ==============================
   DR-28  A channel at ``COARSE_OFF`` 2 sees its hit of    High      ``NOISE_LAST`` defaults to 3546 and is      ``noise_early``,
          the next orbit's bunch 0 in raw crossing 3562,             clamped there, since a raw crossing up to   ``noise_target``
          inside a quiet window of 3444 to 3563. Early               17 before the orbit's end holds hits of
          channels look noisy, 16 good channels are                  the next orbit's first bunches.
          masked and the limit then stops the real ones.
   DR-29  An edge in the last cycle before the boundary    High      A decision applies at the first boundary    ``noise_threshold_edge``,
          is counted only at (B,0), the cycle in which               whose (B,0) comes at least 1,024 cycles     ``noise_limit``,
          the mask would have to be in force, and the                after the interval's end, in ascending      ``noise_target``,
          plan gave two boundaries for one decision.                 channel order up to the room under          ``noise_unit_decide``,
                                                                     ``NOISE_MASK_LIMIT``.                       ``noise:limit_take``
   DR-30  A mask kept in ``CH_CFG`` is erased by a         High      A separate triplicated and scrubbed         ``noise_clear_meet``,
          software write held across the boundary, an                ``AUTO_MASK``, set only by the monitor,     ``noise_upset``,
          I2C read-modify-write spanning it or a drift               cleared only by software at the next        ``cfg_seed1``,
          move at the same boundary, or loses the move.              boundary and ORed with ``CH_MASK``.         ``noise:hold``
                                                                     ``CMD.CLEAR`` leaves it.
   DR-31  Reading 256 counts over I2C takes about 52       Medium    The readable bank is held until             ``noise_release``,
          orbits, so a bank swapped at every interval                ``CMD.NOISE_RELEASE``, carries its          ``noise_main``,
          mixes intervals in one read.                               interval number, and an interval that       ``noise_target``
                                                                     ends while it is held is counted in
                                                                     ``NOISE_SKIP_CNT``.
   DR-32  A commit of ``NOISE_PERIOD`` from 16 orbits to   Medium    Settings are latched at the interval's      ``noise_commits``,
          2 five orbits into an interval: an equality                start, a commit that changes one cuts the   ``noise_bcr``
          compare never ends the interval and quiet                  interval with no decision, and the length
          channels pass the threshold.                               is compared by at least.
   =====  ===============================================  ========  ==========================================  ==============================

9 Regional Readout Review
=========================

The findings of the plan's review of the regional readout request are fixed
in section 18 of the specification. Each is covered by the tests named in the
following table.

.. table:: Regional readout review

   =====  ===============================================  ========  ==========================================  ==============================
   ID     Failing case                                     Severity  Fix                                         Covered by
   =====  ===============================================  ========  ==========================================  ==============================
   DR-18  Packets inside the 16 event slots with a cap of  High      Packets have ``R3_BUFFERS`` single-record   ``r3_target_half``,
          2: a 20-word event holds a half-rate link for              buffers in rows 128 to 143 of the slot      ``r3_lost``
          40 cycles, R3s in c and c+1 take both slots and            store, outside the event slots. L1As and
          an R3 in c+2 is lost, about 1% of packets at               frames keep all 16 slots.
          one R3 per 10 crossings. A larger cap takes
          slots from L1As.
   DR-19  Strict packet priority with an R3 in every       High      Bounded priority: a packet goes first       ``r3_target_every``,
          crossing and mask 0xF at a half-rate link: a               unless the unit just sent was a packet and  ``r3:wait``
          packet always waits at a boundary, the event at            an event or frame waits, so the two kinds
          the head never starts, and after about 12 L1As             alternate.
          every L1A is busy.
   DR-20  An R3 needed in crossing d+3 of an addressed     High      An R3 with a nonzero mask pauses an active  ``r3_write_pause``
          write: WR_FIRST without WR_VALID breaks the                write sequence, which neither breaks nor
          write, and delaying the R3 reads the wrong                 advances.
          crossing. About half of the fast-command writes
          meet an R3 at one per 10 crossings.
   DR-21  An R3 frame with a double error is dropped: no   Medium    Numbers count accepted R3s. The FRAME_LOSS  ``r3_dbe``
          number is taken, no loss is counted, and the               flag of header 1 says that a frame was
          next packet carries the number the second                  dropped or missing since the previous
          level expected for the lost one.                           accepted R3, and a lost R3 passes its flag
                                                                     on.
   DR-22  The lost flag on "the next packet that leaves"   Medium    The pending lost flag goes to the next R3   ``r3_lost``
          lands before or after the gap depending on the             that takes a buffer, at its decision, as
          link's timing, which a transaction-level model             for frames.
          cannot predict.
   DR-46  Repeated cut crossings with an L1A in every      High      A request whose crossing ended before its   ``derand_cut``,
          crossing: a request of a cut crossing waits for            decision phase is due at once and goes as   ``derand_refuse``,
          its phase in the next crossing, each cut adds a            soon as it is the oldest undecided one.     ``refuse_sustained``
          crossing of lag that never drains, and at the              Decisions in crossings of full length keep
          16th cut the matcher's queue drops a request,              their cycles. A request is admitted only
          so events read other requests' records.                    while fewer than 16 admitted requests wait
                                                                     for records, so the matcher's queue never
                                                                     overflows, and a refused request becomes a
                                                                     busy event, a lost frame or a lost R3 with
                                                                     the sticky REFUSED flag. Refused requests
                                                                     wait outside the request queue for their
                                                                     decision, and refused L1As then leave as
                                                                     refused runs.
   =====  ===============================================  ========  ==========================================  ==============================
