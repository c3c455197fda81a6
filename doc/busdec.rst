================================================
kestrel_busdec: Z80 bus-cycle decoder
================================================

.. contents::
   :local:
   :depth: 2

Overview
========

kestrel_busdec watches the pins of a Zilog Z80 on a running board and turns them into one record per bus cycle:
opcode fetch, memory read and write, I/O read and write, interrupt acknowledge and refresh, each with its
address, data, T-state and wait-state counts, a prefix flag for fetched prefix bytes and a 32-bit timestamp;
plus a state record whenever HALT, BUSAK, RESET, INT or NMI changes or the bus clock stops or restarts. It checks
the bus protocol while it decodes, filters the records through four address windows, triggers on a programmed
cycle, and streams the kept records on AXI4-Stream behind a FIFO in an SRAM macro. The block only listens: it
drives nothing on the board. It is a companion of the compare monitor, usable alone, and reuses the monitor's
synchronizer, glitch filter and RAM wrapper and the shared AXI4-Lite slave port.

::

  i_z80_clk, strobes,   +-----------------+ filtered pins  +-------------+ records   +--------------+
  A15-A0, D7-D0 ------->| busdec_frontend |--------------->| busdec_cycle|---------->| busdec_filter|
  (asynchronous)        | km_sync_2ff,    | data at offset | IDLE MEM IO |           | 4 windows,   |
                        | km_glitch_filter|--------------->| counts,     |           | type keep,   |--> o_trigger
                        | data delay line |                | checks,     |           | trigger,     |
                        +-----------------+                | state recs, |           | trace modes  |
                              ^ DATA_OFFSET                | timestamp   |           +--------------+
                              |                            +-------------+                  | kept records
                              |                               | bus cycles (counters)       v
                              |                               |                      +----------------+
                              |                               +--------------------->| busdec_records |
                              |                                                      | FIFO in        |--> AXI4-Stream
   AXI4-Lite <--> km_axil_slave <--> busdec_regs (config, CMD, STATUS, EVENTS,       | km_ram_1rw     |    3 beats a record
                                     counters) ------------------------------------->| (256 x 128)    |
   o_irq <------------------------------------+                                      +----------------+

The data path in one line: ``busdec_frontend`` synchronizes and glitch-filters every pin and keeps a short
history of the data bus; ``busdec_cycle`` follows the memory and I/O request strobes, classifies each bus
cycle, counts its clock edges and wait states, runs the protocol checks and makes the state records;
``busdec_filter`` keeps or discards each record (windows, type mask, trigger, trace mode); ``busdec_records``
writes the kept records into the FIFO and reads them out as three 32-bit beats each; ``busdec_regs`` is the
register file behind ``km_axil_slave``. Decoding never stalls: nothing waits on the stream.

Everything runs on one clock, ``i_clk``, 400 MHz (2.5 ns). One *sample* is one core cycle. Board signals are
never used as clocks. ``i_rst_n`` is synchronous and active low; every control register of the block returns
to its reset value while it is low, whatever the block was doing.

Conventions: "in cycle *t*" means the value a register holds between rising edges *t* and *t+1*, and a
combinational signal's value in that interval; "at edge *t+1*" is the edge that ends cycle *t*. A *pulse* is
high for one cycle. The *pin sample of cycle t* is the value the first synchronizer flop takes at edge *t+1*.
``F(x, t)`` is the front end's filtered value of input *x* in cycle *t*. Control inputs are handled inside the
block in *asserted* form: MREQ "asserted" or "active" means the pin is low; ``F(mreq, t) = 1`` means the
filtered MREQ pin is low in cycle *t*. CLK, the address and the data keep their pin polarity.

Parameters
==========

============ ======= ===============================================================================
parameter    default meaning, legal range
============ ======= ===============================================================================
FILTER_LEN   2       glitch filter length in samples, 2..8
AXIL_ADDR_W  8       AXI4-Lite byte address width, at least 8 (the map is 256 bytes)
============ ======= ===============================================================================

Fixed (``busdec_pkg``): FIFO_DEPTH 256 records (the macro), 3 beats per record, 16 address and 8 data pins.

Top-level ports
===============

=============================================== ===== =========================================================
port                                            dir   meaning
=============================================== ===== =========================================================
``i_clk``, ``i_rst_n``                          in    core clock; synchronous active-low reset (synchronized)
``i_z80_clk``                                   in    Z80 CLK pin, asynchronous
``i_z80_addr[15:0]``, ``i_z80_data[7:0]``       in    A15..A0, D7..D0, asynchronous
``i_z80_m1_n``, ``i_z80_mreq_n``,               in    the Z80's strobes and status pins, active low as on the
``i_z80_iorq_n``, ``i_z80_rd_n``,                     chip, asynchronous
``i_z80_wr_n``, ``i_z80_rfsh_n``,
``i_z80_wait_n``, ``i_z80_halt_n``,
``i_z80_busak_n``, ``i_z80_reset_n``,
``i_z80_int_n``, ``i_z80_nmi_n``
``i_axil_*``, ``o_axil_*``                      -     AXI4-Lite slave, 32-bit data, AXIL_ADDR_W address;
                                                      AxPROT ignored; names as the monitor's
``o_axis_tvalid``, ``i_axis_tready``,           -     AXI4-Stream master: records, three beats each, TLAST on
``o_axis_tdata[31:0]``, ``o_axis_tlast``              each record's third beat
``o_irq``                                       out   level, OR of EVENTS & IRQ_ENABLE
``o_trigger``                                   out   level, high from the trigger until the next START
=============================================== ===== =========================================================

Z80 bus timing
==============

The decoder relies on the bus timing published in the *Z80 CPU User Manual* (Zilog), chapter "Architectural
Overview", section "Timing" (subsections "Instruction Opcode Fetch", "Memory Read or Write", "Input or Output
Cycles", "Interrupt Request/Acknowledge Cycle", "Bus Request/Acknowledge Cycle"). The figures it uses:

======================= ============================================================================
cycle                   strobes (T1 is the first T-state; Tw a wait state)
======================= ============================================================================
opcode fetch (M1)       4 T-states. M1 low from the start of T1; MREQ and RD fall on the falling edge
                        of T1 and rise, with M1, on the rising edge of T3, where the CPU takes the
                        opcode. WAIT is sampled on the falling edge of T2 and of every Tw.
refresh                 T3 and T4 of every M1 cycle: RFSH low, the refresh address on the bus, MREQ low
                        from the falling edge of T3 to the falling edge of T4. No RD, no WR.
memory read             3 T-states. MREQ and RD fall on the falling edge of T1 and rise on the falling
                        edge of T3, where the CPU takes the data. WAIT sampled as for M1.
memory write            3 T-states. MREQ falls on the falling edge of T1; WR falls on the falling edge
                        of T2, after the data is on the bus; both rise on the falling edge of T3.
I/O read, I/O write     4 T-states: one wait state TW is inserted automatically after T2. IORQ and RD
                        or WR fall after the rising edge of T2 and rise on the falling edge of T3.
                        WAIT is sampled on the falling edge of TW and of every further Tw.
interrupt acknowledge   an M1 cycle with IORQ instead of MREQ and two automatic wait states; the
                        vector is taken at the rising edge of T3; refresh follows as after a fetch.
bus released            BUSAK low; address, data and the three-state strobes float.
======================= ============================================================================

The Z80's fastest grade runs CLK at 20 MHz (50 ns): 20 core cycles per T-state, and the shortest strobe phase
(the MREQ high time between a fetch and its refresh, half a T-state) is about 10 samples, above the filter's
largest FILTER_LEN of 8; edges that follow different CLK edges are at least that far apart. A glitch next to an
edge moves the filtered edge by up to FILTER_LEN-1 samples earlier or 2 x (FILTER_LEN-1) later (monitor
specification, "Glitch filter"), so the glitch rule of `Bad input`_ holds where those edges and every level are
at least 3 x FILTER_LEN - 2 samples apart: at 20 MHz up to FILTER_LEN 4, at FILTER_LEN 8 up to 9 MHz. Read
data has no guaranteed hold time after RD rises, so the data is taken a programmable DATA_OFFSET samples before
the filtered trailing edge. A glitch next to the trailing edge moves that point with it, so the glitch rule keeps
the data where it is valid from DATA_OFFSET + FILTER_LEN - 1 samples before the first pin sample with the request
strobe released to 2 x (FILTER_LEN-1) - DATA_OFFSET samples after it: for data held into that sample, the reset
value 2 meets this at FILTER_LEN 2; FILTER_LEN 4 needs DATA_OFFSET 6.

Timing diagrams
---------------

At 4 MHz (100 core cycles per T-state), FILTER_LEN 2. Every pin waveform below is shown as the decoder sees it:
filtered, L = FILTER_LEN + 2 cycles after the pins (`Front end`_). ``A`` marks the cycle *s* of the filtered
leading edge of MREQ or IORQ, where the address is taken; ``r`` a CLK rising edge counted into T_STATES; ``w`` a
CLK falling edge with WAIT low, counted into WAITS; ``E`` the trailing-edge cycle *e*; ``D`` the data, taken
DATA_OFFSET cycles before ``E``.

Opcode fetch with refresh (two records: FETCH, T_STATES 2; REFRESH, T_STATES 1)::

                  T1        T2        T3        T4        T1
  CLK          ___/‾‾‾‾\____/‾‾‾‾\____/‾‾‾‾\____/‾‾‾‾\____/‾‾
  M1           ‾‾‾‾\___________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
  MREQ         ‾‾‾‾‾‾‾‾\_______________/‾‾‾‾\_________/‾‾‾‾‾‾‾
  RD           ‾‾‾‾‾‾‾‾\_______________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
  RFSH         ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___________________/‾‾
  A15-A0       ==X===== PC ============X====== refresh ======X==
  D7-D0        ---------------<=opcode=>--------------------------
  fetch                A     r      r D E
  refresh                                 A    r    E

Memory read with one wait state (MEM_RD, T_STATES 3, WAITS 1)::

                  T1        T2        Tw        T3        T1
  CLK          ___/‾‾‾‾\____/‾‾‾‾\____/‾‾‾‾\____/‾‾‾‾\____/‾‾
  MREQ, RD     ‾‾‾‾‾‾‾‾\_________________________________/‾‾‾‾‾
  WAIT         ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
  A15-A0       ==X========== address =====================X=====
  D7-D0        -----------------------------------<==data==>-----
  decoder              A     r      w  r        r        D E

I/O write (IO_WR, T_STATES 2, WAITS 0; the automatic TW is one of the two rising edges)::

                  T1        T2        TW        T3        T1
  CLK          ___/‾‾‾‾\____/‾‾‾‾\____/‾‾‾‾\____/‾‾‾‾\____/‾‾
  IORQ, WR     ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\__________________________/‾‾‾‾‾‾
  A15-A0       ==X============= port ==========================X=
  D7-D0        ------<================ data ======================>
  decoder                      A        r        r       D E

Counts at the data sheet's timing, with W the wait states the CPU inserts (beyond I/O's automatic TW), and a
WAIT generator that holds WAIT low exactly over the falling edges the CPU samples:

=================== ================= ============== ======================================
type                T_STATES          WAITS          data-sheet T-states
=================== ================= ============== ======================================
FETCH               2 + W             W              T_STATES + 2 (T1, T4 outside MREQ)
REFRESH             1                 0              T_STATES + 1
MEM_RD, MEM_WR      2 + W             W              T_STATES + 1 (T1)
IO_RD, IO_WR        2 + W             W              T_STATES + 2 (T1, T2)
INTA                edges while IORQ  W              the manual's figure places IORQ inside the
                    is low                           automatic wait states
=================== ================= ============== ======================================

The decoder does not add these constants: T_STATES and WAITS are what it counted on the pins.

Front end
=========

``busdec_frontend``. Every input, control, address and data alike, passes through ``km_sync_2ff`` and
``km_glitch_filter`` (FILTER_LEN), one bit each. The active-low control pins are inverted in front of the
synchronizer, so that the reset value 0 of both primitives means "not asserted"; CLK, address and data enter as
they are. For every bit the filtered value therefore changes L = FILTER_LEN + 2 cycles after a clean change of
its pin samples (two synchronizer cycles, FILTER_LEN to fill the filter window): a change first present in the
pin sample of cycle *p* appears in ``F`` in cycle *p* + L, and a pulse of fewer than FILTER_LEN samples on any
pin never appears. The filters on the address and data pins are at the same time the delay line that keeps
them aligned with the strobes and the glitch removal the target asks for on every input.

Data delay line: fifteen registers hold the filtered data bus of the last fifteen cycles, so that
``o_data_dly(t) = F(data, t - DATA_OFFSET)``, DATA_OFFSET 0..15 (``F(data, t)`` itself at 0). The delay line
is reset to 0 like the filters, so ``F(data, t)`` for a cycle *t* before reset's release reads 0.

After reset the filtered bits are 0 (strobes and status inputs not asserted, CLK, address and data 0) and the
pins' real levels appear L cycles later.

============================== ===== ============= ======================================================
port                           dir   width         meaning
============================== ===== ============= ======================================================
``i_z80_*``                    in    as top        the board pins, asynchronous
``i_data_offset``              in    4             DATA_OFFSET
``o_pins``                     out   37            ``pins_t`` (``busdec_pkg``): F of every input, asserted
                                                   form for the controls (register: the filter outputs);
                                                   fields ``clk``, ``m1``, ``mreq``, ``iorq``, ``rd``, ``wr``,
                                                   ``rfsh``, ``wait_req``, ``halt``, ``busak``, ``reset``,
                                                   ``intr``, ``nmi``, ``addr``, ``data``
``o_data_dly``                 out   8             ``F(data, t - DATA_OFFSET)``
============================== ===== ============= ======================================================

Cycle decoder
=============

``busdec_cycle``. All of its decisions in cycle *t* use ``P = o_pins`` of cycle *t* and its own registers;
everything it decides takes effect at edge *t+1*. Derived signals in cycle *t*:

* ``req = P.mreq | P.iorq`` (a request strobe is asserted);
* ``rise = P.clk & !clk_prev``, ``fall = !P.clk & clk_prev``, ``edge = rise | fall``, where ``clk_prev`` is
  ``P.clk`` of cycle *t-1* (0 after reset).

States (``cyc_state_e``): IDLE 0, MEM 1 (a cycle that began with MREQ), IO 2 (began with IORQ alone).

=========== ======================== ============================================================================
state       condition in cycle *t*   at edge *t+1*
=========== ======================== ============================================================================
IDLE        ``req``                  MEM if ``P.mreq``, else IO. Start the cycle: ADDRESS = ``P.addr``,
                                     TIMESTAMP and EPOCH = the timestamp of cycle *t*, BUSAK = ``P.busak``;
                                     seen flags M1, RD, WR, RFSH = ``P.m1``, ``P.rd``, ``P.wr``, ``P.rfsh``;
                                     T_STATES = ``rise``; WAITS = ``fall & P.wait_req``; edges seen = ``edge``
IDLE        not ``req``              IDLE
MEM, IO     ``req``                  same state; seen flags OR the pins of cycle *t*; T_STATES + ``rise`` and
                                     WAITS + ``fall & P.wait_req`` (each saturating at 255); edges seen OR ``edge``
MEM, IO     not ``req``              IDLE; the cycle ends: cycle *t* is its *trailing-edge cycle e*; the bus
                                     record is output at edge *t+1* (below)
=========== ======================== ============================================================================

So a cycle spans the cycles *s* .. *e-1* in which a request strobe is asserted; its counts cover exactly those
cycles, the address is ``F(addr, s)`` and the data ``o_data_dly(e) = F(data, e - DATA_OFFSET)``. No other
transition exists (MEM and IO never change into each other). A request is asserted for at least FILTER_LEN
cycles and the request-free gap lasts at least one cycle, so bus cycles end at least three cycles apart.

Cycle type, decided in cycle *e* from the state and the seen flags (the first row that applies):

====== ============ ========= =========================================================
code   type         state     seen flags
====== ============ ========= =========================================================
0      FETCH        MEM       M1
6      REFRESH      MEM       RFSH
1      MEM_RD       MEM       RD
2      MEM_WR       MEM       WR
5      INTA         IO        M1
3      IO_RD        IO        RD
4      IO_WR        IO        WR
7      OTHER        MEM, IO   none of the above (a request without RD, WR, M1 or RFSH)
====== ============ ========= =========================================================

M1 comes before RFSH because a fetch's MREQ rises and RFSH falls after the same rising edge of T3, in either
order, so a fetch can see RFSH in its last cycles, while M1 is high through the whole refresh. No other type
depends on the order of edges that follow one CLK edge: an INTA has M1 low from T1, before its IORQ falls, and
RFSH is not used in an I/O cycle.

PREFIX is 1 for a FETCH whose data is 0xCB, 0xDD, 0xED or 0xFD.

Protocol checks
---------------

Each check gives a one-cycle *detection* in cycle *t*; the causes are bits of the VIOL field, of VIOL_CAUSES
and the index of VIOL_COUNT:

===== ============= =====================================================================================
bit   cause         detection in cycle *t*
===== ============= =====================================================================================
0     RD_WR         ``P.rd & P.wr`` in cycle *t* and not in cycle *t-1*
1     REQ_BOTH      ``P.mreq & P.iorq & !P.m1`` in cycle *t* and not in cycle *t-1* (M1 marks the
                    interrupt acknowledge, the one cycle where IORQ may go with M1)
2     NO_CLK        cycle *t* is a trailing-edge cycle *e* and no CLK edge was seen in *s* .. *e-1*
3     WDATA         ``P.wr`` in cycles *t-1* and *t*, and ``P.data`` of cycle *t* differs from cycle *t-1*
4     CLOCK_STOP    no ``edge`` in cycle *t* and in the ``since`` cycles before it, with ``since`` + 1 >=
                    TIMEOUT, and the clock is not already marked stopped
===== ============= =====================================================================================

``since`` counts the cycles since the last CLK edge: at edge *t+1* it becomes 0 after a cycle with ``edge``,
else ``since`` + 1 (16 bits, saturating). ``stopped`` (STATUS.CLK_STOPPED) becomes 1 at the edge after a
CLOCK_STOP detection and 0 at the edge after the next cycle with ``edge``. The register values are those of
cycle *t* (the first cycle in the "not in cycle *t-1*" terms after reset compares with the reset value 0).

A detection in cycle *t*: the cause's VIOL_COUNT + 1 (16 bits, saturating) at edge *t+1*; ``o_viol_pulse`` bit
high in cycle *t+1* (the register file sets VIOLATION, the cause bit and, for CLOCK_STOP, CLOCK_STOPPED at edge
*t+2*); the cause is ORed into the pending VIOL set, which the next record the decoder outputs carries (the
output at edge *t+1* if there is one, its own detections included) and which that output clears. Decoding
goes on: a violation never suppresses or ends a cycle.

State records
-------------

The state vector in cycle *t* is ``S = {stopped, P.nmi, P.intr, P.reset, P.busak, P.halt}`` (bit 0 HALT, 1 BUSAK,
2 RESET, 3 INT, 4 NMI, 5 CLKSTOP; 1 = asserted or stopped); ``chg = S ^ S_prev`` (``S_prev`` is S of cycle
*t-1*, 0 after reset). ``pend`` and ``pend_time`` hold changes that waited for a bus record.

* Cycle *t* is a trailing-edge cycle: the bus record goes out at edge *t+1*; if ``chg != 0``, at edge *t+1*
  ``pend = pend | chg`` and, if ``pend`` was 0, ``pend_time`` = the timestamp of cycle *t*.
* Otherwise, if ``pend | chg != 0``: a state record goes out at edge *t+1* with CHANGED = ``pend | chg``,
  LEVELS = S of cycle *t*, TIMESTAMP and EPOCH = ``pend_time`` if ``pend != 0``, else the timestamp of cycle
  *t*; ``pend`` = 0.

Since bus records are at least three cycles apart, a state change waits at most one cycle; each state input
changes at most once per FILTER_LEN cycles, so no change is merged away. The register file takes HALT entered
(``S.halt`` rising) and RESET asserted (``S.reset`` rising) from ``o_halt_pulse`` and ``o_reset_pulse``,
high in cycle *t+1* for a rise in cycle *t*.

Timestamp
---------

A 33-bit counter, TIMESTAMP (bits 31:0) and EPOCH (bit 32): +1 at every edge, wrapping; 0 after reset. A
TIMESTAMP register write that commits at edge *n+1* loads bits 31:0 with the written value and EPOCH with 0 at
that edge, so the counter reads the written value in cycle *n+1*. The "timestamp of cycle *t*" is the counter's
value in cycle *t*. EPOCH is the record's wrap marker: two records whose EPOCH differs lie in different
2^32-cycle windows (10.7 s); software that sees EPOCH change adds 2^32.

Cycle decoder ports
-------------------

========================== ===== ============= ==========================================================
port                       dir   width         meaning
========================== ===== ============= ==========================================================
``i_pins``                 in    37            ``pins_t``, the front end's ``o_pins``
``i_data_dly``             in    8             the front end's ``o_data_dly``
``i_timeout``              in    16            TIMEOUT
``i_ts_load``              in    1             a TIMESTAMP write commits at the end of this cycle
``i_ts_value``             in    32            the value it writes
``i_clear_counters``       in    1             CLEAR_COUNTERS pulse: every VIOL_COUNT = 0 at the edge
                                               that ends its cycle (a detection in that cycle is lost)
``o_rec_valid``            out   1             a record in this cycle (register)
``o_rec``                  out   96            ``record_t``; SEQ and TRIGGER are 0 here
``o_viol_pulse``           out   5             detections of the previous cycle (register)
``o_halt_pulse``           out   1             HALT entered in the previous cycle (register)
``o_reset_pulse``          out   1             RESET asserted in the previous cycle (register)
``o_stopped``              out   1             ``stopped``
``o_levels``               out   6             S of this cycle
``o_timestamp``            out   32            the counter, bits 31:0
``o_viol_count``           out   5 x 16        VIOL_COUNT per cause
``o_state``                out   2             ``cyc_state_e``
========================== ===== ============= ==========================================================

Record format
=============

96 bits, three 32-bit beats, beat 0 first (``record_t`` in ``busdec_pkg``):

====== ======= ========================= ================================================================
beat   bits    bus-cycle record          state record
====== ======= ========================= ================================================================
0      31:0    TIMESTAMP at *s*          TIMESTAMP of the (earliest) change
1      15:0    ADDRESS ``F(addr, s)``    5:0 LEVELS (S), 13:8 CHANGED, others 0
1      23:16   DATA                      0
1      31:24   T_STATES                  0
2      2:0     TYPE (code above)         0
2      3       KIND = 0                  KIND = 1
2      4       PREFIX                    0
2      5       TRIGGER (the trigger      0
               record)
2      6       EPOCH                     EPOCH
2      7       BUSAK at *s* (bus         0
               released: another
               master's cycle)
2      12:8    VIOL (pending causes)     VIOL
2      15:13   0                         0
2      23:16   WAITS                     0
2      31:24   SEQ                       SEQ
====== ======= ========================= ================================================================

SEQ is an 8-bit count of the records offered to the FIFO since reset (written or dropped), wrapping, taken
before it counts the record itself: a gap in SEQ on the stream shows dropped records.

Filters, trigger and trace
==========================

``busdec_filter`` takes each decoder record in the cycle *t* it is valid, decides in that cycle whether it is
*kept*, and outputs the kept record (with TRIGGER set on the trigger record) at edge *t+1*.

Windows and type keep
---------------------

For a bus record of type *y* and address *a*, window *i* (0..3) *hits* when WIN_CFG(i).ENABLE,
WIN_CFG(i).TYPES bit *y*, and WIN_LOW(i) <= *a* <= WIN_HIGH(i). Then:

* excluded = some hitting window has EXCLUDE = 1;
* included = no enabled include window (EXCLUDE = 0) has TYPES bit *y*, or some hitting window has EXCLUDE = 0;
* *pass* = FILTER_CFG.TYPE_KEEP bit *y* and included and not excluded.

A state record passes when FILTER_CFG.KEEP_STATE is 1. TYPE_KEEP resets to every type but REFRESH, so refresh
cycles are excluded by default; setting its bit 6 brings them back, under the windows.

Trigger
-------

A bus record *matches* when TRIG_TYPES bit *y*, ``((a ^ TRIG_ADDR.VALUE) & TRIG_ADDR.MASK) == 0`` and
``((data ^ TRIG_DATA.VALUE) & TRIG_DATA.MASK) == 0`` (mask bit 1 = compare). Matches are counted while the trace
state is WAIT_TRIG or RUN, TRIGGERED is 0 and no STOP pulse is in the cycle; the match that finds the count equal
to TRIG_COUNT is the *trigger* (so the (TRIG_COUNT+1)-th match). At the edge after it TRIGGERED = 1 (the
``o_trigger`` output), the count + 1 (TRIG_MATCHES reads it), and ``o_trig_pulse`` is high in the next cycle.
One trigger per START; TRIG_TYPES 0 never triggers. The trigger record is kept whatever the windows and
TYPE_KEEP say. The windows do not affect the trigger.

Trace modes and states
----------------------

``trace_state_e``: IDLE 0, WAIT_TRIG 1, RUN 2, POST 3. TRACE_CFG.MODE: 0 ALWAYS, 1 START_AT_TRIGGER, 2 STOP_AFTER.

=========== ================================== ============================================================
state       kept in cycle *t*                  at edge *t+1* (STOP pulse: IDLE, nothing kept, from any state)
=========== ================================== ============================================================
IDLE        nothing                            START pulse: WAIT_TRIG if MODE = 1, else RUN; TRIGGERED = 0,
                                               match count = 0
WAIT_TRIG   the trigger record only            trigger: RUN
RUN         *pass* or the trigger record       trigger and MODE = 2: POST with ``post_left`` = POST_COUNT, or
                                               IDLE if POST_COUNT = 0
POST        *pass*                             a kept record with ``post_left`` = 1: IDLE; a kept record
                                               otherwise: ``post_left`` - 1
=========== ================================== ============================================================

So STOP_AFTER stores, after the trigger record, exactly POST_COUNT kept records (offered to the FIFO, whether
written or dropped) and stops. A record in the cycle of the START pulse is not kept (the state is still IDLE).
The decoder, the checks, the counters and the stream run whatever the trace state.

Filter ports
------------

========================== ===== ============= ==========================================================
port                       dir   width         meaning
========================== ===== ============= ==========================================================
``i_rec_valid``, ``i_rec`` in    1, 96         the decoder's record
``i_start``, ``i_stop``    in    1             command pulses
``i_mode``                 in    2             TRACE_CFG.MODE
``i_post_count``           in    16            POST_COUNT
``i_type_keep``            in    8             FILTER_CFG.TYPE_KEEP
``i_keep_state``           in    1             FILTER_CFG.KEEP_STATE
``i_win_low``,              in    4 x 16,       WIN_LOW, WIN_HIGH
``i_win_high``                   4 x 16
``i_win_enable``,          in    4, 4,         WIN_CFG fields
``i_win_exclude``,               4 x 8
``i_win_types``
``i_trig_types``           in    8             TRIG_TYPES
``i_trig_addr``,           in    16, 16        TRIG_ADDR value and mask
``i_trig_addr_mask``
``i_trig_data``,           in    8, 8          TRIG_DATA value and mask
``i_trig_data_mask``
``i_trig_count``           in    16            TRIG_COUNT
``o_rec_valid``, ``o_rec`` out   1, 96         the kept record (register)
``o_state``                out   2             ``trace_state_e``
``o_triggered``            out   1             TRIGGERED (``o_trigger``)
``o_trig_pulse``           out   1             the trigger was in the previous cycle (register)
``o_trig_matches``         out   17            the match count
========================== ===== ============= ==========================================================

Records and FIFO
================

``busdec_records``. The FIFO is FIFO_DEPTH (256) records in one SRAM macro. The platform has no 1R1W
register-file macro: every macro it has is single-port with read data one cycle after the address. The nearest
is ``fakeram_256x128`` (256 words of 128 bits), used through the project's one-port wrapper ``km_ram_1rw``
(project simulation model ``rtl/model/fakeram_256x128.sv``), with the one port shared between FIFO writes and
reads as the monitor's capture ring does. A word holds one record in bits 95:0; bits 127:96 are written 0 and
never used.

Registers: ``wr_ptr``, ``rd_ptr`` (8 bits), ``stored`` (0..256, records in the macro not yet read),
``rd_inflight``, the stream buffer of two records with ``buf_count`` (0..2) and ``beat`` (0..2), SEQ, and the
counters.

In cycle *u*:

* A kept record is offered (``i_rec_valid``). If ``stored`` = 256 the record is *dropped*: DROPPED_COUNT + 1
  (32 bits, saturating) and ``o_drop_pulse`` high in cycle *u+1*. Otherwise it is *written*: the port writes
  word ``wr_ptr`` with the record (SEQ field = SEQ) in cycle *u*, ``wr_ptr`` + 1 and ``stored`` + 1 at edge
  *u+1*. Either way SEQ + 1. The record is in the FIFO from cycle *u+1*.
* No record offered, ``stored`` != 0 and ``buf_count + rd_inflight`` < 2: the port reads word ``rd_ptr``;
  ``rd_ptr`` + 1, ``stored`` - 1, ``rd_inflight`` = 1 at edge *u+1*. Otherwise ``rd_inflight`` = 0.
* ``rd_inflight`` = 1 in cycle *u*: the macro's read data (the word read in cycle *u-1*) enters the stream
  buffer at edge *u+1* behind any record already there.

So a write always has the port, a read takes any cycle without a write, nothing is ever written into a full
FIFO, and a record is dropped exactly when it finds ``stored`` = 256.

AXI4-Stream, from the buffer's head record: TVALID = ``buf_count`` != 0, TDATA = beat ``beat`` of the head
(bits 32 x ``beat`` + 31 .. 32 x ``beat``), TLAST = (``beat`` = 2). A handshake at edge *u+1* advances ``beat``,
and after beat 2 pops the head and sets ``beat`` = 0. TDATA and TLAST hold while TVALID is high and TREADY low.

Per-type counters: CYCLE_COUNT(*y*) for the eight type codes, 32 bits, saturating, + 1 at the edge after a
cycle in which the decoder outputs a bus record of type *y* (every decoded bus cycle, whatever the filters and
the trace state). ``i_clear_counters`` in cycle *u*: every CYCLE_COUNT and DROPPED_COUNT = 0 at edge *u+1*
(clear wins over a count in the same cycle).

Records ports
-------------

========================== ===== ============= ==========================================================
port                       dir   width         meaning
========================== ===== ============= ==========================================================
``i_rec_valid``, ``i_rec`` in    1, 96         the filter's kept record
``i_cnt_valid``            in    1             the decoder outputs a bus record (``o_rec_valid`` and KIND 0)
``i_cnt_type``             in    3             its TYPE
``i_clear_counters``       in    1             CLEAR_COUNTERS pulse
``o_axis_tvalid``,         -     1, 1, 32, 1   AXI4-Stream master
``i_axis_tready``,
``o_axis_tdata``,
``o_axis_tlast``
``o_stored``               out   9             ``stored`` (STATUS.FIFO_COUNT)
``o_dropped_count``        out   32            DROPPED_COUNT
``o_drop_pulse``           out   1             a record was dropped in the previous cycle (register)
``o_cycle_count``          out   8 x 32        CYCLE_COUNT per type
========================== ===== ============= ==========================================================

Registers
=========

32-bit registers on AXI4-Lite through ``km_axil_slave``; byte offsets; the two low address bits are ignored.
Access: RO read-only, WO write-only (reads 0), RW, W1C write 1 to clear, CFG read/write and refused while
tracing.

====== ================ ====== ============= ====================================================================
offset name             access reset         fields
====== ================ ====== ============= ====================================================================
0x00   ID               RO     0x42440100    "BD", version 1.0
0x04   PARAMS           RO     parameters    3:0 FILTER_LEN, 7:4 beats per record (3), 24:16 FIFO_DEPTH (256)
0x08   CMD              WO     -             0 START, 1 STOP, 2 CLEAR_COUNTERS
0x0C   STATUS           RO     0             1:0 TRACE_STATE, 2 TRIGGERED, 3 CLK_STOPPED, 4 STREAM (TVALID),
                                             5 FIFO_FULL (``stored`` = 256), 6 BUSY, 13:8 LEVELS (S),
                                             24:16 FIFO_COUNT (``stored``)
0x10   EVENTS           W1C    0             0 TRIGGER, 1 VIOLATION, 2 DROPPED, 3 CLOCK_STOPPED, 4 HALT,
                                             5 RESET
0x14   IRQ_ENABLE       RW     0             same layout as EVENTS
0x18   VIOL_CAUSES      W1C    0             4:0 the causes seen (bits as VIOL)
0x1C   TIMESTAMP        CFG    0             31:0 read: the counter now; write: loads it (EPOCH 0)
0x20   TRACE_CFG        CFG    0             1:0 MODE (0, 1, 2; a write of 3 is refused)
0x24   POST_COUNT       CFG    0             15:0
0x28   DATA_OFFSET      CFG    2             3:0 samples before the filtered trailing edge
0x2C   TIMEOUT          CFG    4096          15:0 core cycles without a CLK edge (a write of 0 is refused)
0x30   FILTER_CFG       CFG    0x000001BF    7:0 TYPE_KEEP (bit per type code), 8 KEEP_STATE
0x34   TRIG_TYPES       CFG    0             7:0 bit per type code
0x38   TRIG_ADDR        CFG    0             15:0 VALUE, 31:16 MASK
0x3C   TRIG_DATA        CFG    0             7:0 VALUE, 15:8 MASK
0x40   TRIG_COUNT       CFG    0             15:0 matches to pass before the trigger
0x44   TRIG_MATCHES     RO     0             16:0 the match count since START
0x48   DROPPED_COUNT    RO     0             31:0
0x50   WIN_LOW(i)       CFG    0             15:0; window *i* at 0x50 + 16 *i*, *i* = 0..3
0x54   WIN_HIGH(i)      CFG    0xFFFF        15:0
0x58   WIN_CFG(i)       CFG    0x0000FF00    0 ENABLE, 1 EXCLUDE, 15:8 TYPES (bit per type code)
0x90   CYCLE_COUNT(y)   RO     0             31:0; type code *y* at 0x90 + 4 *y*, *y* = 0..7
0xB0   VIOL_COUNT(k)    RO     0             15:0; cause *k* at 0xB0 + 4 *k*, *k* = 0..4
====== ================ ====== ============= ====================================================================

Every other offset below 0x100 (among them 0x4C, 0x5C + 16 *i*, 0xC4 and above), and every offset at or above
0x100, is unmapped. Bits outside a register's fields read 0 and are ignored on write. WSTRB is honoured byte by
byte: CFG and IRQ_ENABLE merge the written bytes into the current value (TIMESTAMP loads the written bytes merged
into the counter's value of the cycle in which the write is presented); EVENTS and VIOL_CAUSES clear only in
written bytes; CMD bits act only when byte 0 is written.

Timing (``doc/axil_slave.rst``, Timing): a write whose later AW/W handshake is at edge *n* is presented in cycle
*n* and commits at edge *n+1* (fields change, BVALID rises); a read whose AR handshake is at edge *n* returns the
register value of cycle *n* with RVALID at edge *n+1*. A CMD bit committed at edge *n+1* is a pulse in cycle
*n+1* (START and STOP to the filter, CLEAR_COUNTERS to the decoder and the records), which the units act on at
edge *n+2*.

BUSY (STATUS 6) in cycle *t*: the START pulse is high or TRACE_STATE is not IDLE. CFG writes are refused while
BUSY; TIMESTAMP too. CMD, EVENTS, VIOL_CAUSES and IRQ_ENABLE stay writable.

Commands and write checks
-------------------------

* START is refused (SLVERR, no effect; the whole CMD write) when BUSY or when STOP is written with it.
* STOP is always accepted; while IDLE it has no effect. CLEAR_COUNTERS is always accepted (also with STOP,
  and with a START that is accepted; a CMD write whose START is refused has no effect at all).
* A TRACE_CFG write with MODE 3, or a TIMEOUT write of 0, is refused.
* A write that would leave a window enabled with WIN_LOW above WIN_HIGH is refused: a WIN_CFG write with
  ENABLE = 1 while WIN_LOW(i) > WIN_HIGH(i), and, for an enabled window, a WIN_LOW write above WIN_HIGH(i) or a
  WIN_HIGH write below WIN_LOW(i) (compared on the merged values). So an enabled window always has LOW <= HIGH.

Events
------

Sticky, set at the edge after the cycle in which their source pulse is high, cleared by W1C at the commit edge
(a set in the same cycle wins). ``o_irq`` = OR of EVENTS & IRQ_ENABLE, combinational from the two registers.

====== ============== ===================================================================================
bit    event          source
====== ============== ===================================================================================
0      TRIGGER        ``o_trig_pulse`` of the filter
1      VIOLATION      any bit of ``o_viol_pulse`` (and that cause's VIOL_CAUSES bit)
2      DROPPED        ``o_drop_pulse`` of the records
3      CLOCK_STOPPED  ``o_viol_pulse`` bit CLOCK_STOP
4      HALT           ``o_halt_pulse`` (HALT entered)
5      RESET          ``o_reset_pulse`` (RESET asserted)
====== ============== ===================================================================================

Bad input
=========

========================================== =======================================================================
input                                      behaviour
========================================== =======================================================================
access to an unmapped offset               SLVERR; read data 0; no effect
write to an RO register                    SLVERR; no effect
CFG or TIMESTAMP write while tracing       SLVERR; no effect
START while tracing; START with STOP       SLVERR; no effect (the whole CMD write)
window enabled with LOW above HIGH         SLVERR; no effect (at the WIN_CFG, WIN_LOW or WIN_HIGH write)
TRACE_CFG MODE 3; TIMEOUT 0                SLVERR; no effect
glitch of up to FILTER_LEN-1 samples       removed by the filter on every pin: no false or missed cycle, no
on any pin                                 false violation, address and data unchanged (edges of different CLK
                                           edges and levels at least 3 x FILTER_LEN - 2 samples apart, data
                                           valid around the sample point as `Z80 bus timing`_ gives)
RD and WR asserted together                RD_WR violation; the cycle is decoded (type by the table's priority)
MREQ and IORQ together outside INTA        REQ_BOTH violation; one cycle, its state from the strobe that began it
strobe with no CLK edge                    NO_CLK violation; the record is made
write data changing while WR is low        WDATA violation per change; DATA is the value at DATA_OFFSET
CLK stops for TIMEOUT cycles               CLOCK_STOP violation, CLOCK_STOPPED event, a state record (CLKSTOP
                                           set); another when the clock restarts
TREADY held low                            the FIFO fills; each further kept record is dropped and counted;
                                           decoding never stalls; the stream resumes in order
reset during operation                     every control register returns to reset: FIFO empty, stream dropped
                                           at once, trace IDLE, counters 0
========================================== =======================================================================

Throughput and latency
======================

* Decoding: every bus cycle whose request strobe is asserted for at least FILTER_LEN samples and released for
  at least FILTER_LEN samples. A Z80 at 20 MHz gives at least about 10 samples for each (the fetch-to-refresh
  gap); one record every three core cycles is the decoder's bound, about thirty times the fastest Z80's rate.
* Latency: a bus cycle with trailing-edge cycle *e* is output by the decoder in cycle *e+1*, by the filter in
  cycle *e+2*, and written into the FIFO in that cycle: it is in the FIFO (FIFO_COUNT counts it) from cycle
  *e+3*, 3 cycles after the filtered trailing edge (target: at most 8). From the pins: the first pin sample with
  the strobe released at *p* gives *e* = *p* + FILTER_LEN + 2. A state change in cycle *c* is in the FIFO from
  *c+3*, or *c+4* when it waited for a bus record. A record written in cycle *u* into an empty FIFO with an
  empty buffer is read in *u+1* and on TVALID from cycle *u+3* (a bus cycle: *e+5*).
* Stream: a read is issued in every cycle with no write while the FIFO holds a record and the buffer has room,
  so with TREADY high the stream sends one beat per core cycle; a beat cycle is lost only when records are
  written in two consecutive cycles just when a read is due (a bus record and a state record that waited for
  it).

Properties
==========

Concurrent SVA at the end of each module (run in every Verilator test), and the proof targets:

* Cycle decoder: only the transitions of the state table (IDLE to MEM or IO, MEM or IO to IDLE, holds); exactly
  one bus record per request strobe pair (a record only at a trailing edge, and a trailing edge always gives
  one); a state record never in the same cycle as a bus record; counts saturate, never wrap.
* Records: ``stored`` <= FIFO_DEPTH; no write when ``stored`` = FIFO_DEPTH; a record is dropped exactly when
  ``stored`` = FIFO_DEPTH; ``buf_count + rd_inflight`` <= 2; AXI4-Stream TVALID, TDATA, TLAST held until taken;
  every record written is sent once, in order.
* Filter: STOP_AFTER stores exactly POST_COUNT kept records after the trigger record and then is IDLE; at most
  one trigger per START; nothing kept in IDLE.
* Register file: configuration static while tracing; an enabled window has LOW <= HIGH.

Verification
============

Test-plan cover points (SVA ``cover``): decoder: every cycle type, a wait state, each protocol cause, a state
record delayed by a bus record, a saturated count; filter: each trace mode reaching its end, a trigger with pass
count, an exclude hit; records: a full FIFO with a drop, a beat stalled by TREADY, both buffer entries full.

Unit benches for the front end, the cycle decoder and the filter/trigger against their own models, and one
top-level bench with a Z80 bus-functional model from the manual's timing, an AXI4-Lite master, an AXI4-Stream
sink and a reference model written from this document.
