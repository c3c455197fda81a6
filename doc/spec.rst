==========================================
kestrel-match: lockstep compare monitor
==========================================

.. contents::
   :local:
   :depth: 2

Overview
========

kestrel-match watches an original vintage board (side A) and a replica of one of its chips (side B) pin for
pin. It turns each side's noisy bus-clock and data pins into a clean stream of bus cycles, pairs cycle *n* of A
with cycle *n* of B even when one side runs up to ``MAX_SKEW`` cycles ahead, compares each pair under don't-care
masks, triggers on the first real divergence (or another enabled cause), keeps a pre/post-trigger trace in one
SRAM macro and streams it out on AXI4-Stream. Software controls it over AXI4-Lite.

::

  i_a_* -> pin_frontend A -> strobe_sampler A --+
                                                +-> skew_aligner -> comparator -> capture_ctrl <-> ram_1rw
  i_b_* -> pin_frontend B -> strobe_sampler B --+                      |              |
                                                                        v              v
                      axil_regs <-> monitor_ctrl (arm / trigger / end) <------- stream_out -> AXI4-Stream

Everything runs on one clock, ``i_clk``, 400 MHz (2.5 ns). One *sample* is one core cycle. The bus clock pins
are never used as clocks. ``i_rst_n`` is synchronous and active low; all control state is reset.

Conventions used below: "in cycle *t*" means the value a register holds between rising edges *t* and *t+1*; a
*pulse* is high for one cycle. *Armed* means state ARMED or TRIGGERED. The *arm cycle* is the cycle in which
``run_start`` (the internal start-of-run pulse, see `Monitor control`_) is high; the monitor is armed from the
next cycle on.

Parameters
==========

============ ======= ===============================================================================
parameter    default meaning, legal range
============ ======= ===============================================================================
WIDTH        32      data pins per side, 1..32; records zero-extend to 32 bits
FILTER_LEN   3       glitch filter length in samples, 2..8
MIN_PERIOD   8       reset value of the MIN_PERIOD register (core cycles)
MAX_PERIOD   4096    reset value and upper limit of the MAX_PERIOD register; at most 4096
MAX_SKEW     4       largest tolerated lead or lag between the sides, in bus cycles, 1..7
DEPTH        256     capture records, a power of two, 4..256; 256 x 128 bits is one SRAM macro
AXIL_ADDR_W  8       AXI4-Lite byte address width, at least 8
============ ======= ===============================================================================

Top-level ports
===============

================================= ===== =====================================================================
port                              dir   meaning
================================= ===== =====================================================================
``i_clk``, ``i_rst_n``            in    core clock; synchronous active-low reset (already synchronized)
``i_a_bus_clk``, ``i_a_pins``     in    side A bus clock and WIDTH data pins, asynchronous
``i_b_bus_clk``, ``i_b_pins``     in    side B bus clock and WIDTH data pins, asynchronous
``i_axil_*``, ``o_axil_*``        -     AXI4-Lite slave, 32-bit data, AXIL_ADDR_W address; AxPROT ignored
``o_axis_*``, ``i_axis_tready``   -     AXI4-Stream master, the capture trace: ``o_axis_tvalid``,
                                        ``o_axis_tdata[31:0]``, ``o_axis_tlast``
``o_irq``                         out   level, OR of enabled events
``o_trigger``                     out   high from the trigger until the next arm
``i_trig_in``                     in    external trigger, asynchronous, rising edge
================================= ===== =====================================================================

Pin front end
=============

One per side (``km_pin_frontend``): synchronizers, glitch filters, and the bus-clock edge qualifier.

Synchronizer
------------

Every board pin and ``i_trig_in`` passes through ``km_sync_2ff``: two flops per bit, reset to 0. If ``x[t]`` is
the pin value captured by the first flop at edge *t*, the synchronizer output in cycle *t* is ``x[t-1]``.

Glitch filter
-------------

``km_glitch_filter``, one per pin including the bus clock. It keeps the last FILTER_LEN synchronized samples
(the current one and FILTER_LEN-1 history flops) and a filtered level, all reset to 0. When all FILTER_LEN samples
are equal, the filtered level takes their value at the next edge; otherwise it holds. So a pulse of FILTER_LEN-1
samples never passes and one of FILTER_LEN samples does.

::

  sync     ___/^^^^^^\_______/^^\_____          FILTER_LEN = 3
  samples     1  2  3  4        1  2  (pulse of 2: removed)
  filtered ____________/^^^^^^\________
                      ^ level taken one edge after the 3rd equal sample

Latency: a pin level first captured by the first synchronizer flop at edge *k* and held through edges
*k .. k+FILTER_LEN-1* appears on the filtered output from edge *k+1+FILTER_LEN* on (5 edges for
FILTER_LEN = 3). Data pins and the bus clock have the same latency, so their relative timing is kept, to within
one sample while the pins' delays to their first synchronizer flops differ by less than a sample: the block's
constraints bound each of them to 500 ps (a fifth of a sample), and ``make pnr_report`` prints their spread.

A glitch of up to FILTER_LEN-1 samples next to a transition of a level that lasts at least 3 x FILTER_LEN - 2
samples moves the filtered transition up to FILTER_LEN-1 samples earlier or 2 x (FILTER_LEN-1) later; in a shorter
level it can remove the level. Glitches at least FILTER_LEN samples apart do not add up. The zero-false-divergence
figure assumes such glitches, bus-clock phases and data levels of at least 3 x FILTER_LEN - 2 samples (7 at
FILTER_LEN 3; a 25 MHz bus clock gives 8), and at least 3 x (FILTER_LEN-1) samples strictly between the strobe's
sample and the first sample of each data change.

Edge qualifier
--------------

``km_edge_qualifier`` watches the filtered bus clock. A register holds the previous filtered level; an *edge*
is a cycle in which the filtered level differs from it and equals the active level (1 for rising, the default;
0 when EDGE_CFG selects falling). A period counter ``count`` holds the number of cycles since the reference.

States: OFF (not armed), WAIT (armed, no reference yet), LOCKED (reference set), STOPPED (timed out, no
reference). In every armed cycle *t*:

================= ================================= =============================================================
state             condition in cycle *t*            action
================= ================================= =============================================================
any               arm cycle (``run_start``)         go to WAIT, ``count`` <= 1, clear counters and flags
WAIT              edge                              go to LOCKED, ``count`` <= 1 (reference only; no cycle)
WAIT, LOCKED      no edge and ``count`` = MAX       *timeout* pulse; go to STOPPED
WAIT, LOCKED      no edge, ``count`` < MAX          ``count`` <= ``count`` + 1
LOCKED            edge and ``count`` < MIN          *violation* pulse; reference kept, ``count`` <= ``count`` + 1
LOCKED            edge and MIN <= ``count`` <= MAX  *accept* pulse (one bus cycle); ``count`` <= 1
STOPPED           edge                              go to LOCKED, ``count`` <= 1 (reference only; no cycle)
OFF               not armed                         nothing; no pulses
================= ================================= =============================================================

MIN and MAX are the MIN_PERIOD and MAX_PERIOD registers. The period of an edge is ``count`` in its cycle, i.e. the
number of cycles since the reference edge (or since the arm cycle). A bus period above MAX is always seen as a
timeout first (the counter reaches MAX before the late edge arrives); that edge then only sets a new reference.
After a timeout the side reports no further timeout until it has seen an edge. A short-period edge never moves
the reference, so ringing that survives the filter cannot shift the next real edge.

::

  count    1 2 3 ... 7 8 9 ... 16 1 2 ... 5 6 7 ... 16 1 2     MIN=8, bus period 16
  edge                        ^           ^          ^
  result                   accept    violation     accept (period 16, reference kept at the violation)

Per side it also keeps: the accepted-cycle count (32 bits, saturating), the violation count (16 bits,
saturating, cleared also by CLEAR_COUNTERS; a violation in the cycle of the clear pulse is counted after the
clear), a *violation since the previous accepted cycle* bit that travels with the next accepted cycle (VIOL flag
of the record), and the timeout report: the accepted-cycle count at that side's first timeout since arming
(TIMEOUT_x_CYCLES). All are cleared in the arm cycle.

Strobe sampler
==============

``km_strobe_sampler``, one per side. The accept pulse enters a 15-stage shift line; the *strobe* is the accept
pulse delayed by the side's offset (EDGE_CFG, 0..15; offset 0 strobes in the edge cycle itself). In the strobe
cycle the sampler latches the filtered data pins, the current strobe time and the pulse's violation bit, and in
the next cycle presents one *bus cycle*: ``{valid, data, stamp, viol}``. Because the delay is a shift line, an
offset longer than the bus period still works and strobes keep edge order. The line is cleared in the arm cycle
and the sampler emits nothing while not armed.

The strobe time is a free-running 24-bit core-cycle count (``stamp``), shared by both sides, reset to 0.

::

  cycle        e   e+1  e+2  e+3  e+4             offset = 3
  accept      _/^\_____________________
  strobe      _______________/^\_______    data latched in cycle e+3
  valid       ____________________/^\__    bus cycle presented in cycle e+4

Skew aligner
============

``km_skew_aligner`` pairs the two cycle streams.

Start. A side *starts* at its first bus cycle after arming whose pins match the start pattern,
``(data & START_MASK) == (START_VALUE & START_MASK)``; that cycle is its cycle 0. Earlier cycles are dropped.
With START_MASK = 0 the first cycle starts the side. STATUS shows STARTED_A/B.

Push. Every started cycle is pushed into its side's FIFO (depth MAX_SKEW+1 rounded up to a power of two) and
counted. The skew is ``count_A - count_B``, kept as an 8-bit signed counter saturating at +/-127 and updated once
per cycle after that cycle's pushes (both sides pushing in one cycle leaves it unchanged). Each FIFO entry stores
the skew just after its own push.

Alignment. While ``|skew| <= MAX_SKEW`` the sides are aligned. A push that would make ``|skew|`` equal
MAX_SKEW+1 loses alignment: the entry is still pushed, ALIGN_LOST is set (sticky until the next arm, one
``lost_event`` pulse), and no pair and no mismatch is produced from then on. For a losing push in cycle *t*,
STATUS.ALIGN_LOST and the ``lost_event`` pulse are in cycle *t+1*, so the ALIGN_LOST event is set from *t+2*.

Pop. One entry leaves per cycle at most, decided from the FIFO state at the start of the cycle:

* aligned: when both FIFOs are non-empty, the two heads leave as a *pair* (cycle *n* of A with cycle *n* of B);
* lost: A's head leaves alone if A is non-empty, else B's head; each is a *single-side* entry.

The aligner output is registered: an entry pushed in cycle *t* can leave in cycle *t+1* and is presented in
cycle *t+2*. Because each side produces at most one cycle every 2 x FILTER_LEN core cycles and pops run one per
cycle, a FIFO never overflows: while aligned its occupancy is at most MAX_SKEW+1, and after the loss it only
drains.

Output per entry: ``{valid, pair, a_valid, b_valid, a_data, b_data, index, skew, delta, viol_a, viol_b,
lost_entry}``:

* ``index``: the side's own cycle number (number of that side's entries popped before it); equal for both
  sides of a pair;
* ``skew`` (4 bits, signed, saturating to -8..7): for a pair, the stored skew of the entry that was pushed later,
  which is A's stored skew when that is <= 0 and B's otherwise; for a single-side entry, its own stored skew;
* ``delta`` (16 bits, signed): for a pair, ``stamp_B - stamp_A`` taken modulo 2^24 as a signed 24-bit value and
  saturated to -32768..32767; 0 for a single-side entry;
* ``lost_entry``: the entry left after alignment was lost;
* data of an absent side are 0.

It also reports SKEW now/min/max since arming (8-bit signed; now, min and max start at 0 in the arm cycle).

::

  A cycles   0  1  2  3  4  5                     MAX_SKEW = 4, B stalled after its cycle 0
  B cycles   0
  skew       0  1  2  3  4  5 -> ALIGN_LOST at A's cycle 5
  pairs     (0,0)           then single-side entries A1..A5, B1.. as they come (A first)

Comparator
==========

``km_comparator``. For each pair the effective don't-care mask is ``DC_MASK`` OR every ``COND_DCMASKk`` whose
qualifier matches A's pins: ``(A & COND_QMASKk) == (COND_QVALUEk & COND_QMASKk)``, for k = 0..3. A set with
QMASK = 0 always matches (its DCMASK resets to 0, so it is harmless until programmed). The pair *mismatches*
when ``(A ^ B) & ~dont_care`` is non-zero; it is a *masked difference* when ``A ^ B`` is non-zero but the
pair does not mismatch. Single-side entries never mismatch.

Two pipeline stages: an entry presented by the aligner in cycle *t* leaves as a record in cycle *t+2* with its
mismatch flag. The comparator latches, once per run, the first mismatching pair: index, A, B and the differing
bits ``(A ^ B) & ~dont_care`` (registers read 0 until then). It counts pair records and mismatching pairs (32
bits, saturating, cleared in the arm cycle and by CLEAR_COUNTERS; a record that leaves in the cycle of the clear
pulse is not counted). Counts and the first-divergence registers follow a record in the cycle after it leaves,
like the DIVERGED event.

Record format
=============

128 bits, sent as four 32-bit beats, beat 0 first. Beat *k* is record bits ``32k+31 .. 32k``.

==== ======= ==================================================================================================
beat bits    content
==== ======= ==================================================================================================
0    31:0    side A data pins, zero-extended from WIDTH (0 for a B-only record)
1    31:0    side B data pins, zero-extended (0 for an A-only record)
2    31:0    cycle stamp: pair index *n*; for a single-side record, that side's own cycle number
3    31      A_VALID
3    30      B_VALID
3    29      MISMATCH: the pair differs under the effective mask
3    28      TRIGGER: the trigger record, the first post-trigger record
3    27      ALIGN_LOST: the record left the aligner after alignment was lost (single-side record)
3    26      VIOL_A: a short-period violation on A since A's previous accepted cycle
3    25      VIOL_B: likewise for B
3    24      MASKED_DIFF: the sides differ only in don't-care bits
3    23:20   skew at the pair (see `Skew aligner`_), signed
3    19:16   reserved, 0
3    15:0    strobe-time delta B minus A, core cycles, signed, saturating
==== ======= ==================================================================================================

Capture buffer
==============

``km_capture_ctrl`` with ``km_ram_1rw`` (one-port SRAM, no write mask, read data one cycle after the address;
for DEPTH = 256 the ``fakeram_256x128`` macro). A ring of DEPTH records. Every record the comparator produces
while the capture is open is a candidate.

* Before the trigger (ARMED) records are written in ring order, overwriting the oldest freely. The capture
  counts how many it holds, up to PRE_TRIG.
* In the trigger cycle the last ``min(PRE_TRIG, records written so far)`` records become the pre-trigger part
  (PRE_COUNT); the read pointer is set to the oldest of them. The record presented in the trigger cycle, or the
  first after it, is the trigger record: it is written with the TRIGGER flag and is the first post-trigger record.
* POST_LEN records are written from the trigger record on (POST_COUNT counts them); the capture then ends
  (END_REASON = POST_LEN). POST_LEN = 0 ends the capture in the trigger cycle with the pre-trigger part only.
  POST_LEN may exceed DEPTH - PRE_TRIG: the ring keeps wrapping while the readout drains it.
* A record that would overwrite an unread record is not written: the capture ends with END_REASON = OVERFLOW and
  the OVERFLOW event. A record counts as read once the readout has fetched it from the SRAM.
* A timeout of either side while triggered, or in the trigger cycle (whatever the cause), ends the capture
  (TIMEOUT); DISARM while triggered ends it (DISARM). A record presented in the cycle of such an end is not
  written.
* At the end: the capture reports it (``o_done``) in the cycle after the *ending cycle* (the cycle of the last
  write, of the overflowing record, of the timeout pulse or of the DISARM pulse); the monitor is IDLE and the
  CAPTURE_DONE (and OVERFLOW) events are set from the cycle after that, two cycles after the ending cycle. The
  front ends stay armed until then. The readout finishes what was written.

PRE_TRIG is at most DEPTH-1, so the trigger record always fits. Pre-trigger records are behind the read pointer
from the trigger on, so no write can reach them.

SRAM port: a capture write takes the port whenever a record is written; readout reads take the other cycles.

::

  ring (DEPTH=8, PRE_TRIG=3)     before trigger: w = write pointer, oldest overwritten freely
   [r5][r6][r7][r0][r1][r2][r3][r4]
                          ^ trigger record r4 written here (TRIGGER flag); read pointer = r1
   readout order: r1 r2 r3 | r4 r5 ...   a write into a slot not yet fetched -> OVERFLOW, capture ends

Stream readout
==============

``km_stream_out``. From the trigger on it fetches records oldest first and sends each as four beats; TLAST is
on beat 3 of the capture's last record. Because a capture can end early, beat 3 of the newest written record is
held back until it is known whether another record follows (another record written, or the capture ended):
TLAST always lands on the true last record. A capture with no records sends nothing. AXI4-Stream rules hold:
TVALID never waits for TREADY, and TDATA/TLAST are stable while TVALID is high and TREADY low. The readout holds at most
two records, the one it is sending and one fetched ahead, so with TREADY held low from the trigger on, at most
DEPTH + 2 records are written in all before the overflow stop. It sustains one beat per core cycle while TREADY is
high and records are waiting. The readout is *busy* from the trigger until
its TLAST beat is accepted (or until a capture with no records ends); ARM is refused while it is busy. Reset
drops the stream at once.

Monitor control
===============

``km_monitor_ctrl``. States IDLE, ARMED, TRIGGERED.

::

           CMD.ARM (IDLE, readout idle)           trigger                capture ends
   IDLE ----------------------------> ARMED ------------------> TRIGGERED ------------> IDLE
     ^                                  |                                               (readout may
     +------------- CMD.DISARM ---------+                                                still drain)

``run_start`` is the one-cycle pulse of a performed ARM, in the cycle that begins at the ARM write's commit edge
(see `Register access timing`_); in that cycle every unit clears its per-run state
(front-end counters and flags, aligner, first-divergence latch and counts, capture pointers, EVENTS, trigger
cause and index, ``o_trigger``). The state is ARMED from the next cycle.

ARM is refused (SLVERR, the whole CMD write has no effect, the monitor stays IDLE) while the readout is busy and
while the MIN_PERIOD register holds a value above the MAX_PERIOD register: each is legal alone, but together no
edge could ever be accepted.

Run end. The run ends in the first IDLE cycle after ARMED or TRIGGERED (two cycles after the capture's ending
cycle, or the cycle after a DISARM pulse before a trigger). From that cycle until the next arm cycle the results
are final:

* the front ends are off (no accept, violation or timeout pulse; cycle, violation and timeout figures hold);
* the aligner pushes and pops nothing; the entries still in its FIFOs are discarded, and STARTED_A/B, ALIGN_LOST
  and SKEW hold;
* the comparator takes no new entry and discards what is still in its two stages: no pair or mismatch is counted,
  the first-divergence latch holds, and no DIVERGED or ALIGN_LOST event is set.

A record that leaves the comparator in the last armed cycle is still counted, and its events are set in the first
IDLE cycle as usual; from the cycle after that no result register, counter or event of the datapath changes. The
readout still finishes the records that were written. Software commands still act in IDLE (CLEAR_COUNTERS clears
the counts, an EVENTS write clears events).

In IDLE the monitor control sets neither DIVERGED nor ALIGN_LOST: the aligner's ``lost_event`` pulse of a
losing push in the last armed cycle comes in the first IDLE cycle and sets no event (STATUS.ALIGN_LOST is set
from that cycle and holds).

::

  cycle                  L (last armed)       L+1 (first IDLE)              L+2 and later
  aligner                may push and pop     no push, no pop; the entry    nothing; FIFO entries
                                              popped in L is presented      discarded
  comparator             a record leaves      no record leaves; both        nothing
                                              stages discarded
  counts, DIV_*, EVENTS  -                    updated from L's record       hold
  STATUS.ALIGN_LOST      losing push          set                           holds
  ALIGN_LOST event       -                    the loss's pulse is dropped   not set

Trigger causes (TRIG_ENABLE bits; reset value 0x13):

=== ============ =========================================================================================
bit cause        fires in the cycle
=== ============ =========================================================================================
0   MISMATCH     a mismatching pair record leaves the comparator (it is the trigger record)
1   ALIGN_LOST   the first ALIGN_LOST record leaves the comparator (it is the trigger record)
2   TIMEOUT      a timeout pulse on either side (the capture then ends at once, pre-trigger part only)
3   VIOLATION    a violation pulse on either side
4   SOFTWARE     the SW_TRIGGER pulse of a performed CMD write (the cycle that begins at its commit edge)
5   EXTERNAL     the synchronized ``i_trig_in`` is 1 and was 0 in the previous cycle
=== ============ =========================================================================================

The trigger is taken in the first cycle, while ARMED and not disarmed in that cycle, in which any enabled cause
fires. TRIG_CAUSE latches all enabled causes that fired in that cycle; TRIG_INDEX latches the number of pair
records the comparator had produced since the arm and before that cycle (CLEAR_COUNTERS does not renumber them;
for a MISMATCH trigger, the diverging pair's index). TRIG_INDEX saturates at 2^32-1, where the pair index wraps.
``o_trigger`` and the TRIGGERED event are high from the next cycle.

Events (EVENTS, write 1 to clear; IRQ_ENABLE has the same layout; ``o_irq`` = OR of EVENTS & IRQ_ENABLE). Each is
set in the cycle after its source; a set wins over a clear in the same cycle. ARM clears them all. A write of 1
to an EVENTS bit acts like a CMD bit: the clear is a pulse in the cycle that begins at the write's commit edge, so
the bit reads 0 (and ``o_irq`` drops) from the cycle after that pulse.

=== ============== ===========================================================================================
bit event          set by
=== ============== ===========================================================================================
0   DIVERGED       any mismatching pair record
1   ALIGN_LOST     the aligner losing alignment
2   TIMEOUT_A      a timeout on A
3   TIMEOUT_B      a timeout on B
4   VIOL_A         a short-period violation on A
5   VIOL_B         a short-period violation on B
6   TRIGGERED      the trigger
7   CAPTURE_DONE   the end of a triggered capture
8   OVERFLOW       a capture ending by overflow
=== ============== ===========================================================================================

Latency
=======

==================================================== ===============================================
path                                                 core cycles
==================================================== ===============================================
pin (first sampling edge) to filtered level          1 + FILTER_LEN after that edge (2 + FILTER_LEN
                                                     counting the sampling edge)
qualified edge to strobe                             offset (strobe cycle = edge cycle + offset)
strobe to bus cycle at the aligner                   1
bus cycle to aligner output                          2 (push, pop)
aligner output to record and mismatch                2 (comparator)
record to DIVERGED event and ``o_trigger``           1
**later strobe of a pair to DIVERGED / o_trigger**   **6** (required: at most 8)
==================================================== ===============================================

The top-level tests measure the last line on every divergence, from the later strobe cycle predicted by the
reference model to the cycle ``o_trigger`` (for the first) and EVENTS.DIVERGED are seen high.

Register writes, commands and reads have the fixed latencies of `Register access timing`_.

Registers
=========

32-bit registers on AXI4-Lite; byte offsets below; the two low address bits are ignored. Access: RO read-only,
WO write-only (reads 0), RW, W1C write 1 to clear, CFG read/write and refused while armed.

====== ================= ====== ============ ===========================================================
offset name              access reset        fields
====== ================= ====== ============ ===========================================================
0x00   ID                RO     0x4B4D0100   "KM", version 1.0
0x04   PARAMS            RO     parameters   7:0 WIDTH, 11:8 FILTER_LEN, 15:12 MAX_SKEW, 20:16 log2(DEPTH)
0x08   CMD               WO     -            0 ARM, 1 DISARM, 2 SW_TRIGGER, 3 CLEAR_COUNTERS
0x0C   STATUS            RO     0            1:0 state (0 IDLE, 1 ARMED, 2 TRIGGERED), 2 STARTED_A,
                                             3 STARTED_B, 4 ALIGN_LOST, 5 TRIGGERED (``o_trigger``),
                                             6 CAPTURING, 7 READOUT_BUSY, 8 LOCKED_A, 9 LOCKED_B
0x10   EVENTS            W1C    0            see `Monitor control`_
0x14   IRQ_ENABLE        RW     0            same layout as EVENTS
0x20   EDGE_CFG          CFG    0            0 FALLING_A, 1 FALLING_B, 11:8 OFFSET_A, 15:12 OFFSET_B
0x24   MIN_PERIOD        CFG    MIN_PERIOD   12:0; legal 2..MAX_PERIOD
0x28   MAX_PERIOD        CFG    MAX_PERIOD   12:0; legal 2..MAX_PERIOD
0x2C   DC_MASK           CFG    0            static don't-care mask, WIDTH bits
0x30   COND_QMASK0       CFG    0            conditional set k at 0x30 + 12k: QMASK, QVALUE (+4),
0x34   COND_QVALUE0      CFG    0            DCMASK (+8); k = 0..3, up to 0x5C
0x38   COND_DCMASK0      CFG    0
0x60   START_MASK        CFG    0            WIDTH bits
0x64   START_VALUE       CFG    0            WIDTH bits
0x68   TRIG_ENABLE       CFG    0x13         5:0 trigger cause enables
0x6C   PRE_TRIG          CFG    DEPTH/2      15:0; legal 0..DEPTH-1
0x70   POST_LEN          CFG    DEPTH/2      15:0
0x80   DIV_INDEX         RO     0            first divergence: pair index
0x84   DIV_A             RO     0            first divergence: A pins
0x88   DIV_B             RO     0            first divergence: B pins
0x8C   DIV_DIFF          RO     0            first divergence: differing bits under the mask
0x90   PAIR_COUNT        RO     0            pair records since arm (saturating)
0x94   MISMATCH_COUNT    RO     0            mismatching pairs since arm (saturating)
0x98   CYCLES_A          RO     0            accepted cycles on A since arm
0x9C   CYCLES_B          RO     0            accepted cycles on B since arm
0xA0   VIOL_COUNT_A      RO     0            15:0 short-period violations on A
0xA4   VIOL_COUNT_B      RO     0            15:0 short-period violations on B
0xA8   SKEW              RO     0            7:0 now, 15:8 min, 23:16 max, signed
0xAC   TIMEOUT_A_CYCLES  RO     0            CYCLES_A at A's first timeout since arm
0xB0   TIMEOUT_B_CYCLES  RO     0            CYCLES_B at B's first timeout since arm
0xB4   TRIG_CAUSE        RO     0            5:0 causes that fired in the trigger cycle
0xB8   TRIG_INDEX        RO     0            pair records since arm before the trigger cycle
                                             (CLEAR_COUNTERS does not renumber them)
0xBC   PRE_COUNT         RO     0            15:0 pre-trigger records kept
0xC0   POST_COUNT        RO     0            15:0 post-trigger records written
0xC4   END_REASON        RO     0            2:0: 0 none (also after a DISARM before the trigger),
                                             1 POST_LEN, 2 OVERFLOW, 3 TIMEOUT, 4 DISARM
====== ================= ====== ============ ===========================================================

Bits outside a register's fields read 0 and are ignored on write. WSTRB is honoured byte by byte; range checks
use the value after byte merging. CMD bits act only in written bytes. The status and result fields without a
stated cycle below may show the value of the cycle before; all are final from the first IDLE cycle (Run end),
LOCKED_A/B (0) from the cycle after it.

AXI4-Lite behaviour. The register file sits on the project's one AXI4-Lite slave port, ``km_axil_slave``, whose
channel rules and fixed latencies are those of *kestrel: shared AXI4-Lite slave port (km_axil_slave)*, sections
Channels and Timing. AW and W are accepted in either order or together; one write and one read are in flight at
most; BVALID and RVALID are held until accepted. The port registers every request before any decode, so each
access takes one cycle more than the handshake that completes it.

Register access timing
----------------------

Edges are numbered as in the port's specification: edge *n* starts cycle *n*, and a handshake at edge *n* is one
whose VALID and READY are both high in cycle *n-1*.

* Write. Let the later of a write's AW and W handshakes be at edge *n* (both at edge *n* when they come
  together). In cycle *n* the port presents the held address, data and strobes, and the register file decides the
  write there: decode, byte merge, range checks, and the armed and readout checks on the state of cycle *n*. A
  write that passes *commits* at edge *n+1*, its *commit edge*: register fields change at that edge, and BVALID
  rises at it with OKAY. A refused write changes nothing; BVALID rises at edge *n+1* with SLVERR.
* Commands. Each CMD bit of a committed write is a one-cycle pulse in cycle *n+1*, the cycle that begins at the
  commit edge. For ARM that cycle is the arm cycle, and the state is ARMED from cycle *n+2*. A 1 written to an
  EVENTS bit is likewise a clear pulse in cycle *n+1*; the bit reads 0 (and ``o_irq`` drops) from cycle *n+2*.
* Read. A read whose AR handshake is at edge *n* returns the register's value in cycle *n* (the cycle between
  edges *n* and *n+1*); RVALID rises at edge *n+1*. The offset is decoded from the port's held address, not from
  the AXI pins.

==================================================== =====================================================
from                                                 to
==================================================== =====================================================
later of AW and W handshakes, edge *n*               write decided in cycle *n*; CFG, IRQ_ENABLE field
                                                     changes and BVALID rises at edge *n+1* (1 cycle)
later of AW and W handshakes, edge *n*               CMD pulse (``run_start`` for ARM, DISARM, SW_TRIGGER,
                                                     CLEAR_COUNTERS) and EVENTS clear pulse in cycle *n+1*
later of AW and W handshakes, edge *n*               state ARMED, the cleared EVENTS bit and the counts
                                                     CLEAR_COUNTERS clears (as its units state): cycle *n+2*
AR handshake, edge *n*                               RVALID at edge *n+1*, with the value of cycle *n*
==================================================== =====================================================

So a read whose AR handshake is at the write's commit edge or later sees a written field, and one at edge
*n+2* or later sees the effect of a command or an EVENTS clear (STATUS.state ARMED after ARM, the cleared
EVENTS bit). The next write is presented in cycle *n+3* at the earliest (its AW and W wait until this write's
BVALID is taken), so its armed check always sees the state that an ARM before it produced.

Bad input
=========

========================================= ===============================================================
input                                     behaviour
========================================= ===============================================================
access to an unmapped offset              SLVERR; read data 0; no effect
write to an RO register                   SLVERR; no effect
CFG write while armed                     SLVERR; no effect (CMD, EVENTS and IRQ_ENABLE stay writable)
MIN/MAX_PERIOD outside 2..MAX_PERIOD,     SLVERR; no effect
PRE_TRIG above DEPTH-1
CMD with both ARM and DISARM              SLVERR; no effect
ARM while armed or the readout is busy    SLVERR; no effect (the whole CMD write is refused)
ARM with MIN_PERIOD above MAX_PERIOD      SLVERR; no effect (the whole CMD write is refused; stays IDLE)
DISARM or SW_TRIGGER with nothing to act  OKAY; no effect
TREADY held low                           capture stops before overwriting an unread record; OVERFLOW;
                                          TLAST on the last written record
bus clock stops                           timeout after MAX cycles without an edge; a trigger cause; ends a
                                          triggered capture
bus-clock edge too early                  violation: sticky event, counter, VIOL flag; no cycle
bus-clock edge too late                   seen as a timeout first; the late edge only sets the reference
glitch shorter than FILTER_LEN samples    removed by the filter
skew beyond MAX_SKEW                      ALIGN_LOST; never reported as a mismatch
reset during operation                    everything returns to reset state; the stream drops at once
bus cycles after the run ends             not taken; aligner entries left at the run end are discarded;
                                          results and events hold until the next ARM
========================================= ===============================================================

Verification
============

Test-plan cover points (SVA ``cover`` at the end of the unit; ``make coverage`` fails if one is never hit):

======================== ========================================================================================
unit                     cover points
======================== ========================================================================================
glitch filter            a pulse of FILTER_LEN-1 samples removed; a pulse of FILTER_LEN samples taken
skew aligner             skew of exactly MAX_SKEW with A leading and with B leading while aligned; loss with A
                         leading and with B leading; both FIFOs holding entries after the loss
capture ring             a trigger in the first armed cycle; a post-trigger write that wraps the ring; each end
                         reason (POST_LEN, OVERFLOW, TIMEOUT, DISARM)
stream readout           a beat stalled by TREADY; the TLAST beat accepted
======================== ========================================================================================


Unit benches for the filter, qualifier, sampler, aligner, comparator, capture and readout, registers and
monitor control, and one top-level bench, all in SystemVerilog under Verilator with assertions on. The top-level
bench drives an original-board model (bus clock with ringing, glitches and floating bits) and a replica model
(leads or lags, diverges at a chosen cycle), an AXI4-Lite master and an AXI4-Stream sink with random TREADY; a
reference model written from this document predicts every record, result register and event. The README
lists what runs in which make target and the known issues.
