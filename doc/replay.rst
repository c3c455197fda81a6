=================================================
kestrel_replay: vector replay sequencer
=================================================

.. contents::
   :local:
   :depth: 2

Overview
========

kestrel_replay drives an original chip, in a socket or on its board, from recorded cycles and compares its
responses pin by pin: a small pattern generator with response capture, in the style of a bench IC tester. Each
*vector* says, per pin, what to drive (DRIVE), whether to drive at all (OE), what the chip should answer (EXPECT)
and whether that answer matters (CARE). A table of up to SEQ_LEN instructions plays vector ranges, repeats them,
waits for a number of periods or for an external trigger. Every vector takes exactly PERIOD core cycles; inside
the period a timing set places the drive change, a pulse window (so a chip clock or a strobe is an ordinary pin)
and a strobe window in which the chip's pins are sampled. Failing vectors, or every vector, become records on an
AXI4-Stream master. The block is a companion of the compare monitor and is usable alone; it reuses the monitor's
synchronizer, glitch filter, SRAM wrapper and AXI4-Lite slave port by file list.

::

                      +---------------+  rd/addr   +-------------+  cur slot  +---------------+ o_dut_drive
  AXI4-Stream load -->| replay_vecmem |<-----------| replay_seq  |----------->| replay_timing |-----------> pins
  (4 beats/vector)    | loader, read- |----------->| walker,     |<-----------| phase, pin    | o_dut_oe
                      | back, SRAM    |  rd data   | 2-slot      | period_end | formats,      |----------->
                      | km_ram_1rw    |            | prefetch,   |  start,    | strobe flags, |
                      +---------------+            | run FSM     |  end,abort | context       |
                        ^        |                 +-------------+            +---------------+
                        |        | VEC_*             ^    ^   | o_running       | strobe, ctx
                        |        v                   |    |   v                 v
  AXI4-Lite <-------->+-------------+ run, stop,     |    | i_trig_in   +----------------+ <-- i_dut_pins
  (km_axil_slave)     | replay_regs |----------------+    | sync+filter | replay_compare |     (km_sync_2ff)
  o_irq <-------------|             |<-- results, events-+-------------| window, fail,  |
                      +-------------+                                  | counters, first|--> o_fail
                        ^                                              +----------------+
                        | drop count, DROPPED           +----------------+ |  result
                        +-------------------------------| replay_records |<+
                                                        | FIFO, stream   |--> AXI4-Stream records
                                                        +----------------+

One clock, ``i_clk``, 400 MHz (2.5 ns); one *sample* is one core cycle. ``i_rst_n`` is synchronous and active
low; every control register returns to its reset value when it is low, whatever the block was doing, so reset
in operation releases every pin (``o_dut_oe`` = 0, ``o_dut_drive`` = 0) at the edge that samples it low.

Conventions
-----------

* "In cycle *t*" is the value a register holds between rising edges *t* and *t+1*, and a combinational signal's
  value in that interval. "At edge *t+1*" a register loads the value computed in cycle *t*. A *pulse* is high for
  one cycle.
* The *internal phase* is the timing generator's phase counter ``phase`` (0..PERIOD-1) in a cycle. The pins show
  the values computed from internal phase *φ* one cycle later: the *pin cycle* of phase *φ* is the cycle after
  the internal cycle of phase *φ*.
* A *sample at pin phase φ* is the value of ``i_dut_pins`` at the rising edge that ends the pin cycle of phase
  *φ* (the edge at which the first synchronizer flop takes it). A chip answer caused by a drive change at pin
  phase *d* is seen by samples at pin phase *d* or later, provided it arrives before the sampling edge.
* *Running* means run state START, PLAY or DRAIN, or the RUN pulse cycle (`Sequencer`_); STATUS.RUNNING and
  ``o_running`` show the run state alone.

Parameters
==========

============ ======= =====================================================================================
parameter    default meaning, legal range
============ ======= =====================================================================================
WIDTH        32      pins, 8..32
DEPTH        256     vectors in the memory, a power of two, 4..256 (256 maps to the SRAM macro)
SEQ_LEN      16      sequence instructions, 2..16
AXIL_ADDR_W  9       AXI4-Lite byte address width, at least 9 (the map is 512 bytes)
============ ======= =====================================================================================

Fixed widths (``replay_pkg``): vector address fields 8 bits, load pointer 9 bits, instruction index 4 bits,
COUNT and the repeat number 16 bits, SEQ_REPEAT and the pass number 16 bits, PERIOD and every time offset 16
bits, STROBE_WIDTH 4 bits, period stamp 32 bits, counters 32 bits.

Top-level ports
===============

================================= ===== ======= =============================================================
port                              dir   width   meaning
================================= ===== ======= =============================================================
``i_clk``, ``i_rst_n``            in    1       core clock; synchronous active-low reset (already synchronized)
``o_dut_drive``                   out   WIDTH   drive value per pin, from a flop
``o_dut_oe``                      out   WIDTH   output enable per pin (1 drive, 0 released), from a flop
``i_dut_pins``                    in    WIDTH   the chip's pins as seen at the socket, asynchronous
``i_trig_in``                     in    1       external trigger, asynchronous
``i_load_tvalid``                 in    1       AXI4-Stream slave, vector load
``o_load_tready``                 out   1
``i_load_tdata``                  in    32
``i_load_tlast``                  in    1
``o_rec_tvalid``                  out   1       AXI4-Stream master, response records, from flops
``i_rec_tready``                  in    1
``o_rec_tdata``                   out   32
``o_rec_tlast``                   out   1
``i_axil_*``, ``o_axil_*``        -     -       AXI4-Lite slave, 32-bit data, AXIL_ADDR_W address; AxPROT ignored
``o_irq``                         out   1       level, OR of EVENTS & IRQ_ENABLE
``o_running``                     out   1       run state is not IDLE
``o_fail``                        out   1       a fail was seen in this run (FIRST_FAIL_INFO.VALID); cleared by RUN
================================= ===== ======= =============================================================

The AXI4-Lite port names are those of the monitor: ``i_axil_aw{valid,addr,prot}``, ``o_axil_awready``,
``i_axil_w{valid,data,strb}``, ``o_axil_wready``, ``o_axil_b{valid,resp}``, ``i_axil_bready``,
``i_axil_ar{valid,addr,prot}``, ``o_axil_arready``, ``o_axil_r{valid,data,resp}``, ``i_axil_rready``.
The tri-state pads are outside the block: a pin is driven with ``o_dut_drive`` while ``o_dut_oe`` is 1, and
``i_dut_pins`` is the pad's input, whoever drives it.

Vector memory
=============

``replay_vecmem``: the SRAM wrapper ``km_ram_1rw`` (DEPTH x 128 bits, one port, read data the cycle after the
read), the stream loader, the indirect read-back and the port arbitration.

Vector word
-----------

One vector per memory word, 128 bits for every WIDTH; each field is WIDTH bits, stored zero-extended in its
32-bit quarter (bits above WIDTH are written as 0 and read back as 0):

===== ========= ========= ===========================================================================
beat  word bits field     meaning, per pin *i*
===== ========= ========= ===========================================================================
0     31:0      DRIVE     the level driven on pin *i* (shaped by the pin's format, `Timing generator`_)
1     63:32     OE        1: the block drives pin *i* in this vector; 0: pin *i* is released
2     95:64     EXPECT    the level the chip should show on pin *i* in the strobe window
3     127:96    CARE      1: pin *i* is compared; 0: don't care
===== ========= ========= ===========================================================================

Load stream
-----------

Vectors arrive on the AXI4-Stream slave as four beats each, in the order DRIVE, OE, EXPECT, CARE (beat 0
first); a packet (up to TLAST) holds any number of vectors. The loader stores them at the *load pointer*
upward; the pointer is the LOAD_ADDR register (9 bits, 0..DEPTH; DEPTH means the memory is full). A handshake is
a cycle *t* with TVALID and TREADY high; the loader acts at edge *t+1*:

============================================== =====================================================================
loader state and beat in cycle *t*             effect at edge *t+1*
============================================== =====================================================================
draining, any beat                             beat discarded; with TLAST, draining ends
beat position 0 and pointer = DEPTH            beat discarded; LOAD_OVERFLOW pulse in cycle *t*; without TLAST the
                                               loader drains the rest of the packet
TLAST at beat position 0, 1 or 2               the partial vector (this beat included) is dropped; LOAD_ERROR pulse
                                               in cycle *t*; position 0; pointer unchanged
beat position 3 (TLAST or not)                 the vector is complete: a write is pending; pointer + 1; position 0
otherwise                                      the beat is held; position + 1
============================================== =====================================================================

A pending write goes to the memory in cycle *t+1* at the old pointer value, or in cycle *t+2* when a read-back
read takes the port in cycle *t+1*. TREADY:

``o_load_tready`` = not running, no write pending, and no LOAD_ADDR write committing at the end of this cycle.

So a vector takes at least five cycles (four beats and the write cycle); while running TREADY is low, and a
partial vector or a drain in progress simply resumes after the run. STATUS.LOAD_BUSY is 1 while the beat
position is not 0, a drain is in progress or a write is pending. A LOAD_ADDR write sets the pointer at its commit
edge, and also returns the beat position to 0 and ends a drain (a partial vector is dropped without an event).
The memory is never written at an address of DEPTH or above.

Read-back
---------

While not running, a write of READ_ADDR (0..DEPTH-1) reads that vector: the read takes the port in the cycle
after the write's commit edge *n+1* (cycle *n+1*, ahead of a pending load write), and the four fields are in
VEC_DRIVE, VEC_OE, VEC_EXPECT and VEC_CARE from edge *n+3*. A read of a VEC register whose AR handshake is at edge
*n+3* or later returns the new word; an earlier one returns the previous word. (A master that issues the read
after the write's B handshake always sees the new word.) The VEC registers change only by a read-back; reset
value 0.

Port arbitration
----------------

One access per cycle, priority: the sequencer's read (running only), the read-back read, the pending load write.
The rules above make the first two exclusive, and every load write is done by the RUN pulse cycle, so the
sequencer never waits.

Vector memory ports
-------------------

====================== ===== ========= ======================================================================
port                   dir   width     meaning
====================== ===== ========= ======================================================================
``i_load_tvalid``      in    1         load stream
``o_load_tready``      out   1
``i_load_tdata``       in    32
``i_load_tlast``       in    1
``i_busy``             in    1         running (run state not IDLE, or the RUN pulse)
``i_load_addr_set``    in    1         a LOAD_ADDR write commits at the end of this cycle
``i_load_addr_value``  in    9         its value (below DEPTH)
``o_load_ptr``         out   9         the load pointer (LOAD_ADDR)
``o_load_busy``        out   1         STATUS.LOAD_BUSY
``o_load_error``       out   1         pulse, LOAD_ERROR
``o_load_overflow``    out   1         pulse, LOAD_OVERFLOW
``i_rb_req``           in    1         pulse, read-back read in this cycle
``i_rb_addr``          in    8         READ_ADDR
``o_rb_drive``         out   WIDTH     VEC_DRIVE
``o_rb_oe``            out   WIDTH     VEC_OE
``o_rb_expect``        out   WIDTH     VEC_EXPECT
``o_rb_care``          out   WIDTH     VEC_CARE
``i_seq_rd``           in    1         sequencer read in this cycle
``i_seq_addr``         in    8         its address (below DEPTH)
``o_rd_drive``         out   WIDTH     the memory's read data: the word of the last read, valid from the
``o_rd_oe``            out   WIDTH     cycle after it, held until the next read
``o_rd_expect``        out   WIDTH
``o_rd_care``          out   WIDTH
====================== ===== ========= ======================================================================

Sequencer
=========

``replay_seq``: the instruction table's walker, the two-slot prefetch, the current slot, the run state and the
trigger input.

Instructions
------------

The table is SEQ_LEN instructions in flops, written over AXI4-Lite while not running (two words each,
`Registers`_). Reset value: every instruction HALT.

========= ==== =================================================================================================
op        code meaning
========= ==== =================================================================================================
HALT      0    end of the table
RUN       1    play vectors FIRST..LAST in address order, COUNT+1 times over (repeat 0..COUNT)
WAIT      2    COUNT periods (COUNT 1..65535), holding the last vector
WAIT_TRIG 3    whole periods until a rising trigger has been seen, holding the last vector (at least one period)
========= ==== =================================================================================================

The *table* is instructions 0..H-1, where H is the index of the first HALT, or SEQ_LEN if there is none;
instructions from H on are neither checked nor played. A *pass* plays the table once, in order. SEQ_REPEAT (16
bits) is the number of passes; 0 plays passes until STOP (the pass number wraps at 16 bits).

Slots
-----

A run is a sequence of *slots*, one per period (a WAIT_TRIG slot lasts one or more periods). For pass *q* = 0,
1, ... and instruction *k* = 0..H-1:

* RUN: for repeat *r* = 0..COUNT, for address *a* = FIRST..LAST: a VEC slot (*a*, *k*, *r*, *q*);
* WAIT: for *r* = 0..COUNT-1: a WAIT slot (*k*, *r*, *q*);
* WAIT_TRIG: one TRIG slot (*k*, 0, *q*).

The last slot of the run is the last slot of pass SEQ_REPEAT-1 (none with SEQ_REPEAT 0). A VEC slot plays its
vector; a WAIT or TRIG slot keeps the vector data of the slot before it (DRIVE, OE, EXPECT, CARE), or all zero
when no VEC slot has been played yet in this run, so the pins keep their values and pulse formats keep
pulsing; it is never compared.

Run states and the current slot
-------------------------------

States IDLE, START, PLAY, DRAIN (codes 0..3). Let *E* be the RUN pulse cycle (a CMD.RUN write committing at
edge *E*).

* Cycle *E*: IDLE with the RUN pulse; the walker starts at slot 0 and the period stamp is cleared.
* Cycles *E+1*, *E+2*, *E+3*: START (fixed, START_CYCLES = 3): slots 0 and 1 are emitted in *E+1* and *E+2*.
  In *E+3* the sequencer asserts ``o_start`` and loads slot 0 as the current slot.
* From *E+4*: PLAY. Period 0's internal phase 0 is cycle *E+4*; the current slot is slot 0 in that cycle.
* In every cycle *b* of PLAY with ``i_period_end`` (the timing generator's last internal phase of a period), the
  sequencer decides, for the current slot *S*:

  1. *S* is a TRIG slot and no trigger rise counts for it by cycle *b* (below): *S* stays current for another
     period;
  2. else, *S* is the last slot: ``o_end`` in cycle *b*, DRAIN from *b+1*;
  3. else, the next slot becomes current at edge *b+1*.

  The period stamp (``o_cur_stamp``) increments at edge *b+1* in cases 1 and 3; it is the period number since
  RUN (0 for period 0), every period counted, WAIT and TRIG periods included.
* DRAIN lasts DRAIN_CYCLES = 4 cycles, *b+1..b+4*; the DONE pulse is in cycle *b+4* and the state is IDLE from
  *b+5*, with END_REASON = DONE.
* *Abort*: in a cycle in which the state is not IDLE and ``i_stop`` is high, or the state is PLAY or DRAIN and
  ``i_fail`` is high with STOP_ON_FAIL set, ``o_abort`` and the DONE pulse are high; the state is IDLE at the
  next edge, with END_REASON STOP (``i_stop``) or FAIL. STOP wins over FAIL, and an abort wins over every other
  decision in its cycle (no ``o_start``, ``o_end`` or slot load with it). The walker and the prefetch are
  emptied.

Trigger
-------

``i_trig_in`` passes through ``km_sync_2ff`` and ``km_glitch_filter`` (TRIG_FILTER_LEN = 3 samples), so a level
first taken by the first synchronizer flop at edge *k* and held through edges *k..k+2* appears on the filter
output from cycle *k+4*; a pulse of up to 2 samples never passes. A *rise* is a cycle in which the filter output
is 1 and was 0 in the cycle before (that register resets to 0).

A rise in cycle *t* counts for the slot that is current in cycle *t*, if that is a TRIG slot and the state is
PLAY; rises at any other time are ignored. A slot loaded at edge *b+1* is current from cycle *b+1* up to and
including the ``i_period_end`` cycle that ends it, so a rise in that period-end cycle counts, and a rise in cycle
*b* belongs to the slot before it.

Prefetch
--------

The walker holds the position of the next slot to fetch and its own successor logic; it emits at most one slot per
cycle into a two-entry queue, in cycle *t* exactly when the state is START or PLAY, there is no abort in cycle
*t*, it has a slot left and the queue holds fewer than two slots in cycle *t* (a slot popped in cycle *t* still
counts). Emitting a VEC slot reads
its vector (``o_mem_rd`` in cycle *t*); the data, on ``i_mem_*`` in cycle *t+1*, is stored into the slot at edge
*t+2*. The head of the queue becomes the current slot (case 3) and leaves the queue at the same edge. Because
PERIOD >= 4, the head is always complete at a period end: the period never stretches, at instruction boundaries,
repeats, pass boundaries or waits. The order of current slots is always the slot order above (each is the successor
of the one before).

Sequencer ports
---------------

====================== ===== ========= ======================================================================
port                   dir   width     meaning
====================== ===== ========= ======================================================================
``i_run``              in    1         RUN pulse (only while IDLE; the register file checks)
``i_stop``             in    1         STOP pulse
``i_fail``             in    1         a failing compare result in this cycle
``i_stop_on_fail``     in    1         MODE.STOP_ON_FAIL
``i_table``            in    SEQ_LEN   instructions, ``instr_t`` each (op, first, last, count: 34 bits)
``i_seq_repeat``       in    16        SEQ_REPEAT
``i_trig_in``          in    1         asynchronous trigger
``i_period_end``       in    1         timing generator: last internal phase of a period
``o_mem_rd``           out   1         vector read in this cycle
``o_mem_addr``         out   8         its address
``i_mem_drive``        in    WIDTH     the memory's read data (the cycle after the read, held)
``i_mem_oe``           in    WIDTH
``i_mem_expect``       in    WIDTH
``i_mem_care``         in    WIDTH
``o_state``            out   2         run state, ``run_state_e``
``o_start``            out   1         pulse: period 0 begins at the next edge
``o_end``              out   1         pulse: the period ending now is the last one
``o_abort``            out   1         pulse: release the pins at the next edge, flush the compare
``o_done``             out   1         pulse: the run ends (DONE event)
``o_end_reason``       out   2         END_REASON: set with the return to IDLE; NONE at reset and after RUN
``o_waiting``          out   1         PLAY and the current slot is WAIT or TRIG
``o_cur_vec``          out   1         the current slot is a VEC slot
``o_cur_drive``        out   WIDTH     the current slot's vector data
``o_cur_oe``           out   WIDTH
``o_cur_expect``       out   WIDTH
``o_cur_care``         out   WIDTH
``o_cur_addr``         out   8         vector address (0 for WAIT and TRIG)
``o_cur_instr``        out   4         instruction index
``o_cur_rep``          out   16        repeat number
``o_cur_pass``         out   16        pass number
``o_cur_stamp``        out   32        period number
====================== ===== ========= ======================================================================

Every ``o_cur_*`` is a register, loaded at the edge after ``o_start`` or a case-3 decision. ``o_start``,
``o_end``, ``o_abort``, ``o_done`` are combinational in their cycle.

Timing generator
================

``replay_timing``: the period counter, the pin formats, the strobe flags and the compare context. The timing set
(PERIOD, DRIVE_AT, PULSE_ON, PULSE_OFF, STROBE_AT, STROBE_WIDTH, PULSE_MASK, R1_MASK) is configuration, fixed
for a run.

Period counter
--------------

``active`` and ``phase`` registers, reset 0. ``period_end`` (cycle *t*) = ``active`` and ``phase`` = PERIOD-1
(a flop loaded with that value for the next cycle, so it starts the sequencer's decision at a register; the
timing set does not change while active).
At edge *t+1*: with ``i_abort``: ``active`` = 0, ``phase`` = 0; else with ``i_start``: ``active`` = 1,
``phase`` = 0; else with ``i_end``: ``active`` = 0, ``phase`` = 0; else while ``active``: ``phase`` + 1, or 0
after ``period_end``. So while active every period is exactly PERIOD cycles.

Pin formats
-----------

Per pin *i*: PULSE_MASK[i] = 0 is NRZ; PULSE_MASK[i] = 1 is RZ with R1_MASK[i] = 0, R1 with R1_MASK[i] = 1.
``in_pulse`` = PULSE_ON <= ``phase`` < PULSE_OFF. With V the current slot's vector data in cycle *t*, the output
flops load at edge *t+1*:

================================ ==============================================================================
condition in cycle *t*           ``o_dut_drive[i]``, ``o_dut_oe[i]`` at edge *t+1*
================================ ==============================================================================
``i_abort``, or not ``active``   0, 0 (released)
NRZ pin                          V.DRIVE[i] if ``phase`` = DRIVE_AT, else unchanged
RZ pin                           V.DRIVE[i] if ``in_pulse``, else 0
R1 pin                           V.DRIVE[i] if ``in_pulse``, else 1
OE, every pin                    V.OE[i] if ``phase`` = DRIVE_AT, else unchanged
================================ ==============================================================================

All pins change at the same edge; every output is a flop. Before DRIVE_AT in period 0, NRZ pins and OE show the
released state (0, 0). In the last period's pin cycles the pins keep their values; they are released in the
cycle after its last pin cycle (internal: ``i_end`` in cycle *b*, pins show phase PERIOD-1 in *b+1*, released
from *b+2*). With ``i_abort`` in cycle *t* they are released from *t+1*.

One period, PERIOD 8, DRIVE_AT 1, PULSE_ON 3, PULSE_OFF 6, STROBE_AT 5, STROBE_WIDTH 2. The current vector
drives 1 on the NRZ and RZ pins and 0 on the R1 pin; the previous vector drove 0 and had OE 0. Columns are pin
cycles (each shows the internal phase of the cycle before):

::

  pin phase          7 | 0    1    2    3    4    5    6    7  | 0    1
  NRZ pin            0 | 0  / 1    1    1    1    1    1    1  | 1    next vector's value
  o_dut_oe           0 | 0  / 1    1    1    1    1    1    1  | 1    next vector's OE
  RZ pin, DRIVE 1    0 | 0    0    0  / 1    1    1  \ 0    0  | 0    0
  R1 pin, DRIVE 0    1 | 1    1    1  \ 0    0    0  / 1    1  | 1    1
  strobe flags         |                          F    L       |      F first, L last
  sample taken         |                          s5   s6      |      at the edge ending the pin cycle
  sync output, flags   |                                    s5 | s6   delayed flags line up here
  compare result       |                                       | *    registered at the edge ending it

The drive change is at pin phase DRIVE_AT, the pulse window covers pin phases PULSE_ON..PULSE_OFF-1, the samples
are taken at the edges that end pin phases STROBE_AT..STROBE_AT+STROBE_WIDTH-1, and the two synchronizer
cycles after them are absorbed by delaying the strobe flags (the compare of period *p* may finish in period
*p+1*, while period *p+1*'s pins already run).

Strobe flags and context
------------------------

Flags registered at edge *t+1* from cycle *t*, so they line up with the pin cycle of ``phase``: ``o_strobe`` =
``active`` and the current slot is VEC and STROBE_AT <= ``phase`` <= STROBE_AT + STROBE_WIDTH - 1;
``o_strobe_first`` likewise with ``phase`` = STROBE_AT; ``o_strobe_last`` with ``phase`` = STROBE_AT +
STROBE_WIDTH - 1; all three 0 at the edge after an ``i_abort`` cycle. In a cycle with ``active``, a VEC slot and ``phase`` =
STROBE_AT + STROBE_WIDTH - 1 (the unregistered last flag, no ``i_abort``) the context registers load the current
slot's EXPECT, CARE, address, instruction, repeat, pass and stamp (``o_ctx_*``); they hold until the next period's
last strobe phase.

Timing generator ports
----------------------

====================== ===== ========= ======================================================================
port                   dir   width     meaning
====================== ===== ========= ======================================================================
``i_period``           in    16        PERIOD (4..65535)
``i_drive_at``         in    16        DRIVE_AT (< PERIOD)
``i_pulse_on``         in    16        PULSE_ON
``i_pulse_off``        in    16        PULSE_OFF (PULSE_ON < PULSE_OFF <= PERIOD)
``i_strobe_at``        in    16        STROBE_AT
``i_strobe_width``     in    4         STROBE_WIDTH (1..8; STROBE_AT + STROBE_WIDTH <= PERIOD)
``i_pulse_mask``       in    WIDTH     PULSE_MASK
``i_r1_mask``          in    WIDTH     R1_MASK
``i_start``            in    1         from the sequencer
``i_end``              in    1         from the sequencer (only in a ``period_end`` cycle)
``i_abort``            in    1         from the sequencer
``i_cur_vec``          in    1         current slot (the sequencer's ``o_cur_*``)
``i_cur_drive``        in    WIDTH
``i_cur_oe``           in    WIDTH
``i_cur_expect``       in    WIDTH
``i_cur_care``         in    WIDTH
``i_cur_addr``         in    8
``i_cur_instr``        in    4
``i_cur_rep``          in    16
``i_cur_pass``         in    16
``i_cur_stamp``        in    32
``o_period_end``       out   1         ``period_end``, above (from a flop loaded with its next value)
``o_active``           out   1         ``active``
``o_phase``            out   16        ``phase``
``o_dut_drive``        out   WIDTH     pin flops
``o_dut_oe``           out   WIDTH     pin flops
``o_strobe``           out   1         strobe flags, registered
``o_strobe_first``     out   1
``o_strobe_last``      out   1
``o_ctx_expect``       out   WIDTH     context registers
``o_ctx_care``         out   WIDTH
``o_ctx_addr``         out   8
``o_ctx_instr``        out   4
``o_ctx_rep``          out   16
``o_ctx_pass``         out   16
``o_ctx_stamp``        out   32
====================== ===== ========= ======================================================================

Response compare
================

``replay_compare``. ``i_dut_pins`` passes through ``km_sync_2ff`` (WIDTH bits): the synchronizer output in cycle
*t* is the pin value at edge *t-1*. The strobe flags are delayed by two cycles, the synchronizer's two stages, so
a delayed flag in cycle *t* and the synchronizer output of cycle *t* belong to the same sample. That is how the
window counts at the pins and the synchronizer's delay is absorbed.

In a cycle with a delayed strobe flag and sample *s*: on the first flag ``all1`` = *s*, ``any1`` = *s*; on a
later one ``all1`` = ``all1`` & *s*, ``any1`` = ``any1`` | *s* (registers). On the delayed last flag, with the
sample of that cycle included, A = ``all1`` & *s* and Y = ``any1`` | *s* (A = Y = *s* when the last flag is also
the first, STROBE_WIDTH 1):

* ``fail_bits`` = CARE & ((EXPECT & ~A) | (~EXPECT & Y)): a CARE pin fails when any sample differs from EXPECT;
* ``unstable_bits`` = CARE & Y & ~A: the samples of a CARE pin disagree (an unstable pin is also failing);
* ``actual`` = the last sample.

The *result* is registered at the next edge (``o_result_valid`` pulse and its fields, the counters, the first
fail), unless ``i_abort`` is high in the compare cycle: then nothing is registered and the delayed flags are
cleared. Per result: VECTOR_COUNT + 1; FAIL_COUNT + 1 if ``fail_bits`` is not 0; UNSTABLE_COUNT + 1 if
``unstable_bits`` is not 0 (32 bits, saturating at 2^32-1). The first failing result after RUN latches
FIRST_FAIL_INFO (address, instruction, repeat, VALID = 1, UNSTABLE), FIRST_FAIL_ACTUAL, FIRST_FAIL_BITS,
FIRST_FAIL_STAMP and FIRST_FAIL_PASS, and ``o_fail`` rises with it. All of them change at the same edge. The
RUN pulse clears counters, first-fail fields and ``o_fail`` (at the edge after it).

Compare ports
-------------

====================== ===== ========= ======================================================================
port                   dir   width     meaning
====================== ===== ========= ======================================================================
``i_dut_pins``         in    WIDTH     asynchronous
``i_run``              in    1         RUN pulse: clear counters and first fail
``i_abort``            in    1         discard the window in progress
``i_strobe``           in    1         strobe flags from the timing generator
``i_strobe_first``     in    1
``i_strobe_last``      in    1
``i_ctx_expect``       in    WIDTH     context from the timing generator
``i_ctx_care``         in    WIDTH
``i_ctx_addr``         in    8
``i_ctx_instr``        in    4
``i_ctx_rep``          in    16
``i_ctx_pass``         in    16
``i_ctx_stamp``        in    32
``o_result_valid``     out   1         pulse, registered
``o_result_fail``      out   1         ``fail_bits`` not 0 (registered with the result)
``o_result_unstable``  out   1         ``unstable_bits`` not 0
``o_result_actual``    out   WIDTH     the last sample
``o_result_fail_bits`` out   WIDTH     ``fail_bits``
``o_result_addr``      out   8         the context of the result
``o_result_instr``     out   4
``o_result_rep``       out   16
``o_result_stamp``     out   32
``o_vector_count``     out   32        VECTOR_COUNT
``o_fail_count``       out   32        FAIL_COUNT
``o_unstable_count``   out   32        UNSTABLE_COUNT
``o_first_valid``      out   1         FIRST_FAIL_INFO.VALID, ``o_fail``
``o_first_unstable``   out   1         FIRST_FAIL_INFO.UNSTABLE
``o_first_addr``       out   8         FIRST_FAIL_INFO address
``o_first_instr``      out   4         FIRST_FAIL_INFO instruction
``o_first_rep``        out   16        FIRST_FAIL_INFO repeat
``o_first_actual``     out   WIDTH     FIRST_FAIL_ACTUAL
``o_first_fail_bits``  out   WIDTH     FIRST_FAIL_BITS
``o_first_stamp``      out   32        FIRST_FAIL_STAMP
``o_first_pass``       out   16        FIRST_FAIL_PASS
====================== ===== ========= ======================================================================

``i_fail`` of the sequencer and the FAIL event are ``o_result_valid`` & ``o_result_fail``.

Records
=======

``replay_records``. For each result with ``o_result_fail`` (or every result with MODE.CAPTURE_ALL) a record is
due in the cycle of ``o_result_valid``. If the FIFO holds REC_FIFO_DEPTH (4) records in that cycle, the record is
dropped: DROP_COUNT + 1 (32 bits, saturating), a DROPPED pulse in that cycle, and the next record that enters
carries DROP_BEFORE. Else it enters at the next edge. The chip's timing never waits for the stream.

Record format (four 32-bit beats, beat 0 first, TLAST on beat 3):

===== ======= ======================================================================================
beat  bits    content
===== ======= ======================================================================================
0     31:0    ACTUAL: the last sample of the window, zero-extended from WIDTH
1     31:0    FAIL: failing CARE pins, zero-extended
2     31:0    STAMP: period number since RUN, wrapping at 2^32
3     7:0     vector address
3     11:8    instruction index
3     12      FAIL: FAIL beat not 0
3     13      UNSTABLE: at least one CARE pin unstable
3     14      DROP_BEFORE: one or more records were dropped after the previous record entered
3     15      0
3     31:16   repeat number within the RUN instruction
===== ======= ======================================================================================

Stream: an output register stage. In cycle *t*, if the FIFO is not empty and (TVALID is low or TREADY is high),
the head record's next beat is loaded into ``o_rec_tdata``/``o_rec_tlast`` at edge *t+1* and TVALID is high;
the head leaves the FIFO at the edge that loads its beat 3. Else, with TREADY high, TVALID falls. So the stream
moves one beat per cycle while TREADY is high, four cycles per record: at PERIOD 4 in CAPTURE_ALL every record
is sent. The FIFO and the beat position are not cleared by RUN or STOP (records of an ended run still drain);
the RUN pulse clears DROP_COUNT and the DROP_BEFORE flag.

Records ports
-------------

====================== ===== ========= ======================================================================
port                   dir   width     meaning
====================== ===== ========= ======================================================================
``i_capture_all``      in    1         MODE.CAPTURE_ALL
``i_run``              in    1         RUN pulse: clear DROP_COUNT and DROP_BEFORE
``i_result_*``         in    -         the compare's ``o_result_*`` outputs
``o_rec_tvalid``       out   1         record stream, from flops
``i_rec_tready``       in    1
``o_rec_tdata``        out   32
``o_rec_tlast``        out   1
``o_drop_count``       out   32        DROP_COUNT
``o_dropped``          out   1         pulse, DROPPED event
``o_rec_count``        out   3         records in the FIFO (STATUS)
====================== ===== ========= ======================================================================

Registers
=========

``replay_regs`` behind ``km_axil_slave``. 32-bit registers; byte offsets; the two low address bits are ignored;
offsets from 0x200 on are unmapped. Access: RO read-only, WO write-only (reads 0), RW always writable, W1C
write 1 to clear, CFG read/write and refused while running.

====== ==================== ====== ============ ===========================================================
offset name                 access reset        fields
====== ==================== ====== ============ ===========================================================
0x00   ID                   RO     0x56520100   "VR", version 1.0
0x04   PARAMS               RO     parameters   5:0 WIDTH, 12:8 SEQ_LEN, 24:16 DEPTH
0x08   CMD                  WO     -            0 RUN, 1 STOP
0x0C   STATUS               RO     0            1:0 run state, 2 RUNNING, 3 WAITING (PLAY with a WAIT or
                                                TRIG slot current), 4 FAIL_SEEN, 5 LOAD_BUSY, 9:8
                                                END_REASON (0 none, 1 DONE, 2 FAIL, 3 STOP; 0 while
                                                RUNNING), 14:12 records in the FIFO
0x10   EVENTS               W1C    0            0 DONE, 1 FAIL, 2 LOAD_ERROR, 3 LOAD_OVERFLOW, 4 DROPPED
0x14   IRQ_ENABLE           RW     0            same layout as EVENTS
0x18   MODE                 CFG    0            0 STOP_ON_FAIL, 1 CAPTURE_ALL
0x1C   SEQ_REPEAT           CFG    1            15:0 passes (0: until STOP)
0x20   PERIOD               CFG    4            15:0
0x24   DRIVE_AT             CFG    0            15:0
0x28   PULSE                CFG    0x00030001   15:0 PULSE_ON, 31:16 PULSE_OFF
0x2C   STROBE               CFG    0x00010003   15:0 STROBE_AT, 19:16 STROBE_WIDTH
0x30   PULSE_MASK           CFG    0            WIDTH-1:0, 1 = pulse format (RZ or R1)
0x34   R1_MASK              CFG    0            WIDTH-1:0, 1 = R1 where PULSE_MASK is 1
0x38   LOAD_ADDR            CFG    0            8:0 load pointer; written 0..DEPTH-1, reads 0..DEPTH
0x3C   READ_ADDR            CFG    0            7:0 read-back address, 0..DEPTH-1
0x40   VEC_DRIVE            RO*    0            read-back vector, WIDTH-1:0
0x44   VEC_OE               RO*    0
0x48   VEC_EXPECT           RO*    0
0x4C   VEC_CARE             RO*    0
0x50   VECTOR_COUNT         RO     0            compared vectors since RUN
0x54   FAIL_COUNT           RO     0            failing vectors since RUN
0x58   UNSTABLE_COUNT       RO     0            vectors with an unstable CARE pin since RUN
0x5C   DROP_COUNT           RO     0            records dropped since RUN
0x60   FIRST_FAIL_INFO      RO     0            7:0 address, 11:8 instruction, 12 VALID, 13 UNSTABLE,
                                                31:16 repeat
0x64   FIRST_FAIL_ACTUAL    RO     0            last sample of the first failing vector
0x68   FIRST_FAIL_BITS      RO     0            its failing CARE pins
0x6C   FIRST_FAIL_STAMP     RO     0            its period number (wrapping at 2^32)
0x70   FIRST_FAIL_PASS      RO     0            15:0 its pass number
0x100  INSTR[k] word 0      CFG    0            1:0 OP, 15:8 FIRST, 23:16 LAST; at 0x100 + 8k, k < SEQ_LEN
0x104  INSTR[k] word 1      CFG    0            15:0 COUNT; at 0x104 + 8k, k < SEQ_LEN
====== ==================== ====== ============ ===========================================================

RO*: read-only, and a read while running is refused (SLVERR, data 0). INSTR[k] for k >= SEQ_LEN and every
offset not listed is unmapped. Bits outside a register's fields read 0 and are ignored on write. WSTRB is honoured
byte by byte; range checks use the field value after byte merging; CMD bits act only when byte lane 0 is
written.

Results that belong together change at one edge: the counters and the first-fail fields at the edge that
registers a compare result. END_REASON and the state's return to IDLE change at the same edge, the one at which
EVENTS.DONE is set; all results of a run are final from that edge.

Timing of an access
-------------------

The shared slave port ``km_axil_slave`` (the specification "kestrel: shared AXI4-Lite slave port
(km_axil_slave)", sections "Channels" and "Timing") registers every request before any decode. With its edges
numbered as there:

======================================================= ==========================================================
from                                                    to
======================================================= ==========================================================
the later of a write's AW and W handshakes, at edge *n* the write is decided in cycle *n* (range checks, the
                                                        running state and the legality flags of cycle *n*, byte
                                                        merge); it commits at edge *n+1*: fields change, EVENTS
                                                        bits clear, BVALID rises with OKAY or SLVERR
a CMD write committing at edge *n+1*                    each CMD bit written is a pulse in cycle *n+1*: RUN
                                                        pulse *E* = *n+1*; STOP pulse in *n+1*
a LOAD_ADDR write committing at edge *n+1*              pointer set, beat position 0, drain ended at edge *n+1*;
                                                        ``o_load_tready`` low in cycle *n*
a READ_ADDR write committing at edge *n+1*              read-back read in cycle *n+1*, VEC_* from edge *n+3*
the AR handshake, at edge *n*                           RVALID rises at edge *n+1* with the register's value in
                                                        cycle *n*
======================================================= ==========================================================

EVENTS: a bit is set at the edge after its source pulse; a set wins over a W1C clear at the same edge. ``o_irq`` =
OR of EVENTS & IRQ_ENABLE, combinational from those two registers.

Events
------

=== ============== ==============================================================================
bit event          source pulse
=== ============== ==============================================================================
0   DONE           the sequencer's DONE pulse: normal end (last DRAIN cycle), STOP or STOP_ON_FAIL
1   FAIL           a compare result with a failing CARE pin (every failing vector)
2   LOAD_ERROR     the loader's LOAD_ERROR pulse (TLAST not on a vector's fourth beat)
3   LOAD_OVERFLOW  the loader's LOAD_OVERFLOW pulse (a vector beyond DEPTH-1)
4   DROPPED        a record dropped at the full FIFO
=== ============== ==============================================================================

RUN legality
------------

A RUN is refused (SLVERR, no effect) unless all of these hold in its decision cycle:

* PERIOD >= 4; DRIVE_AT < PERIOD; PULSE_ON < PULSE_OFF <= PERIOD;
* 1 <= STROBE_WIDTH <= 8 and STROBE_AT + STROBE_WIDTH <= PERIOD;
* the table is not empty (instruction 0 is not HALT);
* every RUN instruction of the table: FIRST <= LAST and LAST < DEPTH;
* every WAIT instruction of the table: COUNT >= 1.

The register file keeps these as flags registered from the configuration registers (a configuration write
commits at least two cycles before the next write's decision cycle, so the flags are always current).

Bad input
=========

============================================= ==================================================================
input                                         behaviour
============================================= ==================================================================
access to an unmapped offset                  SLVERR; read data 0; no effect (includes INSTR[k], k >= SEQ_LEN)
write to an RO register                       SLVERR; no effect
CFG write while running                       SLVERR; no effect (CMD, EVENTS, IRQ_ENABLE stay writable)
VEC_* read while running                      SLVERR; read data 0
LOAD_ADDR or READ_ADDR field >= DEPTH         SLVERR; no effect
RUN with an illegal timing set or table       SLVERR; no effect (`RUN legality`_)
RUN while running                             SLVERR; no effect
CMD with RUN and STOP together                SLVERR; no effect (the whole write is refused)
STOP while IDLE                               OKAY; no effect
STOP in START, PLAY or DRAIN                  run ends at once: pins released at the next edge, the window in
                                              progress discarded, DONE with END_REASON STOP
first fail with STOP_ON_FAIL                  the run ends the cycle after the failing result: pins released,
                                              DONE with END_REASON FAIL; the failing vector's record is kept
TLAST not on a vector's fourth beat           that vector dropped, LOAD_ERROR
vector beyond DEPTH-1                         dropped, LOAD_OVERFLOW, the rest of the packet drained
load beats while running                      not accepted (TREADY low)
TREADY low on the record stream               records that find the FIFO full are dropped and counted; the run
                                              never waits
trigger pulse of up to 2 samples              removed by the filter
reset during operation                        every control register to its reset value; pins released;
                                              the record stream drops at once
============================================= ==================================================================

Latency and throughput
======================

*E* is the RUN pulse cycle (the CMD write's commit edge, where BVALID rises, is edge *E*; its later handshake is
at edge *E-1*).

=================================================================== ============================================
path                                                                figure
=================================================================== ============================================
RUN pulse to START                                                  state START from edge *E+1*, ``o_running``
period 0, internal phase 0                                          cycle *E+4*
period *p* (stamp *p*) internal phase 0                             cycle *E+4+p*PERIOD*
**RUN to first drive change** (NRZ and OE pins take vector 0)       **edge E+5+DRIVE_AT**: 5 + DRIVE_AT cycles
                                                                    after BVALID rises, 6 + DRIVE_AT after the
                                                                    write's later handshake
last sample of a window at edge *e* (pin phase STROBE_AT +          result, counters and first-fail fields at
STROBE_WIDTH - 1)                                                   edge *e+2*
**last sample to FAIL event** (EVENTS.FAIL, ``o_irq``)              **edge e+3**: 3 cycles (required: at most 8)
last sample to the record in the FIFO, to its first beat on TVALID  edge *e+3*; edge *e+4* at the earliest
STOP pulse *s* to pins released, IDLE, DONE                         edge *s+1*
last period's ``i_end`` in cycle *b* to pins released               edge *b+2* (the cycle after its last pin
                                                                    cycle); IDLE and DONE at edge *b+5*
failing result at edge *r* with STOP_ON_FAIL to pins released       edge *r+1*
trigger level taken at edge *k* (held 3 samples) to its rise        cycle *k+4*
=================================================================== ============================================

Throughput: one vector per PERIOD cycles (PERIOD >= 4), exactly, through every instruction boundary, repeat,
pass and wait; load: four beats plus one write cycle per vector; record stream: one beat per cycle while TREADY
is high, so CAPTURE_ALL at PERIOD 4 sends every record.

Verification
============

Concurrent SVA at the end of each unit (in every simulation); the proof properties, for SymbiYosys at scaled-down
WIDTH, DEPTH and SEQ_LEN, are marked *proof*:

============ ==================================================================================================
unit         properties
============ ==================================================================================================
timing       *proof* while active, ``phase`` steps by one and wraps only after PERIOD-1, so every period is
             exactly PERIOD cycles; *proof* every pin is released (OE and DRIVE 0) in the cycle after
             ``i_abort`` and in the cycle after the last period's last pin cycle, and stays released while not
             active
sequencer    *proof* at every period end in PLAY that advances, the queue head is present and complete (no
             period stretches); *proof* each new current slot is the successor of the one before (no slot out of
             sequence order); the queue never holds more than two slots; START lasts three cycles
vector mem.  *proof* the memory is never written at an address of DEPTH or above; one port user per cycle;
             TREADY low while running
compare      a result only on a delayed last strobe flag; counters never decrease during a run
records      the FIFO never exceeds four records; TVALID, TDATA and TLAST held while TREADY is low
regs         every configuration register is unchanged while running; a RUN pulse only while IDLE
============ ==================================================================================================

Test-plan cover points (SVA ``cover``): an instruction boundary at PERIOD 4; a pass boundary at PERIOD 4; a TRIG
slot ending on a rise in its period-end cycle; a record dropped at a full FIFO; STOP in each of START, PLAY and
DRAIN; a fail with STOP_ON_FAIL; STROBE_WIDTH 8 with an unstable pin.
