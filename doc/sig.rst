==============================================
kestrel_sig: multi-channel signature analyzer
==============================================

.. contents::
   :local:
   :depth: 2

Overview
========

kestrel_sig is a field-service signature analyzer. A known-good board gives each probed node a 16-bit signature
over a gated window of board clocks; a bad node shows a different one. The block watches CHANNELS data nodes at
once, with one board clock, one START, one STOP and one clock-qualifier input, and reports every channel's
signature, the clock count and the gate length of each window, a MISMATCH mask against programmed reference
signatures and an UNSTABLE mask against the previous window. It is a companion of the compare monitor and is
usable alone; it reuses the monitor's synchronizer and glitch filter.

::

  i_sa_clk, i_sa_start,     +--------------+ clk_edge, qual,       +----------+ o_gate
  i_sa_stop, i_sa_qual ---->| sig_frontend | start_edge, stop_edge | sig_gate |-------------------------> o_gate
  i_sa_data[CHANNELS] ----->| sync, filter |---------------------->| IDLE     |
                            | edge select, |                       | WAIT_ST. | open (clear), take (shift)
                            | delay lines  |                       | OPEN     |-----------+
                            +--------------+                       | HOLD     |           |
                                   | sample_data                   +----------+           v
                                   |                                 ^    | close,  +------------+
                                   +---------------------------------|----|-------->| sig_lfsr   |
                                                                     |    | timeout,| CHANNELS x |
                                   run, stop_run, configuration      |    | fast,   | 16-bit LFSR|
                            +----------+ <---------------------------+    | counts  +------------+
  AXI4-Lite <-------------->| sig_regs |                                  v               | signatures
                            |          | <--- results, events ---- +------------+ <-------+
  o_irq <-------------------|          | ---- refs, enables -----> | sig_result |
                            +----------+                           +------------+

The data path in one line: ``sig_frontend`` turns the board inputs into one-cycle edge pulses and a sampled data
word; ``sig_gate`` decides, per core cycle, whether the gate opens, closes or times out and whether the clock edge
of that cycle is *taken*; ``sig_lfsr`` shifts each channel's sampled bit into its LFSR on every taken edge;
``sig_result`` latches every result of a window in one cycle; ``sig_regs`` is the AXI4-Lite register file.

Everything runs on one clock, ``i_clk``, 400 MHz (2.5 ns). One *sample* is one core cycle. Board signals are
never used as clocks. ``i_rst_n`` is synchronous and active low; every register of the block returns to its
reset value when it is low, whatever the block was doing.

Conventions: "in cycle *t*" means the value a register holds between rising edges *t* and *t+1*, and a
combinational signal's value in that interval; a *pulse* is high for one cycle. ``F(x, t)`` is the glitch filter's
output for input *x* in cycle *t* (the filter's output register). *Running* means gate state WAIT_START or OPEN.

Parameters
==========

============ ======= ===============================================================================
parameter    default meaning, legal range
============ ======= ===============================================================================
CHANNELS     16      data channels (LFSRs), 1..32
FILTER_LEN   3       glitch filter length in samples, 2..8
GATE_W       32      width of the gate-length and clock counters and of MAX_GATE, 4..32
AXIL_ADDR_W  9       AXI4-Lite byte address width, at least 9 (the map is 512 bytes)
============ ======= ===============================================================================

Fixed widths (``sig_pkg``): signature 16 bits, MIN_CLOCK and the edge-distance counter 16 bits, CLOCK_FAST_COUNT
16 bits, GATE_COUNT 32 bits, sample offset 4 bits (signed).

Top-level ports
===============

================================= ===== =====================================================================
port                              dir   meaning
================================= ===== =====================================================================
``i_clk``, ``i_rst_n``            in    core clock; synchronous active-low reset (already synchronized)
``i_sa_clk``                      in    board clock probe, asynchronous
``i_sa_start``, ``i_sa_stop``     in    gate START and STOP probes, asynchronous
``i_sa_qual``                     in    clock qualifier probe, asynchronous
``i_sa_data[CHANNELS-1:0]``       in    data probes, asynchronous
``i_axil_*``, ``o_axil_*``        -     AXI4-Lite slave, 32-bit data, AXIL_ADDR_W address; AxPROT ignored
``o_irq``                         out   level, OR of EVENTS & IRQ_ENABLE
``o_gate``                        out   high while the gate state is OPEN (see `Gate control`_)
================================= ===== =====================================================================

The AXI4-Lite port names are those of the monitor: ``i_axil_aw{valid,addr,prot}``, ``o_axil_awready``,
``i_axil_w{valid,data,strb}``, ``o_axil_wready``, ``o_axil_b{valid,resp}``, ``i_axil_bready``,
``i_axil_ar{valid,addr,prot}``, ``o_axil_arready``, ``o_axil_r{valid,data,resp}``, ``i_axil_rready``.

Front end
=========

``sig_frontend``. Every input passes through ``km_sync_2ff`` and ``km_glitch_filter`` (one instance each, all
CHANNELS + 4 bits, FILTER_LEN samples), exactly as in the monitor: a pin level first captured by the first
synchronizer flop at edge *k* and held through edges *k .. k+FILTER_LEN-1* appears on the filter output from edge
*k+1+FILTER_LEN* on. All inputs have the same latency, so their relative timing is kept, to within one sample
while their delays to the first synchronizer flops differ by less than a sample (the block's constraints bound
each to 500 ps). Same-polarity edges of a filtered signal are at least 2 x FILTER_LEN cycles apart.

Edge select
-----------

A register holds each filtered level of the previous cycle (reset to 0, like the filter, so a probe that is
high through reset gives a rising edge when its filtered level first rises). A *filtered edge* of input *x* in cycle *t* is
``F(x,t) != F(x,t-1)`` and ``F(x,t)`` equal to the active level (1 for rising; 0 when the input's FALLING bit in
INPUT_CFG is set). Clock, START and STOP have their own FALLING bits. With INPUT_CFG.STOP_FROM_START set, the STOP
edge is taken from the filtered START input (with STOP's own polarity) and ``i_sa_stop`` is not used; this is how
START and STOP are put on *the same input*. With the same polarity too, they are *the same input and edge*: the
START and STOP pulses are then always high in the same cycles.

The qualifier is a level: the gate takes a clock edge only when the filtered qualifier, in the cycle of the
filtered clock edge, is at the active level (1, or 0 with QUAL_LOW), unless QUAL_ENABLE is 0 (ignored).

Sample point and delay lines
----------------------------

SAMPLE_OFFSET *d* (INPUT_CFG, signed, -8..+7) places the data sample *d* samples after the filtered clock edge:
the word shifted for a clock edge whose filtered edge is in cycle *e* is ``F(data, e + d)``. Let
``D = max(d, 0)`` and ``N = max(-d, 0)``.

* Control delay line: the clock, START and STOP edge pulses and the filtered qualifier level are delayed by
  ``1 + D`` cycles, all by the same amount, so the order of edges is unchanged and the window rule is the same
  at every offset. ``o_clk_edge(t) = clock edge in cycle t-1-D``, likewise ``o_start_edge``, ``o_stop_edge``,
  and ``o_qual(t) = F(qual, t-1-D)``.
* Data delay line: eight history flops per channel; ``o_sample_data(t) = F(data, t-1-N)``, a word valid in
  every cycle (not only at edges).

So in the cycle where ``o_clk_edge`` is high for a filtered edge in cycle *e*, ``o_sample_data`` is
``F(data, e+d)``. A positive offset costs D cycles of latency on every control path (see `Latency`_). Both lines
always run (reset to 0). Both outputs are registers: the control pulses and qualifier are loaded from the tap D
of cycle *t-1*, the data word from the tap N of cycle *t-1*. SAMPLE_OFFSET is configuration and cannot change
while running.

::

  cycle              e-3   e-2   e-1    e    e+1   e+2         SAMPLE_OFFSET = -2 (N = 2, D = 0)
  F(clk)              0     0     0     1     1     1          filtered edge in cycle e
  F(data)             A     B     C     E     G     H
  o_clk_edge          0     0     0     0     1     0          cycle e+1 = e+1+D
  o_sample_data       .     .     .     A     B     C          F(data, t-3): B = F(data, e-2) in cycle e+1

Front-end ports
---------------

========================== ===== ============ ==========================================================
port                       dir   width        meaning
========================== ===== ============ ==========================================================
``i_sa_clk``               in    1            board clock, asynchronous
``i_sa_start``             in    1            board START, asynchronous
``i_sa_stop``              in    1            board STOP, asynchronous
``i_sa_qual``              in    1            board qualifier, asynchronous
``i_sa_data``              in    CHANNELS     board data, asynchronous
``i_clk_falling``          in    1            clock edge polarity (0 rising)
``i_start_falling``        in    1            START edge polarity
``i_stop_falling``         in    1            STOP edge polarity
``i_stop_from_start``      in    1            STOP edge from the START input
``i_sample_offset``        in    4, signed    *d*, -8..+7
``o_clk_edge``             out   1            pulse, delayed clock edge
``o_start_edge``           out   1            pulse, delayed START edge
``o_stop_edge``            out   1            pulse, delayed STOP edge
``o_qual``                 out   1            delayed filtered qualifier level
``o_sample_data``          out   CHANNELS     sampled data word
========================== ===== ============ ==========================================================

All outputs are registers.

Gate control
============

``sig_gate``. States IDLE, WAIT_START, OPEN, HOLD (encoding in ``sig_pkg``: 0, 1, 2, 3). The mode (single or
continuous) is latched from the RUN command.

::

              RUN_SINGLE / RUN_CONT                START edge
   IDLE ------------------------------> WAIT_START -----------> OPEN --+ STOP edge, continuous, START edge
    ^  ^                                  ^    ^                 | |  |  in the same cycle: close and reopen
    |  |                                  |    +-----------------+ |  |  (OPEN -> OPEN)
    |  |        RUN_SINGLE / RUN_CONT     |  STOP edge or timeout, |<-+
    |  +------ HOLD -----------------------+  continuous            |
    |           ^                                                   |
    |           +---------------------------------------------------+ STOP edge or timeout, single
    +-- STOP_RUN from any state

Legal transitions: IDLE -> IDLE, WAIT_START; WAIT_START -> WAIT_START, OPEN, IDLE; OPEN -> OPEN, WAIT_START,
HOLD, IDLE; HOLD -> HOLD, WAIT_START, IDLE. No other transition occurs.

Decisions
---------

The gate sees the front end's pulses and the command pulses of the register file in the same cycle *t* and
decides combinationally, from its state register ``state``, its counters and those inputs. Let ``start``,
``stop``, ``clk`` be the front-end pulses of cycle *t*, ``len`` the gate-length counter, MAX the MAX_GATE
register, ``cont`` the latched mode.

=================== =========================================================================================
signal (cycle t)    condition (all are 0 in a cycle with STOP_RUN)
=================== =========================================================================================
``open``            (WAIT_START and start) or (OPEN and stop and start and cont)
``close``           OPEN and stop: the gate completes (a *completed gate*)
``timeout``         OPEN and not stop and ``len`` = MAX
``in_window``       (WAIT_START and start) or (OPEN and not stop and ``len`` != MAX)
                    or (OPEN and stop and start and cont)
``accept``          clk and ``since`` >= MIN_CLOCK (the edge-distance rule, below)
``qual_ok``         QUAL_ENABLE = 0, or ``o_qual`` equals the active level
``take``            clk and accept and ``in_window`` and ``qual_ok``: the edge shifts the LFSRs
``fast``            clk and not accept and ``in_window`` and ``qual_ok``: a CLOCK_FAST edge, not taken
=================== =========================================================================================

Next state, in priority order:

1. STOP_RUN: IDLE. An open gate is abandoned: no result, no event.
2. IDLE or HOLD with RUN_SINGLE (RUN_CONT): WAIT_START, ``cont`` <= 0 (1). RUN pulses in WAIT_START or OPEN are
   ignored (the register file refuses them anyway).
3. WAIT_START and start: OPEN.
4. OPEN and ``close``: continuous: OPEN if start in the same cycle (the gate reopens), else WAIT_START; single:
   HOLD.
5. OPEN and ``timeout``: WAIT_START (continuous) or HOLD (single).

A START edge while OPEN is ignored, except in a continuous-mode closing cycle, where it opens the next gate. A STOP
edge while not OPEN is ignored; in particular a STOP in the same cycle as the START that opens the gate does not
close it.

``o_gate`` is ``state == OPEN``: for a gate opened in cycle *o* and closed in cycle *c* it is high in cycles
*o+1 .. c*, that is for the gate length. Across a continuous reopen it stays high.

Window rule
-----------

The window of a gate opened in cycle *o* (the cycle of ``open``) and closed in cycle *c* (the cycle of
``close``) is the half-open interval of cycles **[o, c)**. Cycles are those of the front-end outputs; because all
control pulses are delayed alike, this is the same as comparing filtered edges.

* A clock edge in the same cycle as the START edge that opens the gate **belongs** to the window.
* A clock edge in the same cycle as the STOP edge that closes the gate **does not** belong to it.
* START = STOP, same input and edge (STOP_FROM_START, same polarity): in single mode the first edge after RUN
  opens the gate and the next one closes it, so the window is one period of that signal and the clock edge that
  coincides with the closing edge is not taken. In continuous mode every edge closes the current gate and opens the
  next one in the same cycle: gates are back to back, each one period long, and a clock edge coinciding with an
  edge belongs to the gate it opens. Every clock edge is in exactly one gate.
* A clock edge in a timeout cycle is not in the window (the longest window is MAX_GATE cycles, [o, o+MAX)).

Counters and MAX_GATE
---------------------

``len`` (GATE_W bits): ``open`` loads 1; in an OPEN cycle without ``close`` or ``timeout`` it increments; it
holds otherwise. So in an OPEN cycle *t*, ``len = t - o``, and the *gate length* of a completed gate is
``len`` in its closing cycle, ``c - o`` (1..MAX_GATE).

``count`` (GATE_W bits, the clock count): ``open`` loads ``take`` (0 or 1); in an OPEN cycle without ``close``
or ``timeout`` it adds ``take``; it holds otherwise. In the closing cycle it is the number of taken edges in
[o, c).

GATE_TIMEOUT: a gate opened in cycle *o* with no STOP edge in cycles *o+1 .. o+MAX* has ``timeout`` in cycle
**o + MAX** exactly (when ``len`` = MAX). A STOP edge in cycle *o+MAX* still completes the gate with length MAX.
A timed-out gate produces no signature and changes no result register; the GATE_TIMEOUT event is set.

Clock edge distance (CLOCK_FAST)
--------------------------------

``since`` (16 bits, saturating at 0xFFFF) counts core cycles since the last *accepted* clock edge:

* in a cycle that is not running, or with STOP_RUN: ``since`` <= 0xFFFF (no reference);
* running, ``clk`` and ``accept``: ``since`` <= 1;
* running otherwise: ``since`` <= min(``since`` + 1, 0xFFFF).

The *distance* of a clock edge is ``since`` in its cycle, the number of cycles since the previous accepted edge;
an edge is accepted when its distance is at least MIN_CLOCK. Every clock edge while running is checked, in the
window or not, qualified or not; an accepted edge becomes the new reference, a rejected one does not (ringing that
survives the filter cannot move the next real edge). The first edge after RUN always has distance 0xFFFF and is
accepted. MIN_CLOCK = 0, 1 or any value up to 2 x FILTER_LEN accepts every edge the filter can produce (its reset
value is 0).

"Not taken" means the edge does not shift the LFSRs and is not counted in ``count``. A rejected edge that would
otherwise have been taken (``fast``) sets the CLOCK_FAST event and increments CLOCK_FAST_COUNT (16 bits,
saturating at 0xFFFF, cleared in the RUN cycle and by CMD.CLEAR).

Gate ports
----------

========================== ===== ============ ==========================================================
port                       dir   width        meaning
========================== ===== ============ ==========================================================
``i_clk_edge``             in    1            from the front end
``i_start_edge``           in    1
``i_stop_edge``            in    1
``i_qual``                 in    1
``i_qual_enable``          in    1            INPUT_CFG.QUAL_ENABLE
``i_qual_low``             in    1            INPUT_CFG.QUAL_LOW
``i_min_clock``            in    16           MIN_CLOCK
``i_max_gate``             in    GATE_W       MAX_GATE (1..2^GATE_W-1; static while running)
``i_run_single``           in    1            command pulses from the register file
``i_run_cont``             in    1
``i_stop_run``             in    1
``o_state``                out   2            ``gate_state_e``, the state register
``o_continuous``           out   1            latched mode
``o_gate``                 out   1            state == OPEN (register)
``o_open``                 out   1            pulses of the decision table, combinational
``o_take``                 out   1
``o_close``                out   1
``o_timeout``              out   1
``o_fast``                 out   1
``o_clk_count``            out   GATE_W       ``count`` register
``o_gate_len``             out   GATE_W       ``len`` register
========================== ===== ============ ==========================================================

LFSR bank
=========

``sig_lfsr``: CHANNELS 16-bit registers ``s[15:0]``, reset to 0, polynomial x^16 + x^12 + x^9 + x^7 + 1. With
``b`` the channel's bit of ``o_sample_data`` in the cycle of a taken edge, one shift is::

  fb     = b ^ s[15] ^ s[11] ^ s[8] ^ s[6]
  s_next = { s[14:0], fb }

(the classic form: the data XOR the outputs of stages 7, 9, 12 and 16 feed stage 1; stage *k* is ``s[k-1]``).
Per cycle: ``i_clear`` and ``i_shift`` gives ``{15'b0, b}``; ``i_clear`` alone gives 0; ``i_shift`` alone gives
``s_next``; neither holds. The gate drives ``i_clear`` with ``open`` and ``i_shift`` with ``take``, so the LFSR
is cleared when a gate opens and a clock edge in the opening cycle is its first shift.

The *signature* is ``s[15:0]``, bit 15 most significant; it is shown as four hexadecimal characters, the first
(leftmost) from ``s[15:12]``.

Worked example (check a model against it): from 0, shifting the 20 bits ``1 0 1 1 0 0 1 0 1 1 1 0 0 0 1 1 0 1 0 1``
(first bit first) gives the states 0x0001, 0x0002, 0x0005, 0x000B, 0x0016, 0x002C, 0x0059, 0x00B3, 0x0167,
0x02CF, 0x059E, 0x0B3D, 0x167A, 0x2CF5, 0x59EB, 0xB3D6, 0x67AD, 0xCF5A, 0x9EB4, **0x3D69** (shown "3H69").
Twenty 1s give 0xE733 ("P733"). 256 clocks of bit 3 of a binary counter that starts at 0 give 0x5BE0 ("5CP0").

========================== ===== ==================== ==================================================
port                       dir   width                meaning
========================== ===== ==================== ==================================================
``i_clear``                in    1                    gate opens
``i_shift``                in    1                    taken clock edge
``i_data``                 in    CHANNELS             ``o_sample_data`` of the front end
``o_signature``            out   CHANNELS x 16        the LFSR registers, channel *k* at ``[k]``
========================== ===== ==================== ==================================================

Results
=======

``sig_result``. In the closing cycle *c* of a completed gate (``close``), at the edge that ends it, all results
are latched at once and are visible from cycle *c+1*:

* SIG[k] = channel *k*'s LFSR in cycle *c* (the taken edges of [o, c); the edge of cycle *c* is excluded);
* CLK_COUNT = ``count`` and GATE_LEN = ``len`` of cycle *c*;
* MISMATCH_MASK[k] = CMP_ENABLE[k] and (LFSR[k] != REF[k]);
* UNSTABLE_MASK[k] = PREV_VALID and (LFSR[k] != SIG[k]), i.e. against the previous completed gate, for every
  channel;
* GATE_COUNT + 1 (32 bits, wrapping), PREV_VALID <= 1.

The *previous completed gate* is the one whose results are held, from this run or an earlier one; RUN does not
clear it, so in single mode each RUN compares with the last one (press RUN again, as with the classic
instability light). After reset or CMD.CLEAR there is none (PREV_VALID = 0) and the next completed gate has
UNSTABLE_MASK = 0. A timed-out or abandoned gate changes no result and is not a previous gate.

CMD.CLEAR (a pulse in cycle *t*) sets GATE_COUNT, CLOCK_FAST_COUNT and PREV_VALID to 0 at the end of *t*; it acts
before a completion or fast edge in the same cycle (that completion gives GATE_COUNT = 1 and UNSTABLE_MASK = 0,
that fast edge CLOCK_FAST_COUNT = 1). Results otherwise hold until the next completed gate or reset (0).

Event pulses to the register file, combinational in the cycle of their source:

============== =========================================================================================
event          pulse in cycle *t* when
============== =========================================================================================
GATE_DONE      ``close``
MISMATCH       ``close`` and MISMATCH_MASK (as latched at the end of *t*) is non-zero
UNSTABLE       ``close`` and UNSTABLE_MASK (as latched) is non-zero
GATE_TIMEOUT   ``timeout``
NO_CLOCK       ``close`` and ``count`` = 0 (no taken edge in the window; the gate still completes: SIG = 0)
CLOCK_FAST     ``fast``
============== =========================================================================================

Selected channel display
------------------------

CHANNEL_SELECT (0..CHANNELS-1) picks a channel. SIG_SELECTED is its SIG value; SIG_ASCII is that signature as
four ASCII characters in the field-service set, character *i* (i = 0 leftmost, from ``s[15-4i:12-4i]``) in byte
*i* (bits ``8i+7 .. 8i``), so the register's bytes in address order spell the display. Both follow SIG and
CHANNEL_SELECT with no extra delay: a read whose AR handshake is at the edge where either changes, or later, sees
the new value (for CHANNEL_SELECT that edge is the write's commit edge, see `Register access timing`_).

===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== =====
0     1     2     3     4     5     6     7     8     9     10    11    12    13    14    15
'0'   '1'   '2'   '3'   '4'   '5'   '6'   '7'   '8'   '9'   'A'   'C'   'F'   'H'   'P'   'U'
0x30  0x31  0x32  0x33  0x34  0x35  0x36  0x37  0x38  0x39  0x41  0x43  0x46  0x48  0x50  0x55
===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== =====

Example: signature 0x3D69 shows "3H69"; SIG_ASCII = 0x39364833 ('3' in bits 7:0, 'H' in 15:8, '6' in 23:16,
'9' in 31:24). After reset SIG_ASCII = 0x30303030.

========================== ===== ==================== ==================================================
port                       dir   width                meaning
========================== ===== ==================== ==================================================
``i_close``                in    1                    from the gate, same cycle
``i_timeout``              in    1                    from the gate, same cycle
``i_fast``                 in    1                    from the gate, same cycle
``i_run``                  in    1                    RUN_SINGLE or RUN_CONT pulse (clears the fast count)
``i_clear``                in    1                    CMD.CLEAR pulse
``i_clk_count``            in    GATE_W               gate ``count``
``i_gate_len``             in    GATE_W               gate ``len``
``i_signature``            in    CHANNELS x 16        the LFSR bank
``i_ref_sig``              in    CHANNELS x 16        REF registers
``i_cmp_enable``           in    CHANNELS             CMP_ENABLE
``i_channel_sel``          in    5                    CHANNEL_SELECT (below CHANNELS)
``o_signature``            out   CHANNELS x 16        SIG registers
``o_clk_count``            out   GATE_W               CLK_COUNT
``o_gate_len``             out   GATE_W               GATE_LEN
``o_mismatch``             out   CHANNELS             MISMATCH_MASK
``o_unstable``             out   CHANNELS             UNSTABLE_MASK
``o_gate_count``           out   32                   GATE_COUNT
``o_fast_count``           out   16                   CLOCK_FAST_COUNT
``o_prev_valid``           out   1                    PREV_VALID
``o_sel_signature``        out   16                   SIG_SELECTED
``o_sel_ascii``            out   32                   SIG_ASCII
``o_events``               out   6                    event pulses, bit positions as EVENTS
========================== ===== ==================== ==================================================

Latency
=======

S is the cycle in which the glitch filter's output first shows the STOP edge (``F(stop, S)`` at the active level,
``F(stop, S-1)`` not). D = max(SAMPLE_OFFSET, 0). The window's *last sample* is in cycle **L = S + D**: the
filtered STOP edge itself, or, for a positive offset, the sample point D cycles after it. A positive offset
samples data that the board drives after the clock edge (`Sample point and delay lines`_), so the window's data is
complete only D cycles after the STOP edge; results cannot come before that, and the latency target counts from
L.

==================================================== ===============================================
path                                                 core cycles
==================================================== ===============================================
pin (first sampling edge) to filtered level          1 + FILTER_LEN after that edge
filtered STOP edge to last sample                    D (L = S + D)
filtered edge to front-end pulse                     1 + D (pulse in cycle S+1+D = L+1)
front-end pulse to gate decision (``close``)         0 (same cycle)
``close`` to results, GATE_COUNT, EVENTS, ``o_irq``  1 (in the registers from cycle L+2)
**last sample to results readable**                  **2** (required: at most 4)
==================================================== ===============================================

"Readable" means that the result registers, GATE_COUNT and EVENTS.GATE_DONE (and ``o_irq`` if enabled) hold the
new values from cycle L+2. A read returns a register's value in the cycle that begins at its AR handshake
(*kestrel: shared AXI4-Lite slave port (km_axil_slave)*, section Timing): the first read that returns the new
results is one whose AR handshake is at edge L+2 (ARVALID and ARREADY both high in cycle L+1), and its RVALID
rises at edge L+3; a read whose AR handshake is at edge L+1 or earlier returns the previous results. Per sample
offset:

================================ ====== ====== ====== ====== ====== ====== ====== ======
SAMPLE_OFFSET                    -8..0  +1     +2     +3     +4     +5     +6     +7
================================ ====== ====== ====== ====== ====== ====== ====== ======
last sample L, cycles after S    0      1      2      3      4      5      6      7
results readable, after L        2      2      2      2      2      2      2      2
first AR handshake edge, after L 2      2      2      2      2      2      2      2
RVALID of that read, after L     3      3      3      3      3      3      3      3
results readable, after S        2      3      4      5      6      7      8      9
4-cycle target (from L)          met    met    met    met    met    met    met    met
================================ ====== ====== ====== ====== ====== ====== ====== ======

The control delay line delays every control pulse by exactly the D cycles the sample point needs, so from the
last sample the figure is the same at every offset. The top-level tests measure it on every completed gate (on
``o_irq`` and by polling GATE_COUNT), at every offset.

Other latencies: START edge (filtered, cycle *s*) to ``o_gate`` high: cycle *s+2+D*. GATE_TIMEOUT event: visible
from cycle *o+MAX+1*. CLOCK_FAST event and count: visible the cycle after the ``fast`` cycle. A value visible from
cycle *x* is returned by a read whose AR handshake is at edge *x* or later. Register writes and commands: see
`Register access timing`_.

Throughput: the gate and LFSRs take a clock edge in every cycle if need be; the filter lets through at most one
same-polarity edge every 2 x FILTER_LEN cycles (a board clock up to 66 MHz at FILTER_LEN = 3), and every such
qualified edge inside the window is taken when MIN_CLOCK <= 2 x FILTER_LEN.

Registers
=========

32-bit registers on AXI4-Lite; byte offsets below; the two low address bits are ignored; offsets not in the table,
and every offset from 0x200 on, are unmapped. Access: RO read-only, WO write-only (reads 0), RW always writable, W1C write 1 to clear, CFG read/write
and refused while running (WAIT_START or OPEN).

====== ================= ====== ============== =========================================================
offset name              access reset          fields
====== ================= ====== ============== =========================================================
0x00   ID                RO     0x53410100     "SA", version 1.0
0x04   PARAMS            RO     parameters     5:0 CHANNELS, 11:8 FILTER_LEN, 21:16 GATE_W
0x08   CMD               WO     -              0 RUN_SINGLE, 1 RUN_CONT, 2 STOP_RUN, 3 CLEAR
0x0C   STATUS            RO     0              1:0 state (0 IDLE, 1 WAIT_START, 2 OPEN, 3 HOLD),
                                               2 CONTINUOUS, 3 RUNNING, 4 GATE, 5 PREV_VALID
0x10   EVENTS            W1C    0              0 GATE_DONE, 1 MISMATCH, 2 UNSTABLE, 3 GATE_TIMEOUT,
                                               4 NO_CLOCK, 5 CLOCK_FAST
0x14   IRQ_ENABLE        RW     0              same layout as EVENTS
0x18   CHANNEL_SELECT    RW     0              4:0; legal 0..CHANNELS-1
0x20   INPUT_CFG         CFG    0              0 CLK_FALLING, 1 START_FALLING, 2 STOP_FALLING,
                                               3 STOP_FROM_START, 4 QUAL_ENABLE, 5 QUAL_LOW,
                                               11:8 SAMPLE_OFFSET (signed, -8..+7)
0x24   MIN_CLOCK         CFG    0              15:0, minimum clock edge distance in core cycles
0x28   MAX_GATE          CFG    2^GATE_W-1     GATE_W-1:0; legal 1..2^GATE_W-1
0x2C   CMP_ENABLE        CFG    0              CHANNELS-1:0, reference compare enables
0x40   CLK_COUNT         RO     0              taken clock edges in the last completed gate
0x44   GATE_LEN          RO     0              last completed gate's length, core cycles
0x48   MISMATCH_MASK     RO     0              CHANNELS-1:0
0x4C   UNSTABLE_MASK     RO     0              CHANNELS-1:0
0x50   GATE_COUNT        RO     0              completed gates since reset or CLEAR, wrapping
0x54   CLOCK_FAST_COUNT  RO     0              15:0, fast edges since RUN or CLEAR, saturating
0x58   SIG_ASCII         RO     0x30303030     selected channel's signature, four characters
0x5C   SIG_SELECTED      RO     0              15:0 selected channel's signature
0x100  SIG[k]            RO     0              15:0 channel k's signature, at 0x100 + 4k, k < CHANNELS
0x180  REF[k]            CFG    0              15:0 channel k's reference, at 0x180 + 4k, k < CHANNELS
====== ================= ====== ============== =========================================================

CLK_COUNT, GATE_LEN, MISMATCH_MASK, UNSTABLE_MASK, GATE_COUNT, SIG[k], SIG_SELECTED and SIG_ASCII change together,
at the edge that ends a closing cycle: software that reads GATE_COUNT before and after a group of result reads
knows whether the group belongs to one gate. SIG[k] and REF[k] for k >= CHANNELS are unmapped.

Bits outside a register's fields read 0 and are ignored on write. WSTRB is honoured byte by byte; range checks
use the field value after byte merging. CMD bits act only in written bytes.

CMD. RUN_SINGLE or RUN_CONT starts a run: in the pulse cycle (the *RUN cycle*, the cycle that begins at the CMD
write's commit edge) EVENTS and CLOCK_FAST_COUNT are cleared (an event set in that cycle still wins) and the state
is WAIT_START from the next cycle. STOP_RUN returns to IDLE from any state. CLEAR is described under `Results`_.

EVENTS: each bit is set at the edge that ends the cycle of its event pulse; a set wins over a clear in the same
cycle. A write of 1 to a bit is a clear pulse in the cycle that begins at the write's commit edge, so the bit
reads 0 (and ``o_irq`` drops) from the cycle after that pulse. ``o_irq`` = OR of EVENTS & IRQ_ENABLE,
combinational from those two registers.

AXI4-Lite behaviour (as in the monitor). The register file sits on the project's one AXI4-Lite slave port,
``km_axil_slave``, whose channel rules and fixed latencies are those of *kestrel: shared AXI4-Lite slave port
(km_axil_slave)*, sections Channels and Timing. AW and W are accepted in either order or together; one write and
one read are in flight at most; BVALID and RVALID are held until accepted. The port registers every request
before any decode, so each access takes one cycle more than the handshake that completes it.

Register access timing
----------------------

Edges are numbered as in the port's specification: edge *n* starts cycle *n*, and a handshake at edge *n* is one
whose VALID and READY are both high in cycle *n-1*.

* Write. Let the later of a write's AW and W handshakes be at edge *n* (both at edge *n* when they come
  together). In cycle *n* the port presents the held address, data and strobes, and the register file decides the
  write there: decode, byte merge, range checks, and the running check for CFG writes and RUN on the gate state of
  cycle *n*. A write that passes *commits* at edge *n+1*, its *commit edge*: register fields change at that edge,
  and BVALID rises at it with OKAY. A refused write changes nothing; BVALID rises at edge *n+1* with SLVERR.
* Commands. Each CMD bit of a committed write is a one-cycle pulse in cycle *n+1*, the cycle that begins at the
  commit edge (for RUN_SINGLE and RUN_CONT the RUN cycle; the state is WAIT_START from cycle *n+2*). A 1 written to
  an EVENTS bit is likewise a clear pulse in cycle *n+1*; the bit reads 0 (and ``o_irq`` drops) from cycle *n+2*.
* Read. A read whose AR handshake is at edge *n* returns the register's value in cycle *n* (the cycle between
  edges *n* and *n+1*); RVALID rises at edge *n+1*. The offset is decoded from the port's held address, not from
  the AXI pins.

==================================================== =====================================================
from                                                 to
==================================================== =====================================================
later of AW and W handshakes, edge *n*               write decided in cycle *n*; CFG, RW field changes and
                                                     BVALID rises at edge *n+1* (1 cycle)
later of AW and W handshakes, edge *n*               CMD pulse (RUN_SINGLE, RUN_CONT, STOP_RUN, CLEAR) and
                                                     EVENTS clear pulse in cycle *n+1*
later of AW and W handshakes, edge *n*               state after RUN or STOP_RUN, the cleared EVENTS bit,
                                                     what CLEAR clears: cycle *n+2*
AR handshake, edge *n*                               RVALID at edge *n+1*, with the value of cycle *n*
==================================================== =====================================================

So a read whose AR handshake is at the write's commit edge or later sees a written field (and SIG_SELECTED and
SIG_ASCII after a CHANNEL_SELECT write), and one at edge *n+2* or later sees the effect of a command or an EVENTS
clear. The next write is presented in cycle *n+3* at the earliest (its AW and W wait until this write's BVALID is
taken), so its running check always sees the state that a RUN before it produced.

Register-file ports beyond AXI4-Lite: in ``i_state``, ``i_continuous``, ``i_gate``, ``i_events`` (6) and the
result outputs of ``sig_result``; out the configuration fields (``o_clk_falling``, ``o_start_falling``,
``o_stop_falling``, ``o_stop_from_start``, ``o_qual_enable``, ``o_qual_low``, ``o_sample_offset`` [4],
``o_min_clock`` [16], ``o_max_gate`` [GATE_W], ``o_cmp_enable`` [CHANNELS], ``o_ref_sig`` [CHANNELS x 16],
``o_channel_sel`` [5]), the command pulses ``o_run_single``, ``o_run_cont``, ``o_stop_run``, ``o_clear``, and
``o_irq``.

Bad input
=========

========================================= ===============================================================
input                                     behaviour
========================================= ===============================================================
access to an unmapped offset              SLVERR; read data 0; no effect (includes SIG/REF of k >= CHANNELS)
write to an RO register                   SLVERR; no effect
CFG write while running                   SLVERR; no effect (CMD, EVENTS, IRQ_ENABLE, CHANNEL_SELECT stay
                                          writable)
MAX_GATE field 0                          SLVERR; no effect
CHANNEL_SELECT field >= CHANNELS          SLVERR; no effect
CMD with RUN_SINGLE and RUN_CONT, or a    SLVERR; no effect (the whole CMD write is refused)
RUN bit with STOP_RUN
RUN while running                         SLVERR; no effect (the whole CMD write is refused)
STOP_RUN while IDLE                       OKAY; no effect
START edge while OPEN                     ignored (except the continuous reopen, `Window rule`_)
STOP edge while not OPEN                  ignored
gate open longer than MAX_GATE            GATE_TIMEOUT in cycle o+MAX; no signature; results unchanged
window with no taken clock edge           NO_CLOCK and GATE_DONE; SIG = 0, CLK_COUNT = 0
clock edge closer than MIN_CLOCK          not taken; CLOCK_FAST event and CLOCK_FAST_COUNT (in the window,
                                          qualified); the reference edge is kept
glitch shorter than FILTER_LEN samples    removed by the filter, on every input
reset during operation                    every register returns to its reset value
========================================= ===============================================================

Verification
============

Test-plan cover points (SVA ``cover`` at the end of the unit; ``make coverage`` fails if one is never hit):

============ =====================================================================================================
unit         cover points
============ =====================================================================================================
front end    a clock edge at SAMPLE_OFFSET +7; a clock edge at SAMPLE_OFFSET -8
gate         a close and reopen in one cycle; a timeout; a STOP exactly at MAX_GATE; a fast edge; a clock edge
             taken in the opening cycle
LFSR bank    clear and shift in one cycle
results      MISMATCH, UNSTABLE and NO_CLOCK event pulses
top          ``o_irq`` high the cycle after a close
============ =====================================================================================================

Unit benches for the front end, the gate and the LFSR bank, each against its own model, and a top-level bench
with a board model (data nodes, a ringing clock, glitches of up to FILTER_LEN-1 samples on every input, START
and STOP from its own counter, a faulty-board variant), an AXI4-Lite master and a reference model written from
this document. The targets measured: zero wrong signatures with those glitches, the last-sample-to-results
latency of `Latency`_ on every completed gate, and every clock edge at the filter's bound taken. Proofs
(SymbiYosys, GATE_W and CHANNELS scaled down): no signature without a START then a STOP, the LFSR equal to a
reference LFSR fed the same bits, GATE_TIMEOUT exactly at MAX_GATE, and only the legal state transitions; each
is also concurrent SVA at the end of its module.
