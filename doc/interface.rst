.. ===========================================================================
.. interface.rst : Clarksdale-TTC port and register specification
.. ===========================================================================

==============================================
Clarksdale-TTC Interface Specification
==============================================

Clarksdale-TTC is the digital core of a 256-channel front-end ASIC for a muon
trigger chamber. It takes four samples per channel per core cycle from the
sampler macros and one 16-bit fast-command frame per bunch crossing. It
delivers per-channel deskew in 0.624 ns bins, bunch-crossing assignment,
3-of-4 trigger primitives at a constant latency, level-1 events on a 32-bit
stream, an optional triggerless stream of every crossing, test-pulse sample words,
timing-scan histograms, drift tracking of the channel offsets from test
pulses in the orbit gap and per-channel noise monitors that can mask a noisy
channel. The block runs on
one 400.8 MHz clock with one synchronous active-low reset.

This document is the contract for the RTL, the reference model and the
tests. Where the RTL and this document disagree, this document decides which
is fixed.

1 Parameters and Conventions
============================

The block is parameterized by the number of 16-channel boards. The default is
the product configuration. Unit tests and proofs use 4 boards.

.. table:: Top-level parameters

   ============  =======  ==========================================
   Parameter     Default  Meaning
   ============  =======  ==========================================
   N_BOARDS      16       Discriminator boards, 16 channels each
   N_CH          256      Channels, ``16 * N_BOARDS``
   N_STRIPS      64       Strips per layer, ``N_CH / 4``
   ============  =======  ==========================================

All ports are sampled and driven on the rising edge of ``clk``. A "port cycle"
is one clock cycle as seen at the ports. Times in this document are port
cycles unless a unit's internal cycle is named. A time written (X, p) is the
port cycle of phase p of crossing X (section 2). Counters are saturating
16-bit unless stated. Reserved bits read as 0 and are ignored on write.

2 Time Base
===========

2.1 Phase counter and crossings
-------------------------------

A bunch crossing is ten core cycles (24.95 ns). The cycle in which
``i_bc_strobe`` is high is phase 0 of a crossing, and the phase counts 0 to 9.
After reset the time base waits for the first cycle with ``i_bc_strobe``
high. That cycle is phase 0 of crossing index 0. Samples and frames
presented before it are ignored, so no command, hit, record, primitive or
event arises before it. The configuration runs from the end of reset. The
I2C target answers (section 13.2), its register writes and reads,
``CMD.CLEAR`` and the scrub act as usual, and a ``CMD.COMMIT`` or
``CMD.SWAP`` is armed and can take effect at crossing 0 (sections 12.2 and
13.4). The sweep of the histogram banks also starts at reset (section 12.2).

The phase counter then runs freely. A strobe in a cycle whose phase would not
be 0, or a missing strobe in a cycle whose phase would be 0, sets the sticky
``STROBE_ERR`` flag and increments ``STROBE_ERR_CNT``. A missing strobe does
not stop the counter, so that cycle is still phase 0 and its frame is
sampled. Apart from the flag and the count it changes nothing, and every
output stays exact.

A strobe at a wrong phase restarts the counter, so that cycle is phase 0 of
the next crossing, X. Crossing X-1 is cut short to L cycles (1 to 9), and its
bins from 4L on never arrive. Every crossing index still gets exactly one
release step, so no command is lost or reordered, and exactly one crossing
record, written in crossing order with BCID(A) in its BCID field. The strobe
has the following effects, and every other hit, record and primitive is
exact.

* Hits near the cut. Time over threshold and dead time run on the samples as
  they arrive, while the absolute bins of section 2.3 skip the missing ones.
  A hit is not specified (it may be missing or extra, and its ToT and double
  flag may differ) when its leading edge lies in the words of the 16 cycles
  before (X, 0) or of the 16 cycles from (X, 0) on, or within ``DEAD_TIME``
  bins after the leading edge of another such hit of its channel. It goes to
  the record of its assigned crossing, up to 17 crossings later, and to the
  primitives and histograms fed from there.
* Record of X-3. It closes while crossing X-1 is cut short, so it is written
  void: MAP, SLOT, COUNT and TRUNC 0, OVERFLOW 1 and BCID(X-3). Its close adds
  nothing to the fine-time histogram.
* Primitives of X-2 and X-1. Their timing and contents are not specified.
* Test pulses. When X falls in the busy window of a TP, CAL or gap pulse,
  the strobes of that pulse or burst on ``m_tp_samples`` are not specified
  from (X-1, 0) on. The hits they cause are ordinary hits of the channel
  inputs.

An extra strobe between two regular ones is two wrong-phase strobes, at X and
at X+1, so it voids the records of X-3 and X-2. A record read from the
level-1 buffer for crossing A is always either a no-data record or the record
written for A (section 8.4), and ``L1_STALE_CNT`` counts no read because of
an irregular strobe. While every ten consecutive crossings include two of
full length, every window record is written before it is read, so no record
becomes a no-data record either. With wrong-phase strobes denser than that,
a window record can be read before it is written, and is then a no-data
record.

2.2 Crossing index and bunch number
-----------------------------------

Two counts label crossings and must not be confused.

.. table:: Crossing counts

   ===============  =====  ==========================================================
   Count            Width  Behaviour
   ===============  =====  ==========================================================
   Crossing index   16     0 at the first crossing after reset, +1 every crossing,
                           wraps modulo 65,536. Addresses every ring. Comparisons
                           between indices use the signed 16-bit difference.
   BCID             12     Bunch counter, 0 to 3563. 0 at crossing index 0,
                           +1 every crossing, 3563 wraps to 0, realigned by BCR.
   ===============  =====  ==========================================================

The BCID of crossing index X, written BCID(X), is the bunch counter's value
during crossing X of the input stream. Data about an older crossing carry the
BCID it had, even when a BCR resynchronization has moved the counter since.

2.3 Sample words and bins
-------------------------

Each channel presents 4 sample bits per cycle. The word of channel ``c`` in
phase ``k`` of crossing ``R`` holds bins ``4k`` to ``4k+3`` of crossing R, bit 0
earliest. A crossing therefore holds 40 bins of 0.624 ns. The absolute bin
number of bin ``f`` of crossing ``R`` is ``40*R + f``. Within a channel the
bit stream is continuous across words and crossings.

2.4 Orbit boundary
------------------

The orbit boundary is the crossing of the input stream whose BCID is 0,
whether the counter wrapped from 3563 or was set by a BCR. The timing unit
marks it for the configuration commit (section 13.4).

3 Ports
=======

The top-level module is ``ctc_top``. Its ports are listed in the following
table. Widths use the parameters of section 1.

.. table:: Top-level ports of ctc_top

   =================  =====  ==============  =================================================
   Port               Dir    Width           Function
   =================  =====  ==============  =================================================
   clk                in     1               Core clock, 400.8 MHz
   rst_n              in     1               Synchronous reset, active low
   i_bc_strobe        in     1               High in phase 0 of every crossing
   i_samples          in     4*N_CH          Channel sample words, channel c at [4c+3:4c]
   s_fcmd_valid       in     1               Input A frame present, sampled in phase 0 only
   s_fcmd_frame       in     16              Input A fast-command frame (section 4)
   s_fcmd_b_valid     in     1               Input B frame present, sampled in phase 0 only
   s_fcmd_b_frame     in     16              Input B fast-command frame (sections 4, 4.8)
   i_i2c_addr         in     7               I2C target address, static pins
   i_scl              in     1               I2C clock, asynchronous
   i_sda              in     1               I2C data in, asynchronous
   o_sda_oe           out    1               Pull SDA low when 1 (open drain)
   m_trig_valid       out    1               Trigger primitive present, one cycle per crossing
   m_trig_bcid        out    12              BCID of the primitive's crossing
   m_trig_count       out    3               Candidates, 0 to 4
   m_trig_strip       out    24              Candidate i strip at [6i+5:6i]
   m_trig_layers      out    16              Candidate i layer mask at [4i+3:4i]
   m_trig_overflow    out    1               More than 4 candidates existed
   m_data             out    32              Readout word
   m_data_valid       out    1               Readout word present
   m_data_last        out    1               Last word of an event or frame (trailer)
   m_data_ready       in     1               Serializer accepts the word
   m_busy             out    1               Free event slots at or below BUSY_THRESHOLD
   m_tp_samples       out    4*N_BOARDS      Test-pulse strobe samples, board b at [4b+3:4b]
   =================  =====  ==============  =================================================

``m_data`` follows the usual valid/ready rules. A word transfers in a cycle
with ``m_data_valid`` and ``m_data_ready`` both high. ``m_data`` and
``m_data_last`` are undefined while ``m_data_valid`` is low. Once ``m_data_valid`` is
high it stays high and ``m_data`` and ``m_data_last`` stay stable until the
transfer. Only reset drops it early. ``m_trig_*`` and ``m_tp_samples`` have
no backpressure.

4 Fast Commands
===============

4.1 Frame code
--------------

Two deserializers carry the same frame stream on inputs A
(``s_fcmd_valid``, ``s_fcmd_frame``) and B (``s_fcmd_b_valid``,
``s_fcmd_b_frame``). Each presents one frame per crossing. Both inputs are
sampled in phase 0 only, of the same crossing. The crossing in which a frame
is sampled is its decode crossing. An input with its valid low in phase 0 has
no frame in that crossing (a missing frame). Section 4.8 chooses, in every
crossing, the one frame whose commands act, and the rest of section 4 speaks
of that used frame. A block wired with input B held at valid low behaves as
the single-input block did.

The frame is an extended Hamming code of 11 data bits and 5 check bits,
sent XORed with the fixed pattern ``FRAME_XOR = 0x5A35``. The receiver XORs
the sampled frame with the pattern and checks the result. Code position
``i`` is bit ``i`` of the result. Position 0 holds the overall parity,
positions 1, 2, 4 and 8 hold the Hamming check bits, and the data bits d0 to
d10 sit at positions 3, 5, 6, 7, 9, 10, 11, 12, 13, 14 and 15 in that
order. The check bit at position 2^j is the XOR of every other position whose
index has bit j set. The overall parity makes the XOR of all 16 bits zero.

The pattern has 8 set bits and syndrome 3, so it is not a codeword. A link
stuck at 0x0000 with its valid high therefore checks as 0x5A35 and one stuck
at 0xFFFF as 0xA5CA, both of even weight with syndrome 3: a double error on
either input, never a clean idle frame or a frame with every command.

The decoder of each input forms the syndrome (the XOR of the indices of all
set positions 1 to 15) and the XOR of all 16 bits. The outcomes are given in
the following table. The counters of the table count the used frame
(section 4.8.3).

.. table:: Frame check outcomes

   ========  ===========  ==================================================
   Syndrome  Total XOR    Outcome
   ========  ===========  ==================================================
   0         0            Clean frame
   any       1            Single error at position "syndrome" (0 is the
                          overall parity bit), corrected. A used corrected
                          frame counts ``FRAME_SBE_CNT`` +1
   nonzero   0            Double error. The frame is dropped whole. A
                          crossing without a used frame in which an input
                          had a double error counts ``FRAME_DBE_CNT`` +1 and
                          sets sticky ``FRAME_DBE``
   ========  ===========  ==================================================

4.2 Data bits
-------------

The data bits are listed in the following table. Every command bit is
independent, so any combination can share a frame, including a frame of an
addressed write.

.. table:: Frame data bits

   =====  =========  ==============================================
   Bit    Name       Meaning
   =====  =========  ==============================================
   d0     L1A        Level-1 accept
   d1     BCR        Bunch counter reset
   d2     ECR        Event counter reset
   d3     TP         Test pulse
   d4     CAL        Calibration burst
   d5     WR_VALID   Frame carries a write nibble
   d6     WR_FIRST   First frame of an addressed write; without
                     WR_VALID a regional readout request (18.1)
   d10:7  WR_NIBBLE  Write nibble, d10 most significant
   =====  =========  ==============================================

4.3 Addressed writes
--------------------

An addressed write is eight frames in consecutive crossings, each with
WR_VALID set and the first also with WR_FIRST. Their nibbles are the address
bits 15:12, 11:8, 7:4, 3:0 and then the data bits 15:12, 11:8, 7:4, 3:0. The
write is applied to the register space in the decode crossing of the eighth
frame, before phase 9, exactly as an I2C write (section 13).

A sequence is broken by a crossing without a used frame (section 4.8), a
used frame without WR_VALID other than an R3 with a nonzero mask, or a new WR_FIRST before eight frames. The used
frames form one stream whichever input gave them, so a write continues across
substitutions and switches of the active input. A broken sequence is
discarded, ``WRITE_ERR_CNT`` increments once and sticky ``WRITE_ERR`` is set.
A frame with WR_FIRST and WR_VALID always starts a new sequence. A WR_VALID frame without
WR_FIRST outside a sequence is discarded and counted the same way. WR_FIRST
without WR_VALID is a regional readout request (section 18.1): with a
nonzero mask it pauses an active sequence, which neither breaks nor
advances, and with mask 0 it counts as a frame without WR_VALID, so it
breaks an active sequence and starts none.

4.4 Command delays and release
------------------------------

L1A passes the L1A delay (``L1A_DELAY``, 0 to 15 crossings). BCR, ECR, TP and
CAL each pass skew A or skew B (``SKEW_A``, ``SKEW_B``, 0 to 15 crossings),
chosen per command by ``SKEW_SEL``.

A command decoded in crossing d is stamped with the target crossing
``t = d + delay``, using the delay in force at d. Each command type has an
in-order release queue of 16 entries. A command is released in crossing
``r = max(t, r_prev + 1)``, where ``r_prev`` is the release crossing of the
previous command of the same type. No command is lost, repeated or
reordered when a delay changes.

The release step of crossing r falls two cycles after (r, 0), whatever the
length of r. It is (r, 2) when r has three cycles or more. When a wrong-phase
strobe cuts r to one or two cycles the step falls in a later crossing, at
(r+1, 0) when r has two cycles, at (r+1, 1) when r has one cycle and r+1
more than one, and at (r+2, 0) when r and r+1 both have one. An L1A or R3
released in r reaches the matcher and the derandomizer in the cycle after
the step, three cycles after (r, 0), and a stream request one cycle after
(r, 0) (section 4.7). Requests enter the derandomizer's queue, and when
admitted the matcher's (section 8.3), in the order in which they arrive, a
stream request first within one cycle. After a crossing r of one
or two cycles, a stream request of a later crossing therefore enters ahead
of the L1A and R3 of r, and its frame leaves before their event and packet.
The slot decision of every request is timed by section 9.1.

Within one release crossing the commands act in this order: BCR, ECR, L1A,
R3, TP, CAL. The regional readout request (R3) passes the L1A delay and has
its own queue (section 18.1). Each crossing index gets exactly one release step, so the step
crossing advances by one per step.

4.5 Level-1 accept
------------------

An L1A stamped with target t carries the following, all fixed at decode with
the settings in force in crossing d:

* triggered crossing ``T = t - L1_LATENCY``;
* window first crossing ``F = T - WIN_PRE`` and window length ``WIN_LEN``.

The L1ID is assigned at release. It is the event counter's value after any
ECR released in the same crossing, and the counter then increments modulo
2^24. L1IDs are therefore consecutive in release order, which is decode
order, except across an ECR.

4.6 Bunch counter, BCR and ECR
------------------------------

A BCR released in crossing r makes 0 the BCID of the first crossing that
starts after its release step (section 4.4). That crossing is r+1 when r has
three cycles or more. When a wrong-phase strobe cuts r to one or two cycles
it is r+2, or r+3 when r and r+1 both have one cycle. If the bunch counter is
locked and the crossing before the one made 0 does not have BCID 3563, the
orbit-error flag ``ORBIT_ERR`` is set and ``ORBIT_ERR_CNT`` increments. The
first BCR after reset locks the counter without an error. ``BC_LOCKED`` reads
the lock.

An ECR released in crossing r loads the event counter with ``ECR_RESET``, as
in force in crossing r. An L1A released in the same crossing takes that value.
The event counter is 0 after reset.

4.7 Stream requests
-------------------

While streaming is enabled the block reads out every crossing without a
trigger, in frames of up to 4 crossings that tile the orbit. A frame opens at
every crossing X with ``BCID(X)`` a multiple of 4 while ``STREAM_EN``, as in
force in crossing X, is 1. An open frame closes at the next crossing whose
BCID is a multiple of 4, whether the counter got there by counting, by the
wrap from 3563 or by a BCR. A frame therefore covers crossings F to L, where
``BCID(F)`` is a multiple of 4 and the length ``L - F + 1`` is 4, or 1 to 3
when a BCR at a wrong count ends it early. The frames realign at the next
BCID 0. A commit that sets ``STREAM_EN`` starts streaming with the frame of
its boundary B, and a commit that clears it ends streaming with the frame
that ends at B-1.

Each frame yields one stream request, released in crossing ``r = L + 13``
(``CTC_STREAM_LAG``). The record of L is written 23 cycles after (L+2, 0)
(section 8.1), and the request issues no read before three cycles after
(r, 0) (sections 4.4 and 9.3). Crossings L+2 to L+12 last 110 cycles at full length
and at least 29 cycles while every ten consecutive crossings include two of
full length (section 2.1), so every record of the frame is written before it
is read.
The request carries F, the length, ``BCID(F)`` as counted by the bunch counter
and a 24-bit frame number. The frame counter is 0 after reset, gives its value
to every stream request at release and then increments modulo 2^24, so a lost
frame leaves a gap in the numbers. ECRs and L1As leave the frame counter and
the frames alone. ``FRAME_NUM_LO`` and ``FRAME_NUM_HI`` read the number of the
next stream request.

A stream request released in crossing r reaches the matcher at (r, 1), ahead
of an L1A released in the same crossing. Events and frames leave in the order
in which their requests reach the matcher (section 4.4), so a frame released
in r leaves before the event of an L1A released in r. A wrong-phase strobe
changes neither the tiling nor the numbering, because crossing index and
BCID still advance once per crossing. The records it voids (section 2.1) are
read into frames as into events.

4.8 Redundant inputs and failover
---------------------------------

In every crossing each input's frame falls in one class: missing (valid low),
clean, corrected, or double (a double error, dropped). A clean or corrected
frame is usable, and its data are the 11 data bits after correction. A
command frame is a usable frame whose data are not all zero.

4.8.1 State
~~~~~~~~~~~

The failover state is the following. One input is active and the other is
the standby.

.. table:: Failover state

   ==============  ============================================  ==================
   State           Meaning                                       After reset
   ==============  ============================================  ==================
   ACTIVE          The active input, 0 for A, 1 for B            0 (A)
   UP[i]           Input i is up (1) or down (0)                 1 for both
   CLEAN_RUN[i]    Consecutive crossings with a clean frame of   0
                   input i, 0 to 255, saturating
   BAD_RUN[i]      Consecutive crossings without a clean frame   0
                   of input i, 0 to 255, saturating
   TRUSTED         The standby may be used                       0
   OFFSET          The inputs were seen one crossing apart       0
   PREV[i]         Input i's usable frame of the previous        none
                   crossing, or none
   ==============  ============================================  ==================

The state is judged and updated once per crossing, in the step of its decode
crossing X (section 4.8.5). The choice of X uses the state in force in X,
and every update made in the step of X is in force from crossing X+1.

4.8.2 Frame choice
~~~~~~~~~~~~~~~~~~

The used frame of crossing X is the first of the following that exists:

1. a clean frame of the active input;
2. a clean frame of the standby, while the standby is UP and TRUSTED;
3. a corrected frame of the active input;
4. a corrected frame of the standby, while the standby is UP and TRUSTED.

A crossing with none of them has no used frame. The active input's frames are
used whether it is up or down. A used frame of the standby is a substitution
and counts ``SUBST_CNT`` +1. At most one frame is used per crossing, so every
command acts at most once per crossing and from one input.

4.8.3 Counters
~~~~~~~~~~~~~~

In the step of X:

* ``FRAME_SBE_CNT`` +1 when the used frame is corrected.
* ``FRAME_DBE_CNT`` +1 and sticky ``FRAME_DBE`` set when X has no used
  frame and at least one input's frame is double.
* For each input, ``A_MISS_CNT``, ``A_SBE_CNT`` or ``A_DBE_CNT`` (``B_...``
  for input B) +1 when its frame is missing, corrected or double, whether or
  not it is used.
* ``MISMATCH_CNT`` +1 at a mismatch (4.8.4), ``SWITCH_CNT`` +1 at every
  change of the active input (4.8.6).

A crossing without a used frame has no commands and breaks an active write
sequence (4.3).

4.8.4 Agreement and trust
~~~~~~~~~~~~~~~~~~~~~~~~~

* A mismatch is a crossing in which both inputs' frames are usable and their
  data differ. It clears TRUSTED. If one input's frame is a command frame
  equal to the other input's PREV, it also sets OFFSET.
* An agreement is a crossing in which both inputs' frames are clean with the
  same data, that frame is a command frame, and both inputs' PREV are usable
  frames whose data differ from it. It sets TRUSTED and clears OFFSET.
* PREV[i] takes input i's frame of X when it is usable, and none otherwise.

A crossing that is neither leaves TRUSTED and OFFSET. The agreement asks
for a command that differs from the previous crossing on both inputs: two
inputs one crossing apart carry equal frames in one crossing only where the
stream repeats a frame, so they never agree and the late or early input is
never used. Two aligned inputs agree at the first command frame that follows
a different frame.

4.8.5 Health
~~~~~~~~~~~~

For each input in the step of X:

* A clean frame sets BAD_RUN to 0 and adds 1 to CLEAN_RUN. The input is UP
  from X+1 when the new CLEAN_RUN is at or above ``FAILOVER_LIMIT``.
* A missing, corrected or double frame sets CLEAN_RUN to 0 and adds 1 to
  BAD_RUN. The input is down from X+1 when the new BAD_RUN is at or above
  ``FAILOVER_LIMIT``.

The counts run whether or not ``FAILOVER_EN`` is set. At every change of the
active input both inputs' runs restart at 0 from X+1, and UP keeps its new
value. ``FAILOVER_LIMIT`` is that in force in X, so a smaller limit acts in the
first crossing after its commit.

4.8.6 Active input
~~~~~~~~~~~~~~~~~~

After the updates of X, with UP and OFFSET as they are in force from X+1:

1. Commit. When X is the boundary B of a commit that changed ``FCMD_PRIMARY``
   or cleared ``FAILOVER_EN`` (section 13.4), the active input becomes
   ``FCMD_PRIMARY`` if that input is UP, and is otherwise unchanged. Rule 2
   is not applied in X: the commit wins over a switch.
2. Switch. Otherwise, when ``FAILOVER_EN`` is 1, the active input is down,
   the standby is UP and OFFSET is 0, the standby becomes the active input.

The new active input is in force from X+1, and the active input changes by
no other means. A commit that writes ``FCMD_PRIMARY`` with its old value, or
sets ``FAILOVER_EN``, moves nothing, and a commit that leaves them alone
neither. After reset the active input is A, ``FCMD_PRIMARY``'s reset value.

While OFFSET is set no switch is made, because the standby was seen one
crossing apart and would repeat or drop the commands of the switch crossing
and then act every command one crossing early or late. A commit (rule 1)
can still make it active. When input A goes down in a crossing with B UP,
OFFSET 0 and ``FAILOVER_EN`` set, the switch is in force from the next
crossing. A stream that gives A no clean
frame from crossing X on therefore runs on B as the active input from
crossing X + ``FAILOVER_LIMIT`` at the latest, and while B is UP and TRUSTED
every crossing in between already uses B's frame where A has no clean one.

4.8.7 Timing
~~~~~~~~~~~~

Each input's frame is sampled in (X, 0) and checked and corrected in (X, 1).
The choice, the counters, trust, health and the active input are decided in
the step in (X, 2), the cycle in which the released block decoded its one
frame, so the stamps, the release before phase 5 of section 4.4 and the write
completion in phase 3 of section 13.4 stand unchanged. The step of X sees
the static values committed at a boundary B = X. The status registers show the
state and counts after the step of X from (X, 3) on.

4.8.8 Invariants
~~~~~~~~~~~~~~~~

* In every crossing at most one frame is used, and it is a usable frame of
  the input it is taken from.
* A crossing in which the active input's frame is usable, or the standby's
  is usable while the standby is UP and TRUSTED, always has a used frame.
* The active input changes only by rule 1 or rule 2 of section 4.8.6.

A link that slips by one crossing while TRUSTED stays trusted until the first
crossing in which the two frames differ. If the active input's frame is not
clean in that crossing, the standby's frame is used, which repeats or drops a
command once. Aligned links do not meet this.

5 Edge Extraction
=================

5.1 Leading edges and hits
--------------------------

Each channel keeps its last sample bit. The last sample is 0 after reset and
the first word processed is the one in phase 0 of crossing 0. A masked channel
(``CH_MASK`` or ``AUTO_MASK``, section 17.5) is treated as an all-zero sample
stream, so it produces nothing.
The mask and the dead time in force for a word are those of its crossing.

A leading edge is a 1 whose previous sample is 0. A word holds at most two.
They are taken in bin order. An edge inside the dead time of the channel's
active hit sets that hit's double-pulse flag. The first edge outside it starts
a new hit. A later edge in the same word as a hit's start sets that hit's
double flag, whatever the dead time. At most one hit starts per channel per
cycle.

For a hit starting at absolute bin ``t0`` with dead time D (0 to 63 bins),
an edge at absolute bin ``t`` is inside the dead time when ``t0 < t`` and
``t <= t0 + D``.

5.2 Time over threshold and completion
--------------------------------------

The trailing edge is the first 0 after ``t0``. At absolute bin ``te`` the
time over threshold is ``ToT = min(te - t0, 63)``. With no trailing edge by
bin ``t0 + 63`` the ToT is 63.

A hit is complete at the end of the first word whose last bin ``b`` satisfies
both ``b >= min(te, t0 + 63)`` and ``b >= t0 + D``. Until then it is the
channel's active hit. Its ToT and double flag are final at completion. A new
hit can start in the word in which the previous one completes. A hit is
always complete by the word holding bin ``t0 + 63``.

6 Deskew and Crossing Assignment
================================

6.1 Corrected time
------------------

A hit of channel c with raw crossing R and raw fine time f (0 to 39) has the
corrected time ``40*R + f + FINE_OFF[c] + PHASE + 40*COARSE_OFF[c]``, using the
values in force in crossing R. No divider is used. With
``s = f + FINE_OFF[c] + PHASE`` (0 to 117):

.. table:: Carry rule

   ==============  =====
   s               carry
   ==============  =====
   0 to 39         0
   40 to 79        1
   80 to 117       2
   ==============  =====

The assigned crossing is ``A = R + COARSE_OFF[c] + carry`` and the corrected
fine time is ``s - 40*carry``. The BCID of a hit is BCID(A), which wraps from
3563 to 0 like the counter.

6.2 Pending queues
------------------

Each channel has a pending queue of 6 entries. An entry holds the assigned
crossing, the corrected fine time, the ToT, a completion bit and the double
flag. The queue operation of a hit happens at the port cycle of its word,
(R, k). For the queue, the order within that cycle is: the record close
(section 6.4), then the completion of the channel's active hit, then the
leading edge.

A leading edge of assigned crossing A finds one of three cases:

1. The channel holds an entry of crossing A. The hit merges into it. The
   entry's double flag is set and its fine time and ToT are kept. The merged
   hit's own completion is discarded.
2. Otherwise, fewer than 6 entries are held. A new entry is pushed.
3. Otherwise, the hit is dropped. ``DROP_CNT`` of the channel's board
   increments and the record of crossing A gets its overflow flag. The
   dropped hit's completion is discarded.

A completion updates the ToT and double flag of the entry its hit pushed.

An entry of crossing A is removed by the record close at (A+3, 0). An entry
therefore lives at most 21 crossings. At 2% occupancy a queue of 6 drops
about one hit in a million.

6.3 Trigger map
---------------

The trigger map of crossing A has bit c set when channel c holds an entry of
crossing A. Every hit of crossing A is pushed by (A, 9), so the map is final
after that. It feeds the coincidence unit.

6.4 Crossing record
-------------------

The record close of crossing A happens at (A+3, 0). Every hit of crossing A
is complete by then. It removes every entry of crossing A and forms the
crossing record, one per crossing, also when empty. The record fields are
given in the following table. Slot j holds the j-th hit in channel order.

.. table:: Crossing record layout (REC_W = N_CH + 439 bits)

   ======================  =====  ===========================================
   Field                   Width  Content
   ======================  =====  ===========================================
   MAP                     N_CH   Bit c: channel c has an entry of crossing A
   SLOT[j], j = 0 to 31    13     [5:0] fine, [11:6] ToT, [12] double;
                                  slot j at N_CH + 13j, zero when unused
   BCID                    12     BCID(A), at N_CH + 416
   COUNT                   9      Hits in MAP, 0 to N_CH, at N_CH + 428
   TRUNC                   1      COUNT > 32, at N_CH + 437
   OVERFLOW                1      A hit of crossing A was dropped, at N_CH + 438
   ======================  =====  ===========================================

The channel of slot j is the position of the j-th set bit of MAP. The fine
time of every removed entry, of all channels and not only the 32 kept,
feeds the fine-time histogram (section 12).

7 Trigger Primitives
====================

7.1 Road finding
----------------

The trigger map is four layers of N_STRIPS strips, with channel
``c = layer * N_STRIPS + strip``. For road width W (``ROAD_WIDTH``, 0 to 2),
layer l matches at strip s when any strip from ``max(0, s-W)`` to
``min(N_STRIPS-1, s+W)`` of layer l is hit. Road s fires when at least 3
layers match.

Each run of adjacent firing roads is cut, from its lowest strip, into
segments of ``2W+1`` roads, the last one possibly shorter. A segment of
length L starting at strip s0 gives one candidate at strip
``s0 + (L-1)/2``, rounded down, with the mask of the layers matching at that
strip. A track with one hit per layer fires at most 2W+1 roads, so it is
never split, and two tracks whose roads touch still give two candidates.

7.2 Primitive output
--------------------

Up to 4 candidates leave per crossing, lowest strip first, and
``m_trig_overflow`` is set when more existed. Unused candidate fields are 0,
and every ``m_trig_*`` field is 0 while ``m_trig_valid`` is low.
One primitive leaves for every crossing, also when empty, with
``m_trig_valid`` high for one cycle at ``(A, 0) + K``, where
``K = 24`` cycles for every crossing A (``CTC_TRIG_LATENCY``). A hit of raw
crossing R on a channel at coarse offset 15 therefore leaves no more than 194
cycles (19.4 crossings) after (R, 0). ``ROAD_WIDTH`` in force is the one of
crossing A.

8 Level-1 Buffer and Matching
=============================

8.1 Level-1 buffer
------------------

Every crossing record is written into a ring of 512 entries addressed by the
low 9 bits of its crossing index. Bits 15:9 of the index, the tag, are stored
directly above the record, at bits REC_W to REC_W+6, and the bits above the
tag are 0. The record and its tag are stored as ``ceil((REC_W+7)/64)`` words
of 64 bits (11 words at 16 boards, 8 at 4 boards), each with 8 check bits of
the (72,64) code of section 8.2. One record is written per crossing, 23
cycles after the start of crossing X+2 for the record of crossing X, so every
record of crossing X is written by (X+5, 0) when crossings have full length.

8.2 SECDED code
---------------

The (72,64) code is an extended Hamming code. Positions 1 to 71 form a
Hamming code with check bits at positions 1, 2, 4, 8, 16, 32 and 64 and the
64 data bits in the other positions in ascending order (data bit 0 at
position 3). Position 0 holds the overall parity of positions 1 to 71. The
stored word holds code position i at bit i. A single error in any of the 72
bits is corrected and counted in ``L1_SBE_CNT``. A double error is counted in
``L1_DBE_CNT`` and flags the record (section 10).

8.3 Windows
-----------

An L1A released in crossing r with triggered crossing T reads the window of
``WIN_LEN`` records from ``F = T - WIN_PRE``. The legal settings are
``1 <= WIN_LEN <= 5`` and ``0 <= WIN_PRE <= WIN_LEN - 1``, so T is always in
the window. The default is ``WIN_LEN = 3``, ``WIN_PRE = 1`` (T-1, T, T+1).

``L1_LATENCY`` is legal from 16 to 480 crossings (default 400). Over that
range every window record is written before it is read and is not yet
overwritten, for L1As in every crossing.

The matcher holds released L1As in a queue of 16 entries and issues at most
one level-1 read per cycle. An L1A reads its window and, where they fall
outside it, T-1 and T+1 (section 8.5), so it needs 1 to 6 reads. A window
read is issued only when it reserves one of the 6 entries in which window
records wait for the derandomizer. An L1A leaves the queue when its last
read is issued.

The queue holds at most N = 1 L1A, so an L1A never finds it full. The bound
rests on the following rules:

* L1As are released at most one per crossing (section 4.4) and reach the
  matcher at (r, 3).
* The level-1 buffer refuses reads only in its write cycle, one per
  crossing, and answers 3 cycles after it accepts a read.
* The derandomizer takes a record in every cycle from (r+1, 0), the cycle
  after the slot decision of its L1A (section 9.3).

The L1A of crossing r issues its first read at (r, 5). Its 5 window reads
at most find 5 free entries even when the last record of the previous L1A
still holds one until (r, 8), so its up to 6 reads and one refused read are
all issued by (r+1, 1), before the L1A of crossing r+1 arrives, and the
queue never holds two.
A window record reaches the derandomizer at (r, 9) at the earliest, so it
waits at most B = 1 cycle to be taken. Both bounds are asserted by the
matcher's bound checker.

Stream requests (section 4.7) enter the same queue in release order. A
stream request reads the records of its frame, F to L, as window records,
with no T-1 or T+1 read and no three-bunch update. Because frames tile the
crossings, the stream requests released in any n consecutive crossings read
at most n + 3 records. Over any 4 crossings the L1As and the stream requests
therefore need at most 31 reads against the 36 cycles in which the buffer
accepts reads, so a backlog does not grow from one request to the next. A stream request released in r takes its slot decision at
(r, 2), before its first record can arrive, and delays the L1A of crossing r
by its reads. The queue then holds at most N = 3 requests, and a window
record still waits at most B = 1 cycle. Both bounds are asserted by the
matcher's bound checker, with L1As in every crossing and stream requests
that tile the crossings.

The bounds on N hold while crossings have full length. A crossing
cut to L cycles leaves 10-L fewer cycles for reads while its requests still
arrive (section 4.4), and requests of every kind in every crossing leave a
margin of one read in 4 crossings (section 18.3), so dense wrong-phase strobes
let requests accumulate. A request is therefore admitted only while fewer than
16 admitted requests, counting those admitted ahead of it in the same cycle,
have records that the derandomizer has not all taken. The matcher queues
admitted requests only, which are among those 16, so its queue is never full.
A refused request gets no reads and no three-bunch update, and the
derandomizer gives it the outcome of section 9.1. In crossings of full length
no request is refused.

After a crossing c cut short, the bounds on N hold again, up to the next
crossing cut short, from the first cycle that meets all of the following
conditions:

* it lies in crossing c+4 or later;
* the queue is empty;
* a record has been taken for an admitted request that arrived after every
  refused request.

The bound checker asserts them over that span. An empty queue alone is not
enough, because the requests of c reach the matcher as late as (c+1, 2),
closer to those of c+1 than in crossings of full length, and a queue that
empties before they arrive can then hold more than N requests.

The conditions rest on the following rules. From (c+4, 0) every request
arrives in the phase of section 4.4 and is decided in the phase of section
9.1, and the level-1 buffer refuses reads in one cycle per crossing at a
fixed phase, because the last write that the cut moves, that of record c-2,
is made by (c+3, 2). The derandomizer retires a refused request before it
takes a record of the next admitted request, so the third condition leaves
no refused request to delay a record, and every record is then taken from
the cycle after its slot decision (section 9.3). A search of every timing
state of the matcher and the record intake, started from every state with
an empty queue (any reads in flight, any reserved and waiting output
entries, and the requests still to take records decided except those of the
current crossing before their decision phase), finds at most N requests in
the queue for each of the loads above. At most N + 6 admitted requests then
have records still to take, so no request is refused before the next cut.

With wrong-phase strobes the record wait stays bounded. The first record
of a request is offered no earlier than six cycles after the request
arrives, and after the first record of the request before it. A request is
due no later than that (section 9.1), and decisions keep pace with records
because each admitted request has at least one record, so no record waits
for its decision more than one cycle. Refused L1As wait in the
derandomizer as refused runs, and each run leaves in a cycle of its own
(section 9.1). The first record of an admitted request can therefore wait
one more cycle for every refused run between it and the admitted request
before it. That is one run at most, so B = 2, unless an ECR falls among
those refused L1As, and each follow-on run it opens adds one cycle.

8.4 No-data records
-------------------

The level-1 buffer keeps the newest crossing written and a count of records
written since reset, saturating at 512. A record read for crossing X is
replaced by an empty record with the no-data flag and BCID 0 in the
following cases, taken in this order.

.. table:: No-data records

   ==========================================  ==============  ================
   Case                                        Decoded         ``L1_STALE_CNT``
   ==========================================  ==============  ================
   X not written since reset: after the        No, no error    Not counted
   newest written (signed difference), or
   before the oldest while fewer than 512
   have been written
   X overwritten: older than the 512 newest    No, no error    +1
   written
   The entry's tag, after correction, differs  Yes, no error   +1
   from bits 15:9 of X, and no word is         counted
   uncorrectable
   ==========================================  ==============  ================

A no-data record carries no SBE or DBE flag and counts no error. Only the
first case depends on reset, so no record written before reset is ever read.
The tag turns an entry that still holds another crossing, such as the
crossing 512 earlier, into a no-data record, so a record read for crossing X
is never another crossing's. ``L1_STALE_CNT`` counts per read.

A record with an uncorrectable word is delivered empty (BCID 0) with the DBE
flag, whatever its tag, and with SBE as well when another of its words was
corrected. Three or more flips that decode as a single error in a pad bit
above the tag are reported as a double error. ``L1_SBE_CNT`` and
``L1_DBE_CNT`` count per 64-bit word per read, so a record read for several
L1As, or for the three-bunch counts of any L1A, busy or not, counts each
time.

8.5 Three-bunch counts
----------------------

For every L1A, busy or not, the matcher also counts per board the hits
(bits of MAP) of records T-1, T and T+1, and passes them with T to the scan
monitor as one update (section 12.1). No-data and double-error records count
0.

9 Derandomizer and Busy
=======================

9.1 Event slots
---------------

The derandomizer holds 16 slots, each holding the records of one event or
frame. An L1A released in crossing r takes a slot at (r, 9) if one is free.
A slot is free again once the trailer of its event or frame has transferred,
for decisions made two cycles or more after the transfer. An L1A that finds
no free slot yields a busy event, which has no data words. ``BUSY_EVENT_CNT``
counts busy events.

A request refused by the matcher (section 8.3) has no records and never
takes a slot or a buffer. It is decided at its time like any other request.
A refused L1A yields a busy event with BCID_NA set, a refused stream request
is a lost frame (section 9.4) and a refused R3 is a lost R3 (section 18.4).
A refusal sets the sticky ``REFUSED`` flag.

The request queue holds the admitted requests, at most 16 (section 8.3),
from their arrival until their last record is taken. A refused request
waits in the refused queue of 16 entries until its decision and keeps its
place in the decision order. A refused stream request or R3 has its whole
outcome at the decision. A refused L1A then waits in the run queue of 32
entries as part of a refused run, which holds the first L1ID, a count of up
to 65536 L1As, the count of those that keep their L1ID and the L1ID_NA
flag. A run is anchored at the admitted request that follows its L1As in
release order, or at the end of the request queue. A refused L1A decided in
cycle d joins the run at the run queue's tail (the newest entry) when that
run has the same anchor, leaves after d, holds fewer than 65536 L1As and
has no L1ID_NA, and the L1ID is the run's next one (first + count, modulo
2^24). Otherwise it opens a new run. A run opened behind a run of the same
anchor that stays, after an ECR for example, is a follow-on run.

A run leaves the run queue in the cycle after the later of the decision
that opened it and the cycle in which the request or run ahead of it in
release order left. An admitted request leaves the request queue in the
cycle in which its last record is taken, and no record is taken in a cycle
in which a run leaves. The run enters the descriptor queue whole in the
next cycle, its enqueue cycle (section 9.2).

The run queue holds at most one run for each of the 16 admitted requests
and one for the end of the request queue, and the follow-on runs. At most
15 follow-on runs are held, so at most 32 runs are ever held. A refused L1A
that would open a sixteenth follow-on run joins the tail run anyway, and
this L1A and every later one of the run carry L1ID_NA. When the tail run
already holds 65536 L1As, the L1A yields no event instead. Both cases set
``RUN_LOST`` (section 9.2). A follow-on run needs an ECR or a tail run of
65536 L1As, so these cases need more than 15 ECRs, or that many refused
L1As, while the admitted requests ahead wait.

Decisions keep pace with arrivals while crossings average more than 1.25
cycles, because requests of every kind in every crossing need 1.25 decision
cycles per crossing. Only wrong-phase strobes in most cycles can fill the
refused queue. A refused request that finds it full is dropped without an
outcome and sets ``RUN_LOST``.

Requests are decided one per cycle in the order in which they reach the
derandomizer (section 4.4). An R3 released with an L1A is decided in the
cycle of that L1A (section 18.4). A request released in crossing r is due
from the cycle after phase 8 of r for an L1A or R3, and from the cycle after
phase 1 of r for a stream request. These are (r, 9) and (r, 2) in a crossing
of full length, and (r+1, 0) when a wrong-phase strobe cuts r right after
that phase. When r ends before that phase, the request is overdue. It is
then due from the cycle after (r+1, 0), or from the cycle after it reaches
the derandomizer if that is later. A request is decided in the first cycle in
which it is due and every request ahead of it is decided. In crossings of
full length that follow crossings of full length, the decisions therefore
fall at (r, 9) and (r, 2). After a cut, the overdue requests are decided in
the cycles that follow their arrival, so the lag of a cut does not carry
over to later crossings.

The slot decision looks at the free slots only. The descriptor entries are
judged later, when the request enters the descriptor queue (section 9.2), and
an L1A that took a slot can then still become busy and give the slot back.
Such a slot is free for decisions made one cycle or more after it is given
back.

``m_busy`` is high when the number of free slots is at most
``BUSY_THRESHOLD`` (default 2), whether events or frames hold the others. It
changes 1 cycle after a slot decision or a slot given back and 2 cycles after
a trailer transfer. ``CMD.CLEAR`` in the cycle of a new busy event clears
``BUSY_EVENT_CNT`` and then counts that event.

9.2 Descriptor queue and busy runs
----------------------------------

Events leave in release order through a descriptor queue of 128 entries. A
request enters the queue in its enqueue cycle E, the cycle after its last
window record is taken (section 9.3). A refused run enters as one request in
the cycle after it leaves the run queue (section 9.1). A lost frame takes
no entry. Every rule
of this section is judged in cycle E, never at the slot decision, against the
number n of entries in use at the start of E.

An entry is in use from the cycle after the enqueue cycle of the request that
wrote it until the packer takes it. The descriptor that waits at the queue's
output for the packer is in use, and the one the packer is sending is not. An
entry taken in cycle P counts at every judgement up to P and at none from
P+1. Requests enter in release order, so at E every earlier request has
entered.

The packer takes the descriptor of an event k in the later of the following
two cycles. A busy run's descriptor is taken once, for its first event, or
twice when L1ID_NA splits it (see below).

* The first cycle in which the trailer of the event before k is offered on
  ``m_data`` (``m_data_valid`` and ``m_data_last`` high). When that event
  belongs to a run, it is the run's last event before k.
* Two cycles after the enqueue cycle of k. The first event after reset has
  no event before it, so this cycle alone applies.

Header 0 of the event is placed in the packer's output buffer of two words in
the take cycle, and transfers at the earliest in the next cycle. The packer
reads no descriptor further ahead. Outside the queue it holds the descriptor
it is sending, and the trailer of the event before may still wait on
``m_data``, so at most two descriptors have left the queue with a trailer not
yet transferred. The second rule decides only when the packer has sent every
earlier event and waits for k, which leaves at most one entry in use. The
count n therefore follows from the enqueue cycles and the trailers seen on
``m_data``.

A run holds the first L1ID, its BCID, a 32-bit count of up to 2^32 - 1
L1As, a 32-bit count of the L1As that keep their L1ID and the L1ID_NA
flag. A busy L1A, or a refused run of n L1As, can join the run at the
queue's tail (the newest entry) when the tail is a run that has room for
them and has no L1ID_NA, and the first L1ID is the run's next one (first +
count, modulo 2^24). A refused run is treated as one busy L1A that brings
its n L1As, so its single busy entry holds all n, and no L1A ever joins a
single busy entry. The outcome of a request at E is given in the following
table.

.. table:: Descriptor entries at the enqueue cycle

   =============  =====================  ==============================================
   Request        Entries in use n       Outcome
   =============  =====================  ==============================================
   Frame          Always below 112       Single entry
   Slotted L1A    0 to 126               Single entry, keeps its slot
   Slotted L1A    127 or 128             Busy event, treated as a busy L1A below
   Busy L1A       0 to 111               Single busy entry
   Busy L1A       112 to 127             Joins the tail run if it can, else opens a run
   Busy L1A       128                    Joins the tail run if it can, else joins it
                                         anyway, sets its L1ID_NA and sets
                                         ``RUN_LOST``
   =============  =====================  ==============================================

The busy event of a slotted L1A, a demotion, happens when the L1A would take
the last free entry or none is left. It gives its slot back in E and is
counted in ``BUSY_EVENT_CNT`` in E. This keeps the tail a run whenever all
128 entries are in use, so a busy L1A can always join it. A run opened at 112
entries or more, for example after an ECR, takes one of the 16 entries above
112, so L1ID_NA needs more than 15 ECRs within one stall. A frame always
finds fewer than 112 entries in use, because at most 111 requests wait ahead
of it (section 9.4). The packer expands a run into one busy event per L1A,
the BCID marked unavailable after the first. When a join sets L1ID_NA, the
count of L1As that keep their L1ID stays as it was. The events of the L1As
that joined before keep their L1IDs, and the event of the L1A that set the
flag and every later event of the run are sent with L1ID_NA and L1ID 0
(section 10.2). A refused run that brings L1ID_NA from the run queue keeps
it the same way from its own first flagged L1A on. The descriptor of a run
with L1ID_NA in which some L1As keep their L1ID is taken twice, for its
first event and again for its first event without an L1ID, and its entry is
in use until the second take. A run takes no more than 2^32 - 1 L1As, so at
128 entries the L1As beyond that yield no event.

Every L1A yields exactly one event, in order, except in that case and those
of section 9.1, and no event carries an L1ID other than its own L1A's.
Every L1ID appears exactly once and in order, except that the events with
L1ID_NA carry none.

9.3 Record intake and slot store
--------------------------------

The window records of a request are taken from the matcher in every cycle
from the cycle after its slot decision, in which one is offered. Nothing else
holds a record back, neither the packer nor the readout stream. Records of a
busy L1A or of a lost frame are taken and dropped.

The cycle in which the last record is taken, and with it the enqueue cycle
of section 9.2, follows from the matcher's reads (section 8.3) with the
timing given in the following table.

.. table:: Record timing

   ==================  ==========================================================
   Step                Timing
   ==================  ==========================================================
   First read          Two cycles after the request reaches the matcher, or the
                       cycle after the last read of the request before it is
                       accepted, whichever is later
   Read order          T-1 when outside the window, the window in crossing
                       order, then T+1 when outside the window
   Issue               One read per cycle, each after the one before is
                       accepted. A read in the buffer's write cycle (section
                       8.1) is refused and issued again in the next cycle.
   Window read         Issued in cycle p only while fewer than 6 window records
                       are outstanding, counting the window reads issued before
                       p whose records were not taken before p-1
   Offer               4 cycles after the read is accepted
   Take                The first cycle from the offer on that follows both the
                       slot decision and the take of the record before it
   ==================  ==========================================================

For L1As in crossings of full length, with no stream request released in
crossings r-3 to r, the last record is taken WIN_LEN cycles after the slot
decision (r, 9), whatever ``WIN_PRE``. The enqueue cycle is then
(r+1, WIN_LEN). At the default window it is (r+1, 3). While
streaming runs, every 4 consecutive crossings release a stream request, so
the table alone then gives the timing. The reads of a frame can delay the
L1As of later crossings as well.

The slot store holds one record and its three flags per row, in two banks
of single-port RAM that each have a place for every row. Position p of slot
s is row 8s + p, so the 16 slots take rows 0 to 127. The rows after them
are the single-record buffers of regional readout requests (section 18.4).
Their number is the derandomizer parameter ``BUFFER_ROWS`` (default 16, rows
128 to 143).

The accesses of the store are given in the following table.

.. table:: Slot store accesses

   ======  =============  =====================================================
   Access  From           Timing
   ======  =============  =====================================================
   Write   Record intake  Every kept record of a slotted event or frame, in the
                          cycle in which the record is taken
   Read    Packer         One record per read (``s_drd_valid``, slot and
                          position), returned in the next cycle with
                          ``m_drd_valid`` and held until the next read
   ======  =============  =====================================================

In every cycle the store serves up to one write and one read. A write goes to
bank 1 when the read of the same cycle uses bank 0, and to bank 0 otherwise.
A flag per row, cleared by reset, records the bank of the row's newest
record, and a read uses that bank. Neither access ever waits, even with a
record written in every cycle. A row is never read and written in the same
cycle, because a descriptor enters the queue only after the last record of
its slot.

The packer reads an event's or frame's record in the cycle of the word
before the record's crossing word, and a packet's record in the cycle in
which it takes the packet (section 18.5). Its shortest record is one word, so it needs at most one read
per cycle, which the store always serves. The word rate of section 10.3
therefore holds whatever the record intake does.

9.4 Frames and lost frames
--------------------------

A stream request is decided at the time given in section 9.1, (r, 2) for a
request released in a crossing r of full length. It takes a slot only when
it was admitted (section 8.3) and all of the following hold, and is
otherwise a lost frame.

.. table:: Slot conditions of a stream request

   ===========================================  =================================================
   Condition                                    Counted at the decision
   ===========================================  =================================================
   Fewer than ``STREAM_SLOTS`` slots hold       Frames with a slot whose trailer transferred less
   frames                                       than two cycles before, or not at all
   A slot is free                               As for an L1A (9.1)
   Fewer than 112 requests wait                 L1As (busy or not) and frames with a slot,
                                                decided earlier, whose header 0 transferred less
                                                than two cycles before, or not at all
   ===========================================  =================================================

A waiting request takes at most one descriptor entry, so a frame always takes
one of the 112 entries that serve single events. It never joins or opens a
busy run, never takes one of the 16 entries reserved for runs and is never
demoted. Because frames hold at most ``STREAM_SLOTS`` slots, an L1A can
always take the others, and an L1A event waits behind at most that many
frames. ``STREAM_SLOTS`` is 0 to 16 (default 8), and 0 loses every frame.
Section 10.3, that frames are lost while L1A events are not, holds at the
default. Above 8, L1A
events at 1 MHz can find every slot they may take held while frames back up
behind a slow serializer, so busy events return. After a commit that lowers
``STREAM_SLOTS``, frames already holding slots keep them until their trailers
transfer, and new frames are lost until fewer than the new value hold slots.

A lost frame increments ``STREAM_LOST_CNT`` and sets the sticky
``STREAM_LOST`` flag, and it sets a pending lost flag. The next stream
request that takes a slot carries the pending flag in its header, whatever
number of frames were lost before it, and the pending flag then clears.
``CMD.CLEAR`` clears ``STREAM_LOST`` and the counter but leaves the pending
flag, which only a frame that carries it and reset clear. Its records, if it
was admitted, are taken and dropped, and it sends no word.

10 Event Format
===============

Events and frames are given here, and the packets of regional readout
requests in section 18.6.

10.1 Event structure
--------------------

An event is two header words, one block per window crossing that is not
suppressed, and a trailer. A block is a crossing word, then one hit word per
kept slot, then the 8 map words when TRUNC is set. A crossing is suppressed
when COUNT is 0 and none of its NODATA, DBE and OVERFLOW flags is set. A
busy event is the two header words and the trailer.

A record with a double error is sent as its crossing word alone, with DBE
set, its position, and every other field 0. A single error is corrected and
sets the header's SBE flag. A busy event's header 1 carries BUSY, BCID_NA and
the BCID only, with every other flag 0. An event that section 9.2 sends
without its L1ID carries L1ID_NA and L1ID 0 in header 0, and L1ID 0 in its
trailer.

A frame has the structure of an event, with its own header markers, the
frame number in place of the L1ID and one block per crossing of the frame
that is not suppressed, at positions 0 to 3. The same suppression, crossing,
hit and map words and truncation apply. Its header 1 carries the frame
length in place of WIN_LEN and ``BCID(F)``, which is always known, so BCID_NA
and BUSY are never set. Bit 27 is the lost flag of section 9.4.

10.2 Words
----------

The event words are given in the following table.

.. table:: Event words

   ========  ==========================================================================
   Word      Bits
   ========  ==========================================================================
   Header 0  [31:28] 0xA, [27] L1ID_NA, [26:24] 0, [23:0] L1ID (0 when L1ID_NA)
   Header 1  [31:28] 0xB, [27] BUSY, [26] BCID_NA, [25] NODATA, [24] DBE, [23] SBE,
             [22] TRUNC, [21] OVERFLOW, [20:15] 0, [14:12] WIN_LEN (0 when busy),
             [11:0] BCID of T (0 when BCID_NA)
   Crossing  [31:28] 0xC, [27:25] position in window (0 first), [24] NODATA, [23] DBE,
             [22] TRUNC, [21] OVERFLOW, [20:12] COUNT, [11:0] BCID
   Hit       [31:28] 0x8, [27:25] 0, [24] DOUBLE, [23:16] channel, [15:14] 0,
             [13:8] fine time, [7:6] 0, [5:0] ToT
   Map       MAP[32j+31:32j], j = 0 to 7 (N_CH/32 words)
   Trailer   [31:28] 0xE, [27:16] L1ID[11:0] (0 when L1ID_NA), [15:0] words in the
             event, trailer included
   ========  ==========================================================================

The words of a frame that differ from an event's are given in the following
table.

.. table:: Frame words

   ==============  ====================================================================
   Word            Bits
   ==============  ====================================================================
   Frame header 0  [31:28] 0x9, [27:24] 0, [23:0] frame number
   Frame header 1  [31:28] 0xD, [27] LOST, [26] 0, [25] NODATA, [24] DBE, [23] SBE,
                   [22] TRUNC, [21] OVERFLOW, [20:15] 0, [14:12] frame length (1 to 4),
                   [11:0] BCID(F)
   Frame trailer   [31:28] 0xE, [27:16] frame number[11:0], [15:0] words in the frame,
                   trailer included
   ==============  ====================================================================

The header flags NODATA, DBE, TRUNC and OVERFLOW are the OR over the window's
records. BCID_NA is set when record T is a no-data or double-error record,
and on every event of a busy run but the first. L1ID_NA is set on the event
of the L1A that set a run's L1ID_NA (sections 9.1 and 9.2) and on every later
event of that run, and on no other event. ``m_data_last`` is high on the
trailer only.

10.3 Word rate
--------------

The packer sends one word in every cycle in which ``m_data_ready`` is high
and a word is queued, across records, events and frames, so ``m_data_valid``
never drops while a descriptor waits. Between two events of a busy run one
cycle without a word can pass, because the next event waits only from the
cycle after the trailer before it is first offered (section 18.5). Streaming at 2% occupancy needs about
6.9 words per crossing, and L1A events at 1 MHz about 0.5 more, against 10
cycles per crossing. A serializer taking one word every two cycles cannot
keep up with the stream, and frames are then lost (section 9.4) while L1A
events are not.

11 Test Pulses
==============

A TP released in crossing r fires one pulse on every board set in
``TP_BOARD_MASK``. A CAL released in crossing r fires a burst of
``CAL_COUNT`` pulses on the same boards, pulse n (from 0) scheduled at
``r + n*CAL_SPACING``. The board delays, the mask and the width in force in
crossing r are latched for the whole pulse or burst.

A pulse scheduled at crossing p rises on board b at absolute bin
``40*(p + 1 + TP_COARSE[b]) + TP_FINE[b]`` and lasts ``TP_WIDTH`` bins. Where
pulses of one burst overlap, the strobe is high over their union.
``m_tp_samples`` carries bins 4k to 4k+3 of a crossing in its phase k, bit 0
earliest, with the same timing as ``i_samples``.

The generator is busy from a TP's or CAL's release crossing r to
``r + 10 + (n_last * CAL_SPACING)`` inclusive, where n_last is 0 for a TP
and ``CAL_COUNT - 1`` for a CAL. A TP or CAL released while busy is ignored,
``TP_IGNORED_CNT`` increments (by 2 when both are ignored in one crossing)
and sticky ``TP_IGNORED`` is set. The busy bit of ``TP_STATUS`` reads 1 from
the cycle after the release to the end of the last busy crossing.

Gap pulses of drift tracking (section 16.1) use the same strobe outputs and
the same busy window as a TP. A TP or CAL that reaches the generator in the
cycle of a fired gap pulse's decision or later in its busy window is ignored
and counted as above.

12 Timing-Scan Monitor
======================

12.1 Histograms
---------------

The monitor keeps three histograms, each in two banks. Counters saturate.

.. table:: Histograms

   ===========  ======================  =====  ===============================================
   Histogram    Bins                    Width  Increment
   ===========  ======================  =====  ===============================================
   Fine time    N_CH x 40               16     +1 at (channel, corrected fine time) for every
                                               entry removed by a record close
   BCID         3564                    16     Hits of board HIST_BOARD in record A, added
                                               at BCID(A)
   Three-bunch  N_BOARDS x 4            24     Per board: hits in T-1, T, T+1, and +1 L1A
   ===========  ======================  =====  ===============================================

The fine-time histogram counts every hit at 2% occupancy plus one 256-hit
crossing in every 64 crossings. Each channel can hold two increments waiting
for the read-modify-write engines, and the engines serve channels holding two
first. An increment that finds both places taken is lost and increments
``HIST_LOST_CNT``, never silently.

12.2 Banks and swap
-------------------

One bank counts (active) and the other holds a frozen result. A swap is
requested with ``CMD.SWAP``. It takes effect at the first crossing S with
``BCID(S) = 0`` whose record close (S+3, 0) is at least 16 cycles after the
request completed. Records of crossings before S count in the old bank and
those from S on in the new one. The three-bunch counts of an L1A go to the
new bank when ``T >= S``. ``SWAP_XING`` reads S.

The old bank becomes readable when its queued increments have drained and
the record of crossing S+512 has closed, because L1As of crossings before S
arrive up to one level-1 latency later. ``FROZEN_VALID`` is then set.
Software reads it and writes ``CMD.RELEASE``, which clears ``FROZEN_VALID``
and sweeps the bank to zero. A swap requested while a frozen bank is valid or
being swept, or between S and the frozen point, waits, and ``SWAP_PENDING``
reads 1. It then takes effect by the same rule, counted from the end of the
sweep. A swap requested while another is armed is ignored, and
``SWAP_PENDING`` reads 1 only while a request waits. A release with no
frozen bank is ignored. A swap and a release in one write act release first.
A sweep writes one memory row per idle cycle of each engine, about 250
cycles without traffic and longer under traffic.

After reset both banks are swept. ``HIST_READY`` is set when the sweep ends.
Records closed before that are not counted. A swap requested before then
waits as during the sweep of a frozen bank. Crossing 0 is the first candidate
for S, so a swap requested before the first strobe after reset takes effect
at crossing 0 when ``HIST_READY`` is set at least 16 cycles before (3, 0).

12.3 Readout
------------

The frozen bank is read through the register space (section 13.6). Reads of
a histogram while ``FROZEN_VALID`` is 0 return 0.

13 Configuration
================

13.1 Sources and order
----------------------

Two sources write the 16-bit register space: the I2C target and
fast-command addressed writes. A write completes in one port cycle, given for
each source in sections 13.2 and 13.4, and the register holds the new value
from the next port cycle on. When both complete in one cycle, the I2C write
is applied first and the fast-command write second, so on one address the
fast-command value remains.

13.2 I2C target
---------------

SCL and SDA pass a two-flop synchronizer and a filter that takes a new level
after 4 equal samples. The target answers the 7-bit address on
``i_i2c_addr`` at up to 1 MHz SCL. It drives SDA only by ``o_sda_oe``.

.. table:: I2C transactions

   ======  =========================================================================
   Kind    Sequence (target bits in brackets)
   ======  =========================================================================
   Write   S, addr+W, [A], P15:8, [A], P7:0, [A], { D15:8, [A], D7:0, [A] } ..., P
   Read    S, addr+W, [A], P15:8, [A], P7:0, [A], Sr, addr+R, [A],
           { [D15:8], A, [D7:0], A or N } ..., P
   ======  =========================================================================

P is the register pointer and D the data. Every data word written goes to the
pointer, which then increments. A lone trailing byte is discarded. A read
without a pointer phase uses the current pointer. The pointer increments once
a word's low byte has been sent, and a NACK ends the read (a NACK after the
high byte leaves the pointer). A foreign address is not acknowledged.

A write completes at the SCL fall that starts the acknowledge of its low
byte. If the first rising edge of ``clk`` that samples ``i_scl`` low at that
fall closes port cycle F, the write completes in port cycle F + 7. A read
takes each word's value in port cycle F + 8, with F counted in the same way
from the SCL fall that starts the acknowledge ahead of the word (the address
acknowledge for the first word, the master's acknowledge after the previous
low byte for the others). Histogram words are read from their RAM up to 64
port cycles later. These cycles hold for pins that change cleanly with
``clk``. An asynchronous fall can land one cycle later in the synchronizer.

After every SCL fall, ``o_sda_oe`` keeps its value up to port cycle F + 127
and takes its new value in port cycle F + 128, or F + 129 when an
asynchronous fall lands a cycle later. This holds for every acknowledge and
every read data bit. The output hold time is therefore at least 315 ns and
the valid time at most 325 ns, which leaves the rest of the 450 ns of
Fast-mode Plus for the rise of SDA. SCL must stay low past port cycle
F + 128 (F + 129) by the set-up time of SDA in every bit the target drives
and in the bit after it, in which the target releases SDA. A change that is
still waiting when SCL rises is dropped, so SDA never moves while SCL is
high, and the next SCL fall brings SDA up to date. A START, a STOP and reset
release SDA at once and drop a waiting change.

While reset is asserted, and until the first START after it, the target
acknowledges nothing. The synchronizer and the filter restart low at reset,
so a filtered level is high only after four high samples taken after reset.
A START is SDA falling while SCL is high, as seen through the filter, and the
filtered bus must be idle (SCL and SDA both high) before it. A bus held with
SCL high and SDA low across the end of reset is therefore not a START. When
both lines are high at the pins from the end of reset, SDA can fall for a
START in the fifth port cycle after reset at the earliest, counting the first
cycle with ``rst_n`` high as cycle 1.

13.3 Register kinds
-------------------

Static registers have a shadow copy with parity and a triplicated active
copy. Writes go to the shadow. Reads of the address return the shadow, and
reads of the address with bit 15 set return the voted active value. Command
registers are self-clearing strobes that read 0. Status registers are read
only. Writes to read-only or unmapped addresses are ignored, and reads of
unmapped addresses return 0.

Every static field has a legal range, enforced at the shadow write as the
register map states. A refused write leaves the shadow unchanged. A clamped
write stores the nearest legal value. Both increment ``RANGE_ERR_CNT``, so an
active value is always legal.

13.4 Commit
-----------

``CMD.COMMIT`` arms a commit while the time base runs. It takes effect at the
next orbit boundary B whose phase-0 cycle (B, 0) is at or after the cycle in
which the request completed. A fast-command write completes in phase 3 of the
decode crossing X of its eighth frame, so a commit sent that way takes effect
at the first boundary after X. A commit requested before the first strobe
after reset is armed, and crossing 0 is its boundary.

The commit takes the shadow as it stands after every write completed at or
before (B, 0). Its parity is checked in port cycle (B, 0) + 1 on every
register. If any register's parity is wrong the commit is refused whole,
``COMMIT_REFUSED`` is set, ``COMMIT_REFUSED_CNT`` increments, and the commit
is disarmed. ``COMMIT_REFUSED`` clears at the next accepted commit or at
``CMD.CLEAR``. Otherwise ``COMMIT_CNT`` increments and every static register
takes its shadow value, as follows.

.. table:: First items that use committed values

   ================================  ==================================================
   Registers                         New value used by
   ================================  ==================================================
   CH_CFG, PHASE, DEAD_TIME          Words (samples) of crossings B and later
   L1A_DELAY, SKEW_*, L1_LATENCY,    Frames decoded in crossings B and later
   WINDOW
   ECR_RESET                         ECRs released in crossings B and later
   TP_*, CAL_*                       TPs and CALs released in crossings B and later
   ROAD_WIDTH                        Primitives of crossings B and later
   HIST_BOARD                        Records of crossings B and later
   BUSY_THRESHOLD                    From (B, 0) + 2
   STREAM_EN                         Frames whose first crossing is B or later
   STREAM_SLOTS                      Stream decisions from (B, 0) + 2
   DRIFT_EN, GAP_BCID, DRIFT_*       Gap pulses and pops of crossings B and later (16)
   FAILOVER_EN, FCMD_PRIMARY,        Frame choice and failover steps of crossings B
   FAILOVER_LIMIT                    and later (4.8)
   Drift moves                       Words (samples) of crossings B and later (16.4)
   NOISE_*                           Intervals that start at B or later (17.2)
   AUTO_MASK updates                 Words (samples) of crossings B and later (17.5)
   ================================  ==================================================

A shadow write completed at or before (B, 0) is part of that commit. A
shadow write completed later is held, one per source, until every unit has
taken the commit (at most 40 cycles), and is then applied, so it belongs to
the next commit. Command writes are never held. A boundary that comes while
an earlier commit is still being taken takes nothing, and an armed request
waits for the next one. A write that completes in (B, 0) + 1, the cycle of
the parity check, is held for that cycle even when the commit is refused,
and then applied, so the register holds it from (B, 0) + 3.

The active copies load in groups, each in the port cycle its unit needs, and
each group is checked again in its own load cycle on the shadow values it
loads. A group is checked on every register that holds one of its fields.
The groups are given in the following table.

.. table:: Load groups of a commit

   ========  ===========================================  ==============
   Group     Registers checked                            Load cycle
   ========  ===========================================  ==============
   Edge      CH_CFG, DEAD_TIME                            (B, 0) + 1
   Others    Every register not named in another group    (B, 0) + 1
   Deskew    CH_CFG, PHASE                                (B, 0) + 2
   Coinc     ROAD_WIDTH                                   (B, 0) + 10
   Scan      HIST_BOARD                                   (B, 0) + 36
   ========  ===========================================  ==============

Writes are held while the groups load, so a group can only fail on a shadow
upset after the commit was accepted. A group that fails keeps its previous
active values, while the groups loaded before and after it take the new
ones. Each failed group increments ``LOAD_ERR_CNT`` and sets the sticky
``LOAD_ERR``, and the commit still counts in ``COMMIT_CNT``. The upset stays
in the shadow, so the next commit is refused until the register is written
again.

13.5 Triplication and scrub
---------------------------

Each active register is held in three copies with a majority vote. Every
cycle a copy that disagrees with the vote is rewritten, and ``SCRUB_CNT``
increments once per register repaired. A single upset in one copy never
reaches the outputs. The three copies sit in separate modules kept apart
through synthesis and layout.

13.6 Register map
-----------------

Addresses are 16 bits and data 16 bits. The map is given in the following
table. Bits and registers of boards at or above N_BOARDS are reserved, so
``TP_BOARD_MASK`` resets to ``2^N_BOARDS - 1``, and a ``HIST_BOARD`` value at
or above N_BOARDS selects no board, so the BCID histogram adds 0. Kind S is static, C command, R status,
and W1C a write-one-to-clear request (17.5). Counters are 16-bit saturating
and are cleared with every sticky flag by ``CMD.CLEAR``. The clear acts in
the port cycle after its write completes, and an event in that cycle is
still counted. The clear leaves the lock flags, the
event counter, the frame counter, the R3 counter, the FRAME_LOSS condition (18.1) and the pending R3 flags
(18.4), BCID, XING, the histograms,
``DRIFT_NET``, the failover state of section 4.8, the noise bank, the
interval numbers, ``AUTO_MASK`` and its waiting clears alone. Counters that can rise by more than one in a cycle add
the whole amount and stop at 0xFFFF.

.. table:: Register map

   ==============  ======================  ====  =======  ===============================================
   Address         Name                    Kind  Reset    Fields, range and out-of-range write
   ==============  ======================  ====  =======  ===============================================
   0x0000          CHIP_ID                 R     0xC7C1   Identifier
   0x0001          VERSION                 R     0x0150   Version
   0x0002          CMD                     C     0        [0] COMMIT, [1] SWAP, [2] RELEASE, [3] CLEAR,
                                                          [4] NOISE_RELEASE (17.3)
   0x0003          CFG_STATUS              R     0        [0] COMMIT_PENDING, [1] COMMIT_REFUSED
                                                          (until a commit is taken), [2] RANGE_ERR
                                                          (sticky), [3] LOAD_ERR (sticky)
   0x0004          SCRUB_CNT               R     0        Registers repaired by the scrub
   0x0005          RANGE_ERR_CNT           R     0        Refused or clamped writes
   0x0006          COMMIT_CNT              R     0        Commits taken
   0x0007          COMMIT_REFUSED_CNT      R     0        Commits refused
   0x0008          LOAD_ERR_CNT            R     0        Commit groups not loaded (13.4)
   0x0010          PHASE                   S     0        [5:0] 0 to 39, refused above
   0x0011          DEAD_TIME               S     4        [5:0] 0 to 63
   0x0012          L1A_DELAY               S     0        [3:0] 0 to 15
   0x0013          SKEW_A                  S     0        [3:0] 0 to 15
   0x0014          SKEW_B                  S     0        [3:0] 0 to 15
   0x0015          SKEW_SEL                S     0xC      [0] BCR, [1] ECR, [2] TP, [3] CAL; 1 selects B
   0x0016          L1_LATENCY              S     400      [8:0] 16 to 480, clamped
   0x0017          WINDOW                  S     0x0013   [2:0] WIN_LEN 1 to 5 clamped, then [6:4]
                                                          WIN_PRE clamped to WIN_LEN - 1
   0x0018          ECR_RESET_LO            S     0        [15:0] event counter reset value
   0x0019          ECR_RESET_HI            S     0        [7:0] bits 23:16
   0x001A          ROAD_WIDTH              S     1        [1:0] 0 to 2, clamped
   0x001B          BUSY_THRESHOLD          S     2        [4:0] 0 to 16, clamped
   0x001C          TP_BOARD_MASK           S     0xFFFF   [15:0] one bit per board
   0x001D          TP_WIDTH                S     8        [5:0] 1 to 63, clamped
   0x001E          CAL_COUNT               S     1        [7:0] 1 to 255, clamped
   0x001F          CAL_SPACING             S     16       [7:0] 1 to 255, clamped
   0x0020          HIST_BOARD              S     0        [3:0] board of the BCID histogram
   0x0021          STREAM_EN               S     0        [0] 1 enables streaming (4.7)
   0x0022          STREAM_SLOTS            S     8        [4:0] slots frames may hold, 0 to 16, clamped
   0x0023          DRIFT_EN                S     0        [0] 1 enables drift tracking (16)
   0x0024          GAP_BCID                S     3500     [11:0] 3444 to 3563, clamped
   0x0025          DRIFT_PERIOD            S     1        [7:0] orbits between gap pulses, 1 to 255,
                                                          clamped
   0x0026          DRIFT_XING              S     10       [4:0] D, 0 to 31
   0x0027          DRIFT_TARGET            S     0        [5:0] 0 to 39, refused above
   0x0028          DRIFT_AVG               S     2        [2:0] 0 to 4, clamped
   0x0029          DRIFT_THRESHOLD         S     1        [3:0] bins, 1 to 15, clamped
   0x002A          DRIFT_CAPTURE           S     4        [3:0] bins, 0 to 15
   0x002B          FAILOVER_EN             S     1        [0] 1 lets a down active input switch (4.8.6)
   0x002C          FCMD_PRIMARY            S     0        [0] preferred input, 0 for A, 1 for B (4.8.6)
   0x002D          FAILOVER_LIMIT          S     16       [7:0] crossings, 1 to 255, clamped (4.8.5)
   0x002E          R3_LATENCY              S     400      [8:0] 16 to 480, clamped (18.1)
   0x002F          R3_BUFFERS              S     8        [4:0] buffers R3s may hold, 1 to 16,
                                                          clamped (18.4)
   0x0030+b        TP_DELAY[b]             S     0        [5:0] fine 0 to 39, [10:8] coarse 0 to 7;
                                                          refused when fine is above 39
   0x0040          NOISE_FIRST             S     3444     [11:0] first quiet BCID, 0 to 3546, clamped
   0x0041          NOISE_LAST              S     3546     [11:0] last quiet BCID, 0 to 3546, clamped
   0x0042          NOISE_PERIOD            S     4        [3:0] interval of 2^n orbits, 0 to 12, clamped
   0x0043          NOISE_THRESHOLD         S     100      [15:0] a count above it is noisy (17.4)
   0x0044          NOISE_AUTOMASK          S     0        [0] 1 lets decisions set AUTO_MASK (17.4)
   0x0045          NOISE_MASK_LIMIT        S     16       [8:0] AUTO_MASK bits, 0 to 256, clamped
   0x0100+c        CH_CFG[c]               S     0        [5:0] FINE_OFF 0 to 39, [11:8] COARSE_OFF,
                                                          [15] CH_MASK; refused when FINE_OFF > 39
   0x0200          TIMING_STATUS           R     0        [0] RUNNING, [1] BC_LOCKED, [2] STROBE_ERR,
                                                          [3] ORBIT_ERR, [4] FRAME_DBE, [5] WRITE_ERR,
                                                          [6] R3_MASK_ERR (18.1); RUNNING: 1 from the
                                                          cycle after the first strobe after reset
   0x0201          FRAME_SBE_CNT           R     0        Used frames that were corrected (4.8.3)
   0x0202          FRAME_DBE_CNT           R     0        Crossings without a used frame and with a
                                                          double error (4.8.3)
   0x0203          WRITE_ERR_CNT           R     0        Broken write sequences
   0x0204          ORBIT_ERR_CNT           R     0        BCRs at a wrong count
   0x0205          STROBE_ERR_CNT          R     0        Irregular strobes
   0x0206          BCID                    R     0        Current bunch counter
   0x0207          EVCNT_LO                R     0        Event counter [15:0]
   0x0208          EVCNT_HI                R     0        Event counter [23:16]
   0x0209          XING                    R     0        Current crossing index
   0x020A          FRAME_NUM_LO            R     0        Next frame number [15:0]
   0x020B          FRAME_NUM_HI            R     0        Next frame number [23:16]
   0x020C          R3_NUM_LO               R     0        Next request number [15:0] (18.1)
   0x020D          R3_NUM_HI               R     0        Next request number [23:16]
   0x020E          R3_MASK_ERR_CNT         R     0        R3 frames with mask 0 (18.1)
   0x0210+b        DROP_CNT[b]             R     0        Hits dropped on full queues, board b
   0x0220          L1_SBE_CNT              R     0        Corrected level-1 words
   0x0221          L1_DBE_CNT              R     0        Uncorrectable level-1 words
   0x0222          L1_STALE_CNT            R     0        Level-1 reads whose entry held another
                                                          crossing (8.4)
   0x0228          READOUT_STATUS          R     0x1000   [0] RUN_LOST, [1] m_busy, [2] STREAM_LOST
                                                          (sticky), [3] R3_LOST (sticky, 18.4),
                                                          [4] REFUSED (sticky, 9.1), [12:8] free
                                                          slots
   0x0229          BUSY_EVENT_CNT          R     0        Busy events
   0x022A          STREAM_LOST_CNT         R     0        Lost frames (9.4)
   0x022B          R3_LOST_CNT             R     0        Lost R3s (18.4)
   0x0230          TP_IGNORED_CNT          R     0        TPs and CALs ignored while busy
   0x0231          TP_STATUS               R     0        [0] generator busy, [1] TP_IGNORED
   0x0238          SCAN_STATUS             R     0        [0] HIST_READY, [1] FROZEN_VALID,
                                                          [2] SWAP_PENDING, [3] SWEEP_BUSY, [4] HIST_LOST
   0x0239          HIST_LOST_CNT           R     0        Fine-time increments lost
   0x023A          SWAP_XING               R     0        Crossing index S of the last swap
   0x0240          DRIFT_STATUS            R     0        [0] MOVE_REFUSED (sticky)
   0x0241          GAP_SENT_CNT            R     0        Gap pulses fired
   0x0242          GAP_SKIP_CNT            R     0        Gap pulses skipped (late or busy)
   0x0243          GAP_VOID_CNT            R     0        Gap pulses void
   0x0244          DRIFT_REJ_CNT           R     0        Hits rejected by the tracker
   0x0245          MOVE_APPLIED_CNT        R     0        Moves applied
   0x0246          MOVE_REFUSED_CNT        R     0        Moves refused at the coarse limits
   0x0247          MOVE_DROPPED_CNT        R     0        Moves dropped for a software change
   0x0250          FAILOVER_STATUS         R     0x000E   [0] ACTIVE (1 for B), [1] A up, [2] B up,
                                                          [3] A trusted, [4] B trusted, [5] OFFSET;
                                                          the active input reads trusted (4.8)
   0x0251          A_MISS_CNT              R     0        Crossings without a frame on input A
   0x0252          A_SBE_CNT               R     0        Corrected frames on input A
   0x0253          A_DBE_CNT               R     0        Double-error frames on input A
   0x0254          B_MISS_CNT              R     0        Crossings without a frame on input B
   0x0255          B_SBE_CNT               R     0        Corrected frames on input B
   0x0256          B_DBE_CNT               R     0        Double-error frames on input B
   0x0257          SWITCH_CNT              R     0        Changes of the active input (4.8.6)
   0x0258          SUBST_CNT               R     0        Frames used from the standby (4.8.2)
   0x0259          MISMATCH_CNT            R     0        Crossings with differing usable frames
   0x0260          NOISE_STATUS            R     0        [0] BANK_VALID, [1] BANK_CUT, [2] LIMIT_HIT
                                                          (sticky), [3] DECISION_WAITING (17)
   0x0261          NOISE_BANK_NUM          R     0        Interval number of the bank (17.3)
   0x0262          NOISE_INTERVAL          R     0        Number of the interval in progress
   0x0263          NOISE_SKIP_CNT          R     0        Intervals ended while the bank was held
   0x0264          NOISE_CUT_CNT           R     0        Intervals cut (17.2)
   0x0265          NOISE_MASK_CNT          R     0        AUTO_MASK bits set by the monitor
   0x0266          NOISE_FLAG_CNT          R     0        Noisy channels flagged beyond the limit
   0x0270+w        NOISE_FLAGGED[w]        R     0        Bit i: channel 16w+i flagged (sticky, 17.4)
   0x0280+w        AUTO_MASK[w]            W1C   0        Bit i: channel 16w+i masked by the monitor;
                                                          a 1 written clears it at the next boundary
   0x0300+c        DRIFT_NET[c]            R     0        Net moves of channel c since the enable,
                                                          8-bit signed, saturating, sign-extended
   0x0400+8b+k     TRIPLE[b][k]            R     0        Frozen three-bunch counters of board b:
                                                          k = 0/1 T-1 low/high, 2/3 T, 4/5 T+1,
                                                          6/7 L1As (high word holds bits 23:16)
   0x0500+c        NOISE_COUNT[c]          R     0        Channel c's count in the bank (17.3)
   0x1000+n        BCID_HIST[n]            R     0        Frozen BCID histogram, n = 0 to 3563
   0x4000+64c+f    FINE_HIST[c][f]         R     0        Frozen fine-time histogram, f = 0 to 39
   0x8000+a        ACTIVE[a]               R     --       Voted active value of static register a
   ==============  ======================  ====  =======  ===============================================

14 Reset
========

Reset returns every register, configuration included, to its reset value,
empties every queue and abandons events in flight. While ``rst_n`` is low no
port accepts a transfer: samples and frames are ignored, I2C is not
acknowledged. ``m_data_valid`` and ``m_busy`` are 0 in every cycle with
``rst_n`` low, so no word transfers at the edge that samples it.
``m_trig_valid`` and ``m_tp_samples`` are 0 from the cycle after that edge.
After reset the block waits for the first strobe (section 2.1). The first
event after reset starts with a fresh header, and its L1ID is 0 unless an
ECR preceded it. Frames in flight are abandoned like events, streaming is
off until a commit sets ``STREAM_EN``, and the first frame after reset is
number 0. The failover state takes the reset values of section 4.8.1:
input A active, both inputs up, the standby untrusted, the runs at 0 and
no previous frames, whatever state each input was in before reset. Frames
sampled while ``rst_n`` is low are not counted. Drift tracking is off until a commit sets ``DRIFT_EN``, with its
accumulators, pending moves and ``DRIFT_NET`` at 0. The noise monitor
starts a new interval 0 at crossing 0 with an empty bank, no waiting
decision and ``AUTO_MASK`` clear (17.6). The RAM contents are not
reset and no control state depends on RAM contents written before reset.
Every RAM enable is low while ``rst_n`` is low. A level-1 read that the
buffer accepted before reset is never answered, also when ``rst_n`` is low
for fewer cycles than the read latency of 3 cycles, so the first answer
after reset is that of a read accepted after it. An L1A in the first
crossing after reset is served, its window records being no-data records
(section 8.4).

15 Requests That Meet
=====================

The following table gives the outcome wherever two requests meet on one
resource. Section 18.8 gives the cases of regional readout requests.

.. table:: Outcomes of meeting requests

   =================================================  ============================================
   Case                                               Outcome
   =================================================  ============================================
   I2C and fast-command write in one cycle            I2C first, fast command second (13.1)
   Shadow write and commit boundary                   At or before (B,0): included; later: held
                                                      for the next commit (13.4)
   Commit request and boundary                        At or before (B,0): at B (13.4)
   Shadow upset and commit                            By (B,0) + 1: refused whole; later: the
                                                      groups loading after it keep their old
                                                      values if checked on it (13.4)
   I2C START and end of reset                         Taken only after an idle filtered bus (13.2)
   Swap and release in one write                      Release first (12.2)
   Two commands of one type targeting one crossing    Released in successive crossings (4.4)
   Commands of several types in one release crossing  BCR, ECR, L1A, TP, CAL (4.4)
   ECR and L1A released in one crossing               L1A takes the reset value (4.6)
   TP or CAL during a pulse or burst                  Ignored and counted (11)
   Two hits of one channel in one crossing            Merged, double flag (6.2)
   Close, completion and leading edge in one cycle    Close, completion, edge (6.2)
   L1A in the first crossing after reset              Served with no-data records (8.4)
   Uncorrectable word in another crossing's entry     Double-error record, not counted stale (8.4)
   L1A with no free slot                              Busy event of two header words and a
                                                      trailer (9.1, 10.1)
   Record write and packer slot read in one cycle     Both done, in different banks (9.3)
   Stream request and L1A released in one crossing    Stream request first (4.7)
   BCR at a wrong count inside a frame                Frame ends early, next frame at BCID 0 (4.7)
   Commit of ``STREAM_EN`` and a frame                Frames from the boundary on follow it (4.7)
   Stream request with the frame slots taken          Lost frame, counted, next frame flagged (9.4)
   Stream request with 112 requests waiting           Lost frame, counted, next frame flagged (9.4)
   ECR while streaming                                Frames and frame numbers unchanged (4.7)
   Gap pulse and TP or CAL in one crossing            Gap pulse fires, TP or CAL ignored and
                                                      counted (16.1)
   Gap pulse during a TP or CAL busy window           Gap pulse skipped and counted (16.1)
   TP or CAL during a gap pulse's busy window         Ignored and counted (11)
   Drift move and commit at one boundary, channel     Commit first, then the move on the
   not written since the last commit                  committed value (16.4)
   Drift move on a channel written since the last     Move dropped and counted, software value
   commit                                             kept (16.4)
   Drift move past coarse 0 or 15                     Refused, counted, MOVE_REFUSED set (16.4)
   Drift move and scrub repair of one register        The move writes all three copies from the
                                                      vote, the repair is counted once (16.4)
   Drift move and shadow write in (B,0) + 1 to +40    Move first, the held write after it (16.4)
   Irregular strobe or orbit boundary during a        Pulse void for every channel, counted
   gap pulse's measurement                            (16.2)
   Frames on both inputs in one crossing              One used, by the order of 4.8.2
   Switch of the active input in the crossing of a    The crossing's frame is chosen with the
   BCR, ECR, L1A, TP, CAL or eighth write frame       active input in force in it; the switch
                                                      acts from the next crossing, so the
                                                      command acts once (4.8.6)
   Commit that changes ``FCMD_PRIMARY`` or clears     The commit wins; no switch in that
   ``FAILOVER_EN`` and a switch in one crossing       crossing (4.8.6)
   Commit moving the active input onto a down input   Not moved (4.8.6)
   Neither input usable, or only an untrusted or      No used frame: no commands, a write
   down standby usable                                breaks, counted as in 4.8.3
   Mismatch in a crossing that substitutes            The substitute is used; the standby is
                                                      untrusted from the next crossing (4.8.4)
   Input flapping between clean and bad frames        Up and down by the runs of 4.8.5 only
   Reset with either input in any state               Reset values of 4.8.1 (14)
   Software clear and a new mask for one channel at   Clear first, then the new bit, so the
   one boundary                                       channel ends masked (17.5)
   Commit that changes a ``NOISE_*`` setting at the   The waiting decision applies at B; the
   boundary B where a decision applies                interval ending at B is cut and makes
                                                      none (17.2, 17.4)
   Commit of ``NOISE_*`` at the boundary where the    The interval ends normally, not cut (17.2)
   interval ends by its length
   BCR at a wrong count                               A boundary: counts as an orbit of the
                                                      interval, moves the quiet BCIDs (17.1)
   Boundary less than 1,024 cycles after the          The interval ending there is cut; the
   previous one with a decision waiting               decision waits for its own boundary (17.2)
   Interval end while the bank is held                Not copied, ``NOISE_SKIP_CNT`` + 1 (17.3)
   ``CMD.NOISE_RELEASE`` and an interval end          At or before (E,0): the bank takes the
                                                      interval (17.3)
   Reset in mid-interval                              Counts and decision dropped, interval 0
                                                      from crossing 0 (17.6)
   Mask or unmask in the middle of a pulse            Trailing or leading edge at bin 0 of
                                                      crossing B (17.5)
   Scrub repair and ``AUTO_MASK`` update in one       The update writes all three copies, the
   cycle                                              repair is counted once (17.5)
   =================================================  ============================================

16 Drift Tracking
=================

Drift tracking holds the alignment of a calibration pass during physics.
The test-pulse generator fires a gap pulse in the orbit gap, which holds no
collisions. The tracker (``ctc_drift``) compares every pulsed channel's hit
with a target time and, when a channel's mean error passes a threshold, asks
for its offset to move by one bin. The configuration unit applies the moves
at the next orbit boundary. The tracker never writes configuration itself.

16.1 Gap pulses
---------------

A commit at boundary B whose load changes the active ``DRIFT_EN`` from 0
to 1 is an enabling commit. It latches the active ``TP_BOARD_MASK``, every
``TP_DELAY[b]`` and ``TP_WIDTH`` as that load leaves them (the gap mask, gap
delays and gap width), and gap pulses
use the latched values until the next enabling commit. Later commits of the
TP registers never move a gap pulse. The latched values are held in three
copies with a majority vote, each copy rewritten from the vote every cycle.
These rewrites are not counted in ``SCRUB_CNT``.

An orbit count restarts at 0 at the enabling boundary and advances at every
later orbit boundary, returning to 0 when it would reach or pass the
``DRIFT_PERIOD`` in force from that boundary. While ``DRIFT_EN`` is 1, a gap
pulse is due in the crossing G whose BCID is ``GAP_BCID`` in every orbit
whose count is 0.
Every setting below is the one in force in crossing G. The pulse is decided
in (G, 1), ahead of the release step of G (section 4.4). The rows of the
following table are taken in order, and a skipped pulse adds exactly 1 to
``GAP_SKIP_CNT`` and makes nothing busy. A crossing G that a wrong-phase
strobe cuts short before its phase 1 has no decision, and an orbit in which
no crossing has the BCID ``GAP_BCID`` (after a BCR at a wrong count) has no
gap pulse. Neither counts anything.

.. table:: Gap pulse decision

   ========================================================  =============================
   Condition in crossing G                                   Outcome
   ========================================================  =============================
   ``BCID(G) + DRIFT_XING + 5 + P > 3563``, P = 4            Skipped, ``GAP_SKIP_CNT`` + 1
   ``BCID(G) + 25 > 3563``                                   Skipped, ``GAP_SKIP_CNT`` + 1
   Generator busy from an earlier TP or CAL                  Skipped, ``GAP_SKIP_CNT`` + 1
   Moves of an earlier gap pulse still waiting (16.4)        Skipped, ``GAP_SKIP_CNT`` + 1
   Otherwise                                                 Fired, ``GAP_SENT_CNT`` + 1
   ========================================================  =============================

P is the tracker's processing time in crossings. The first condition keeps
the measured crossings and the tracker's decision inside the gap of the same
orbit, so the moves are ready before the next boundary. The second keeps
every hit of the pulse inside the gap whatever the channel offsets, since a
pulse hit is assigned at most 1 + 7 + 15 + 2 crossings after G. A fired pulse drives board b of the gap mask high from
absolute bin ``40*(G + 1 + GAP_COARSE[b]) + GAP_FINE[b]`` for the gap width in
bins, and makes the generator busy from G to G+10 as a TP does. A TP or CAL
that reaches the generator in the decision cycle or later in that window is
ignored and counted (section 11), also when an irregular strobe delayed its
release step from an earlier crossing. The busy bit of ``TP_STATUS`` reads 1
from (G, 2) to the end of crossing G+10. ``GAP_SENT_CNT`` and
``GAP_SKIP_CNT`` count in the cycle after the decision.
The hits of a gap pulse are ordinary hits: they are recorded, form
primitives and are counted in the histograms like any others.

16.2 Measurement
----------------

For a pulse fired in G, with D = ``DRIFT_XING``, the tracker takes the
record-close pops (section 6.4) of the four crossings A = G+D-1 to G+D+2,
which close at (A+3, 0). Four crossings hold every entry within the capture
window whatever ``PHASE`` and ``DRIFT_TARGET`` are, because the corrected time
of such an entry lies from 15 bins before crossing G+D to 93 bins after its
start. It looks only at the channels of boards in the gap
mask. The error of a popped entry of such a channel is, in signed bins,
``e = 40*(A - G - D) + fine - PHASE - DRIFT_TARGET`` (-118 to 119), where fine is the
entry's corrected fine time and ``PHASE`` is the value in force in G. That
is the ``PHASE`` in force at the entry's raw crossing, because the previous
orbit boundary lies more than 3,400 crossings before G and a boundary after
G voids the pulse. A ``PHASE`` change or a phase scan therefore never moves
an offset.

Per channel, the entry with the smallest ``|e|`` counts, the earlier one on
a tie. It is a sample when ``|e| <= DRIFT_CAPTURE``. Every other entry of the channel in the four crossings, and the counting entry when it is not a
sample, adds 1 to ``DRIFT_REJ_CNT``. A channel without an entry has no
sample.

The pulse is void, for every channel, when an irregular strobe (one counted
in ``STROBE_ERR_CNT``) falls in a crossing X with ``G+D-21 <= X <= G+D+5``,
or when an orbit boundary falls in a crossing from G+1 to G+D+5. The first
range holds every strobe that can make an entry of the four crossings
unspecified by the 16-cycle rule of section 2.1, or one dead time after such
an entry, or void their records. A void pulse adds 1 to
``GAP_VOID_CNT`` and nothing else: it gives no samples, rejects nothing and
leaves the accumulators alone.

16.3 Accumulation
-----------------

Each channel has a signed sum S and a count N, both 0 after reset, at an
enabling commit and at a commit that changes the active ``DRIFT_AVG``. The settings are those in force in G. A sample e of a
non-void pulse adds e to S and 1 to N. When N reaches ``2^DRIFT_AVG`` or
more, the channel is decided and S and N return to 0. A channel is decided
only in a pulse that gives it a sample.

.. table:: Channel decision

   =======================================  =====================================
   Sum                                      Move
   =======================================  =====================================
   ``S >= DRIFT_THRESHOLD * 2^DRIFT_AVG``   -1 bin (the hits are late)
   ``S <= -DRIFT_THRESHOLD * 2^DRIFT_AVG``  +1 bin (the hits are early)
   Otherwise                                None
   =======================================  =====================================

The tracker walks the channels after the close of G+D+2 and has every move
of the pulse ready 40 port cycles after (G+D+5, 0). ``DRIFT_REJ_CNT`` and
``GAP_VOID_CNT`` read the pulse's counts from 40 cycles after (G+D+5, 0). A
commit that changes ``DRIFT_AVG`` in the cycles between the close of G+D+2
and that point (after a BCR at a wrong count) clears S and N when the pulse
has been added.

16.4 Moves
----------

The moves of a pulse are applied at the first orbit boundary B whose cycle
(B, 0) comes at least 40 cycles after (G+D+5, 0). Until then they are
waiting. After a BCR at a wrong count that boundary can be an orbit later,
and the gap pulse due in between is skipped when the earlier pulse has
moves waiting (16.1). A move of +1 bin adds one to ``FINE_OFF``, and from 39 gives
``FINE_OFF`` 0 with ``COARSE_OFF`` + 1. A move of -1 bin subtracts one, and
from 0 gives 39 with ``COARSE_OFF`` - 1. Boundary B applies the waiting moves
whether or not it takes a commit, channel by channel, in this order:

1. A channel whose ``CH_CFG`` shadow took an accepted write, completed at
   or before (B, 0), since the last commit before B whose deskew group loaded,
   or whose ``CH_CFG`` shadow fails its parity check in (B, 0) + 1, has its
   move dropped, and ``MOVE_DROPPED_CNT`` increments. A refused write and a
   move's own shadow write do not count as writes. Software always wins, and
   a shadow upset stays for the next commit to refuse.
2. A move that would take ``COARSE_OFF`` below 0 or above 15 is refused.
   ``MOVE_REFUSED_CNT`` increments and the sticky ``MOVE_REFUSED`` is set.
3. Otherwise the move is applied. Its base is the channel's offsets as the
   deskew group loads them at B (the shadow's when B takes a commit whose
   deskew group passes its check, the voted active values otherwise). In
   (B, 0) + 2, the deskew group's load cycle, all three active copies and the
   shadow of ``CH_CFG[c]`` take the moved offsets with the base's
   ``CH_MASK`` and a fresh parity. ``MOVE_APPLIED_CNT`` increments and
   ``DRIFT_NET[c]`` moves by one toward the move, saturating at -128 and 127.

The moved offsets are used by the words of crossings B and later, as a
commit's are. A copy that disagreed with the vote in the load cycle is
rewritten with the others and counted once in ``SCRUB_CNT``. A boundary that
takes moves holds every shadow write completed after (B, 0), also when it
takes no commit, and applies it after the moves, so the write wins at the
next commit. Without a commit such a write completed in (B, 0) + 1 or
(B, 0) + 2 is in the shadow from (B, 0) + 3, and with one the rules of
section 13.4 hold. ``DRIFT_NET`` reads a boundary's moves from (B, 0) + 3.
The move counters and ``MOVE_REFUSED`` count them in (B, 0) + 5, so they
read the new values from (B, 0) + 6. At an enabling commit ``DRIFT_NET`` is
cleared before the boundary's moves are applied. Reset drops waiting moves.


17 Noise Monitor
================

The noise monitor (``ctc_noise``) counts every channel's leading edges in
crossings where the chamber should be quiet. A channel whose count in an
interval passes a threshold can be masked automatically, before its noise
floods the trigger and the readout. The counts of an interval are read
through the register space.

17.1 Quiet crossings
--------------------

The monitor counts the samples of ``i_samples`` as they arrive, before any
mask, with the word timing of section 2.3. It keeps each channel's last
sample bit, 0 after reset, and the first word counted is the one in phase 0
of crossing 0. A leading edge is a 1 whose previous sample is 0, as in
section 5.1, so a word holds 0, 1 or 2 edges. Dead time, ``CH_MASK`` and
``AUTO_MASK`` play no part. A word belongs to the crossing in which it
arrives, by the phase counter, also around an irregular strobe.

A raw crossing R is quiet when both of the following hold:

* ``NOISE_FIRST <= BCID(R) <= NOISE_LAST``, with the values of the interval
  (17.2). A ``NOISE_FIRST`` above ``NOISE_LAST`` leaves no crossing quiet.
  BCID(R) is the bunch counter's value in crossing R, so a BCR at a wrong
  count moves the quiet crossings with the counter.
* The test-pulse generator was not busy in phase 0 of any crossing R-8 to R.
  Busy has the meaning of bit 0 of ``TP_STATUS`` (sections 11 and 16.1), for
  TPs, CALs and gap pulses alike.

The edges of every word of a quiet crossing are added to the channel's count,
which saturates at 0xFFFF. The busy rule keeps out every raw crossing in
which a test-pulse edge can arrive. A pulse scheduled at p rises on the
strobe by crossing p+8, and the generator stays busy up to p+10, so the
eight crossings of margin hold every edge that the front end returns to
``i_samples`` within 200 ns of the strobe. A test-pulse edge is then never
counted. ``NOISE_LAST`` is clamped at 3546 because a raw crossing up to 17
before the end of the orbit holds hits of the next orbit's first bunches
(``COARSE_OFF`` 15 plus a carry of 2). The default window, 3444 to 3546,
lies in the gap.

17.2 Intervals
--------------

An interval is a run of whole crossings from one orbit boundary S up to the
crossing before a later boundary E. The first interval starts at crossing 0
and is numbered 0, and every interval takes the next number, modulo
65,536. At its start the interval latches ``NOISE_FIRST``, ``NOISE_LAST``,
``NOISE_PERIOD``, ``NOISE_THRESHOLD``, ``NOISE_AUTOMASK`` and
``NOISE_MASK_LIMIT`` as boundary S leaves the active values (after the load
of a commit at S), and uses them for its whole length.

The interval ends at the first boundary E at which one of the following
holds, and the next interval starts at E:

* At least ``2^NOISE_PERIOD`` boundaries have passed since S, E included.
  A BCR at a wrong count makes a boundary and counts as one.
* A commit at E changes the active value of at least one ``NOISE_*``
  register. The interval is then cut, unless the first condition holds too.

An interval is also cut when it ends while a decision of an earlier
interval has not yet been applied (17.4), which needs a boundary less than
1,024 cycles after the previous one, so a BCR at a wrong count. A cut interval makes no mask
decision. It adds 1 to ``NOISE_CUT_CNT``, and its bank, when it gets one,
reads ``BANK_CUT`` 1.

17.3 Readable bank
------------------

The counts of an interval are final with the last word of crossing E-1. At
E they are copied to the readable bank and the counting restarts at 0 for
the words of crossing E. When ``BANK_VALID`` is 0 at (E, 0), the bank takes
the 256 counts, the interval's number in ``NOISE_BANK_NUM`` and its cut bit
in ``BANK_CUT``, and ``BANK_VALID`` is set. When ``BANK_VALID`` is 1, the
bank is held, the interval's counts are not copied and ``NOISE_SKIP_CNT``
increments. The bank, ``BANK_VALID``, ``BANK_CUT``, ``NOISE_BANK_NUM``,
``NOISE_INTERVAL``, ``NOISE_SKIP_CNT`` and ``NOISE_CUT_CNT`` read the values
of boundary E from (E, 0) + 8. The counters count in (E, 0) + 7, so a
``CMD.CLEAR`` completed in (E, 0) + 6 still lets them count, and one
completed in (E, 0) + 7 clears the new counts too.

Software reads the bank and writes ``CMD.NOISE_RELEASE``, which clears
``BANK_VALID`` in the cycle after the write completes. A release completed
at or before (E, 0) frees the bank for the interval ending at E. One
completed from (E, 0) + 1 to (E, 0) + 6 finds ``BANK_VALID`` 0 when the bank
takes that interval and is ignored, and one completed at (E, 0) + 7 or later
releases the new bank. A release with no valid bank is ignored. Reads of
``NOISE_COUNT`` while ``BANK_VALID`` is 0 return 0. ``NOISE_BANK_NUM`` and
``BANK_CUT`` keep the values of the last bank taken. Counting and decisions go on whether the bank is held or not.

17.4 Decisions
--------------

An interval that ends uncut with ``NOISE_AUTOMASK`` 1 makes a decision.
Its noisy channels are those whose count exceeds ``NOISE_THRESHOLD``. Let n
be the number of ``AUTO_MASK`` bits set at (E, 0) + 4, after the updates of
boundary E (17.5), and let the room be ``NOISE_MASK_LIMIT - n``, or 0 when
that is negative. The monitor takes the noisy channels whose ``AUTO_MASK``
bit is 0 at (E, 0) + 4 in ascending channel order. The first ones, up to the
room, get a new mask bit. Each one after the room is full sets its bit of
``NOISE_FLAGGED``, adds 1 to ``NOISE_FLAG_CNT`` and sets the sticky
``LIMIT_HIT``. A noisy channel already masked gets nothing. The flags,
``NOISE_FLAG_CNT`` and ``LIMIT_HIT`` change in (E, 0) + 1,023 and read the
decision from (E, 0) + 1,024, so a ``CMD.CLEAR`` completed in
(E, 0) + 1,022 still lets them count, and one completed in (E, 0) + 1,023
clears them. From then until its boundary ``DECISION_WAITING`` reads
1. A decision counts as made from E on for the cut rule of 17.2.

The new mask bits are applied at the first orbit boundary B whose cycle
(B, 0) comes at least 1,024 cycles after (E, 0). Normally that is the next
boundary, one orbit after the interval ends. An edge in the last cycle of
crossing E-1 therefore always meets a mask decided with it at B or later,
never at E. At B, ``NOISE_MASK_CNT`` adds the number of new bits and
``DECISION_WAITING`` clears, both read from (B, 0) + 2 as ``AUTO_MASK`` is.
The decision is applied at B, so an interval that ends at B is not cut by
it.

The limit holds at every boundary: bits are set only at a decision's
boundary, n counts every bit that can still be set then, and software
clears only remove bits. A commit that lowers ``NOISE_MASK_LIMIT`` below the
bits already set clears none of them, and no new bit is set until software
has cleared enough.

17.5 Automatic mask
-------------------

``AUTO_MASK`` holds one bit per channel in the configuration unit, in three
copies with a majority vote and the scrub of section 13.5. A copy that
disagrees with the vote is rewritten, and ``SCRUB_CNT`` increments once per
16-bit ``AUTO_MASK`` register repaired. The edge extraction takes
``CH_MASK OR AUTO_MASK`` as the channel's mask (section 5.1). Only the
monitor sets bits, and only software clears them.

A write of ``AUTO_MASK[w]`` is a clear request. Each 1 in the data marks the
channel's bit to clear, and the marks of several writes accumulate. The
marks of every write completed at or before (B, 0) act at the next orbit
boundary B, whether or not B takes a commit. A later write acts at the
boundary after. At a boundary the new value is

    ``AUTO_MASK = (AUTO_MASK AND NOT clears) OR new bits``

so the clears act first, and a channel that software clears and the monitor
masks at one boundary ends masked. The new value is loaded into all three
copies in the edge group's load cycle (B, 0) + 1 and is used by the words
of crossings B and later, as a commit's ``CH_MASK`` is. ``AUTO_MASK`` reads
the voted value, the new one from (B, 0) + 2. ``CMD.CLEAR`` leaves
``AUTO_MASK`` and the waiting clears alone. A commit never changes
``AUTO_MASK``, and the monitor never writes ``CH_CFG``.

A mask gates the channel's samples at the edge extraction, which then sees
an all-zero stream (section 5.1). A mask that starts at B in the middle of a
pulse ends the pulse at bin 0 of crossing B, and the active hit completes
with that trailing edge. A clear at B in the middle of a pulse gives a
leading edge at bin 0 of crossing B, because the masked stream's last sample
was 0. Every hit of a masked channel is gone from the trigger map, the
records, the events, the frames, the histograms and the drift tracker. Its
noise count is not affected.

17.6 Registers and reset
------------------------

The settings are given in the following table. They are static registers
(section 13.3) and commit like the others.

.. table:: Noise monitor settings

   ================  =======  ===================================================
   Register          Reset    Meaning
   ================  =======  ===================================================
   NOISE_FIRST       3444     First quiet BCID
   NOISE_LAST        3546     Last quiet BCID, clamped at 3546
   NOISE_PERIOD      4        Interval of ``2^NOISE_PERIOD`` orbits, 0 to 12
   NOISE_THRESHOLD   100      A count above it is noisy
   NOISE_AUTOMASK    0        1 lets decisions set ``AUTO_MASK``
   NOISE_MASK_LIMIT  16       Most ``AUTO_MASK`` bits set at once, 0 to 256
   ================  =======  ===================================================

Reset clears the counts, the bank and ``BANK_VALID``, the interval number,
the waiting decision, ``AUTO_MASK``, the waiting clears, ``NOISE_FLAGGED``
and the counters. The first interval after reset starts at crossing 0.
Words presented before the first strobe are not counted. No register access
can complete in the first cycle after reset ends: an I2C transaction needs
a START after four filtered samples (section 13.2), and a fast-command
write needs the time base. Every register reads its reset value until an
access or an event changes it.

18 Regional Readout Requests
============================

A second trigger level, a fixed-latency system of its own, asks for the
data of one crossing in a region of the chamber with a regional readout
request (R3). An R3 reuses the triggered path: its own release queue, the
matcher's request queue, single-record buffers in the slot store, and the
packer, which sends it as a packet with a bounded priority over events and
frames.

18.1 Command
------------

A used frame with WR_FIRST = 1 and WR_VALID = 0 is an R3, and its WR_NIBBLE
(d10:7) is the region mask. It shares a frame with any other command bit.

* **Nonzero mask.** The R3 is accepted. Inside an active write sequence
  (section 4.3) it pauses the sequence: the frame neither breaks nor advances
  it, and the write completes with its eighth WR_VALID frame. Outside a
  sequence it starts none and counts no write error.
* **Mask 0.** The frame requests nothing and takes no number.
  ``R3_MASK_ERR_CNT`` increments and the sticky ``R3_MASK_ERR`` is set. It
  breaks an active sequence as a frame without WR_VALID did before
  (``WRITE_ERR_CNT`` +1 and ``WRITE_ERR``), and outside a sequence it counts
  no write error.

An accepted R3 decoded in crossing d passes the L1A delay: it is stamped
``t = d + L1A_DELAY`` and reads crossing ``T = t - R3_LATENCY``, both with the
values in force at d (the decode step of section 4.4, after the commit
switch of a boundary). It has an in-order release queue of its own of 16
entries and is released in ``r = max(t, r_prev + 1)`` like every other
command type, so no R3 is lost, repeated or reordered when a delay
changes. Within one release crossing the commands act in the order BCR,
ECR, L1A, R3, TP, CAL.

Each R3 carries a FRAME_LOSS bit fixed at decode. It is 1 when a crossing
without a used frame (section 4.8.3, a missing or dropped frame) came after
the decode crossing of the previous accepted R3, or since the time base
started after reset when there is none. The condition then starts afresh.
An R3 frame that is itself dropped is therefore seen by the next accepted
R3. The flag is meaningful where the link sends a frame in every
crossing, with idle frames where it has no command, because a crossing with
valid low is a missing frame.

The R3 counter is 0 after reset. It gives its value to every R3 at release
and then increments modulo 2^24, so it counts accepted R3s only. ECRs, L1As
and frames leave it alone. ``R3_NUM_LO`` and ``R3_NUM_HI`` read the number
of the next R3 to be released.

An R3 released in crossing r reaches the matcher and the derandomizer in the
same cycle as an L1A released in r, (r, 3) in a crossing of full length
(section 4.4), and behind it in order.

18.2 Region
-----------

Bit q of the mask covers strips ``q*N_STRIPS/4`` to ``(q+1)*N_STRIPS/4 - 1``
of all four layers. Channel c belongs to region q when
``(c / 16) mod 4 = q``, so at 16 boards region q is boards q, q+4, q+8 and
q+12, and at 4 boards it is board q. A channel is in the request's region
when its region's bit is set.

18.3 Matcher
------------

An R3 enters the matcher's in-order request queue (section 8.3) behind the
L1A of its release crossing. It reads the one record of crossing T as a
window record at position 0, with no T-1 or T+1 read and no three-bunch
update. The queue takes every admitted request presented to it in one
cycle, in the order stream request, L1A, R3, so a wrong-phase strobe that
brings the requests of two crossings into one cycle loses none. ``R3_LATENCY`` has the
legal range of ``L1_LATENCY``, 16 to 480, and
is clamped like it, so record T is written before it is read and not yet
overwritten. The read follows every rule of the record timing table of
section 9.3.

With L1As, stream requests and R3s released in every crossing, any 4
consecutive crossings need at most 24 L1A reads, 7 stream reads and 4 R3
reads, 35 of the 36 cycles in which the level-1 buffer accepts reads. Of
these, up to 28 are window reads, and an output entry is free again 6 cycles
after its read is issued, so the matcher keeps 6 entries for window records
(section 8.3); with 4 the window reads of WIN_LEN 5 would not fit and the
backlog would grow. A search of every timing state of the matcher and the
record intake with requests of every kind in every crossing gives at most
N = 4 requests in the queue and a wait of at most B = 1 cycle for a window
record, at every window length, in crossings of full length (section 8.3). Both bounds are
asserted by the matcher's bound checker and checked at 4 boards for a
bounded depth after reset (``make formal``).

18.4 Buffers
------------

Packets never take one of the 16 event slots. The slot store's rows 128 to
143 (section 9.3) are 16 single-record buffers, of which R3s may hold
``R3_BUFFERS`` (1 to 16, default 8). An R3 is decided at the time of an L1A
of its crossing (section 9.1), (r, 9) in a crossing r of full length. An R3
released with an L1A is decided in the cycle of that L1A and after it.
It takes a buffer when it was admitted (section 8.3) and fewer than
``R3_BUFFERS`` buffers are held, counting every buffer taken by an earlier
decision whose packet's trailer transferred less than two cycles before, or
not at all. Otherwise the R3 is lost whole.

A lost R3 increments ``R3_LOST_CNT``, sets the sticky ``R3_LOST`` flag and
sets a pending lost flag, and its FRAME_LOSS bit is ORed into a pending
FRAME_LOSS flag. The next R3 that takes a buffer carries both pending flags
in its header, ORed with its own FRAME_LOSS bit, and they then clear.
``CMD.CLEAR`` clears ``R3_LOST_CNT`` and ``R3_LOST`` but leaves the pending
flags and the R3 counter, which only reset clears. A ``CMD.CLEAR`` in the
cycle of a lost R3's decision clears the counter and the flag and then counts
that R3. A lost R3's record, if it
was admitted, is taken and dropped, and it sends no word.

After a commit that lowers ``R3_BUFFERS``, packets already holding buffers
keep them until their trailers transfer, and new R3s are lost until fewer
than the new value are held. L1As and frames keep all 16 slots and every
rule of section 9, and ``m_busy`` keeps its meaning.

The R3's record is taken from the matcher by the rules of section 9.3 and
written to its buffer. The region's COUNT, a population count of the
record's MAP bits in the region (0 for a double-error record, whose TRUNC
and OVERFLOW are also 0 as in an event), is formed by a pipeline as the record is
taken. The packet's descriptor enters the packet queue of 16 entries in its
enqueue cycle, ``CTC_R3_COUNT_LAG`` (4) cycles after its record is taken.
The packet queue is never full, because at most 16 buffers are held.

18.5 Priority
-------------

The packer takes descriptors from two queues: the descriptor queue of
events and frames (section 9.2) and the packet queue. A unit is an event,
one event of a busy run, a frame or a packet. The packer chooses at every
boundary between units and never inside one. A descriptor is waiting in a
cycle from two cycles after its enqueue cycle on. The second and later
events of a busy run wait instead from the cycle after the run's previous
event's trailer is first offered, except the first event without an L1ID,
whose descriptor is taken again (section 9.2).

At a boundary the packer sends a waiting packet first, unless the unit it
just sent was a packet and an event or frame is waiting. The boundary is the
first cycle in which the trailer of the unit before is offered on
``m_data``. When nothing is waiting then, the packer takes the first
descriptor that becomes waiting, and when both kinds become waiting in one
cycle it applies the same rule. After reset the unit before counts as not a
packet. The packer takes a descriptor in the cycle in which it chooses it,
and places header 0 in its output buffer in that cycle, so section 9.2's take
rule holds with "the event before k" read as the unit before.

Packets therefore alternate with events and frames whenever both kinds wait.
A packet waits at most for the unit in progress and one event or frame per
packet ahead of it, an event or frame waits at most one packet per unit ahead
of it, and R3s at any rate never starve events. Events keep L1ID order,
frames keep theirs and packets leave in request order. The packer still
sends one word in every cycle in which a word is queued and ``m_data_ready``
is high (section 10.3), across every kind of unit.

18.6 Packet format
------------------

A packet is two header words, one block for crossing T and a trailer. The
block is never suppressed. It is the crossing word, then one hit word for
each kept slot whose channel is in the region, in slot order, then the 8 map
words (N_CH/32) when TRUNC is set, with every bit outside the region
cleared. The crossing word's COUNT is the region's count (18.4), and its
other fields are those of an event's crossing word at position 0. TRUNC is
the record's, whatever the region's count. A no-data
or double-error record gives the crossing word alone with its flag, as in
events (section 10.1).

.. table:: Packet words

   ===============  ====================================================================
   Word             Bits
   ===============  ====================================================================
   Packet header 0  [31:28] 0x6, [27:24] region mask, [23:0] request number
   Packet header 1  [31:28] 0x7, [27] LOST, [26] FRAME_LOSS, [25] NODATA, [24] DBE,
                    [23] SBE, [22] TRUNC, [21] OVERFLOW, [20:12] 0, [11:0] BCID of T
                    (0 when NODATA or DBE)
   Crossing         As in events (section 10.2), position 0, COUNT of the region
   Hit              As in events
   Map              MAP[32j+31:32j] with the bits outside the region cleared
   Packet trailer   [31:28] 0xE, [27:16] request number[11:0], [15:0] words in the
                    packet, trailer included
   ===============  ====================================================================

NODATA, DBE, SBE, TRUNC and OVERFLOW are those of record T. LOST and
FRAME_LOSS are the flags of section 18.4. ``m_data_last`` is high on the
trailer only.

18.7 Registers and reset
------------------------

The R3 registers are given in the following table (section 13.6).

.. table:: Regional readout registers

   ===============  =======  ====  ======  ==========================================
   Register         Address  Kind  Reset   Meaning
   ===============  =======  ====  ======  ==========================================
   R3_LATENCY       0x002E   S     400     [8:0] 16 to 480, clamped
   R3_BUFFERS       0x002F   S     8       [4:0] buffers R3s may hold, 1 to 16,
                                           clamped
   R3_NUM_LO        0x020C   R     0       Next request number [15:0]
   R3_NUM_HI        0x020D   R     0       Next request number [23:16]
   R3_MASK_ERR_CNT  0x020E   R     0       R3 frames with mask 0
   R3_LOST_CNT      0x022B   R     0       Lost R3s (18.4)
   ===============  =======  ====  ======  ==========================================

``TIMING_STATUS`` bit 6 is the sticky ``R3_MASK_ERR`` and ``READOUT_STATUS``
bit 3 the sticky ``R3_LOST``. Both settings are static and commit like the
others. A queued R3 carries its T, fixed at decode, so a commit of
``R3_LATENCY`` while R3s wait moves only the R3s decoded from the boundary
on. ``R3_BUFFERS`` is judged at each decision with the value in force then.

Reset clears the R3 counter, the release queue, the pending LOST and
FRAME_LOSS flags, the FRAME_LOSS condition, the held buffers and the packet
queue, and abandons packets in flight like events. No register access can
complete in the first cycle after reset ends (section 17.6), and every R3
register reads its reset value until an access or an event changes it.

18.8 Requests that meet
-----------------------

.. table:: Outcomes of meeting requests with R3s

   =================================================  ============================================
   Case                                               Outcome
   =================================================  ============================================
   R3 and L1A in one frame or one release crossing    Both served; the L1A first in the matcher
                                                      queue and at the decisions (18.1, 18.4)
   R3 and stream request in one release crossing      Stream request first (4.7, 18.1)
   R3 in an addressed write                           The write pauses and completes with its
                                                      eighth WR_VALID frame (18.1)
   R3 with mask 0 in an addressed write               Write broken and counted, its remaining
                                                      WR_VALID frames counted as in 4.3, R3
                                                      counted as a mask error (18.1)
   R3 frame with a double error                       Dropped, no number; FRAME_LOSS on the next
                                                      accepted R3 (18.1)
   R3 and commit of ``R3_LATENCY`` while R3s wait     Waiting R3s keep the T of their decode
                                                      (18.7)
   R3 and commit of ``R3_BUFFERS``                    The decision uses the value in force at
                                                      it (18.4)
   R3 with ``R3_BUFFERS`` buffers held                Lost, counted, next R3 with a buffer
                                                      flagged (18.4)
   R3 in the crossing of a BCR or ECR                 Served; its number and T are unchanged,
                                                      and its BCID is the record's (18.1, 18.6)
   Packet and event or frame waiting at a boundary    Packet first unless a packet was just sent
                                                      (18.5)
   Wrong-phase strobe                                 The release step and the decision follow
                                                      sections 2.1 and 9.1 as for an L1A; no R3
                                                      is lost or reordered
   Reset in mid-request                               R3s and packets in flight abandoned, the
                                                      counter and flags reset (18.7)
   Register access in the first cycle after reset     Cannot complete; reset values (18.7)
   =================================================  ============================================
