# Formal proofs

SymbiYosys proofs of the key control properties of the monitor (glitch filter, edge qualifier, pin front end,
strobe sampler, skew aligner, capture ring), of the shared AXI4-Lite slave port, and of the companion blocks (the
signature analyzer's gate control, LFSR bank and signature path; the period and duty meter's divider engine,
round-robin arbiter, shared squarer and the stream's chunk buffer; the replay sequencer's timing generator,
vector memory and sequencer; the bus-cycle decoder's cycle decoder, filter and records FIFO; the ROM reader's
sequencer and packer),
following "Proofs in SymbiYosys: prove mode and PDR" (sections "Prove Mode in SymbiYosys", "Engines That Find
Helpers Themselves", "When the Step Will Not Pass") and "Properties and verdicts" (section "Verdicts").

## Running

    make formal                         # from the repository root, FORMAL_JOBS (4) tasks at a time
    make -C formal -j4 BUILD=/abs/dir   # the same, work folders under /abs/dir

`all` (the default) runs every task of every `*.sby` file (in parallel under `make -j`), prints one line per task (unit,
task, mode, status, winning engine, k-induction depth, seconds) and fails on any FAIL or ERROR, and on any
UNKNOWN or TIMEOUT that `bounded.txt` does not list as bounded with its reason. At present every prove task closes,
so `bounded.txt` lists none. The whole run took about 3 minutes of wall time in `.ci/run` (FORMAL_JOBS 4, 8 cores).

## Method

- Each unit has a wrapper `<unit>_props.sv` that instantiates the unit scaled down, keeps a small reference of the
  specification's behaviour, and checks the unit with immediate assertions on registered previous values (Yosys
  takes neither `|->` nor `##`). The unit files are read with `SYNTHESIS` defined, so only the wrapper's checks
  are in the model. Their concurrent SVA versions belong at the end of each unit, where Verilator runs them.
- Assumptions are on the environment only: reset in step 0 (the wrapper's one initial value marks that step),
  legal configuration (MIN_PERIOD and MAX_PERIOD in 2..MAX_PERIOD, PRE_TRIG at most DEPTH-1), configuration and
  start pattern static while armed, armed only from the cycle after a run start (sampler), and for the aligner
  at most one bus cycle per side every 2 x FILTER_LEN core cycles within a run, the specification's rate
  argument. The pin front end and strobe sampler proofs show that rate at their outputs.
- Signature analyzer gate and result path: reset in step 0, MAX_GATE not zero, never RUN_SINGLE and RUN_CONT
  together (the register file refuses that write), configuration static while running, a selected channel that
  exists; the LFSR bank: reset only. Meter divider engine: reset in step 0, a start only while free or in the
  done cycle, with Q in 1..QUO_W, and never a start and an abort in the same cycle (the divider's start pulse
  is the engine's abort and blocks its start). The meter arbiter and FIFO: reset only; requests, ready and
  clear are free, and the FIFO gets pushes while full and pops while empty so that the proof shows it ignores
  them. The meter squarer: reset in step 0, each channel offers at most once per SPACING = 2 x FILTER_LEN cycles
  (the rate the glitch filter's proof gives) and never in a START cycle (a channel takes no period then); the
  entries, the clear and the watched channel are free.
- Every prove task runs `smtbmc yices` (k-induction, with the helper invariants marked `h_`) and `abc pdr` in
  parallel; SymbiYosys stops at the first conclusive answer, so the table names the engine that won. UNKNOWN is
  neither a pass nor a fail. The helpers were added one at a time from the induction step trace.
- Cover tasks show that the depths reach the behaviour the properties talk about (accept, violation, timeout,
  loss either way, a full leading FIFO, a drain after the loss, a full ring, an overflow stop, and so on).

## Properties

| unit | property | tasks | status |
|---|---|---|---|
| glitch filter | level changes only after FILTER_LEN equal samples (`p_change_needs_full_run`) | `prove_len2/3/8` | proven |
| glitch filter | FILTER_LEN equal samples are always taken (`p_full_run_taken`) | `prove_len2/3/8` | proven |
| edge qualifier | no cycle for a period outside [MIN, MAX]; accept exactly per the state table | `prove`, `prove_max4096` | proven |
| edge qualifier | two accepted edges at least MIN apart (`p_accept_gap`) | `prove`, `prove_max4096` | proven |
| edge qualifier | timeout exactly when the counter reaches MAX without an edge (`p_timeout_exact`) | `prove`, `prove_max4096` | proven |
| edge qualifier | violation exactly per the table; pulses exclusive; none unarmed or in the arm cycle | `prove`, `prove_max4096` | proven |
| edge qualifier | violation count: zero after reset and the arm cycle; after a clear pulse outside the arm cycle, the violation of the clear's own cycle (counted after the clear); otherwise one more per violation, saturating at 16'hFFFF (`p_viol_count_clear`, `p_viol_count_step`) | `prove`, `prove_max4096` | proven |
| pin front end | accepted cycles at least 2 x FILTER_LEN apart (`p_accept_rate`) | `prove_len2/3` | proven |
| strobe sampler | within a run, bus cycles at least 2 x FILTER_LEN apart (`p_valid_rate`); none unarmed | `prove` | proven |
| skew aligner | skew is count_A - count_B; `o_lost` follows the skew rule | `control_skew1..7` | proven |
| skew aligner | \|count_A - count_B\| <= MAX_SKEW while aligned (helper: occupancy difference = skew) | `control_skew1..7` | proven |
| skew aligner | FIFOs never overflow: every push is stored, also after the loss | `control_skew1..7` | proven |
| skew aligner | pair whenever both sides wait while aligned; after the loss A first, else B | `control_skew1..7` | proven |
| skew aligner | no pair from a pop after the loss; those entries are single-side and marked lost | `control_skew1..7` | proven |
| skew aligner | lost stays set until the next run start; `o_lost_event` is its first cycle | `control_skew1..7` | proven |
| skew aligner | every entry carries its side's own cycle number, in order; pairs join equal numbers | `index_skew2/4` | proven |
| skew aligner | entry n of a side carries that side's cycle n (data and VIOL), for any n | `data_skew2/4` | proven |
| capture ring | no write reaches an unread slot: pre-trigger records stay intact | `prove_depth4/8` | proven |
| capture ring | writes in ring order; every pre-trigger record written; reads unread slots oldest first | `prove_depth4/8` | proven |
| capture ring | SRAM port shared (no write with a read grant); `o_rd_avail` = unread records exist | `prove_depth4/8` | proven |
| sig gate | only the legal transitions; state, continuous flag, gate, open, close and length as the spec's table | `control_w4/w6` | proven |
| sig gate | no completed gate without a START that opened it, then a STOP; an open needs a START | `control_w4/w6` | proven |
| sig gate | GATE_TIMEOUT exactly MAX_GATE cycles after the open with no STOP, never missed; close and timeout exclusive | `control_w4/w6` | proven |
| sig gate | clock decisions: taken edge, CLOCK_FAST edge and the clock count exactly as specified | `clock_w4/w6` | proven |
| sig LFSR bank | every channel's register equals a bitwise reference LFSR (x^16 + x^12 + x^9 + x^7 + 1) fed the same clear, shift and data (`p_lfsr_equals_reference`) | `prove_ch1/2/32` | proven |
| sig result path | signature, clock count, gate length and gate count change only after a gate a START opened and a STOP closed | `prove_ch1/2` | proven |
| sig result path | a completed gate reports the LFSR, count and length of its closing cycle and one more gate (CLEAR first: gate 1); a timeout reports nothing; GATE_DONE and GATE_TIMEOUT events follow close and timeout | `prove_ch1/2` | proven |
| meter divider engine | at done without overflow, dividend = quotient x divisor + remainder and remainder < divisor (`p_division_identity`, `p_remainder_below_divisor`) | `prove_w4/w5/w6/d8q4/d4q8` | proven |
| meter divider engine | overflow exactly when dividend >= divisor x 2^Q (zero divisor included), then quotient 2^Q - 1; quotient zero above bit Q-1 | `prove_w4/w5/w6/d8q4/d4q8` | proven |
| meter divider engine | busy from the edge after a start until done or abort; done exactly in cycle start + 2 x (Q + 1) (`p_done_timing`) | `prove_w4/w5/w6/d8q4/d4q8` | proven |
| meter arbiter | the grant is the specified round robin: first requester from last+1, last = CHANNELS-1 after reset and clear (`p_grant_round_robin`) | `prove_ch1/2/3/4/8` | proven |
| meter arbiter | one-hot or zero, only to a requester, only when ready and not clearing, always when ready with a request | `prove_ch1/2/3/4/8` | proven |
| meter arbiter | no starvation: a channel that keeps requesting sees at most CHANNELS-1 grants to others, so it is granted by the CHANNELS-th grant (`p_no_starvation`) | `prove_ch1/2/3/4/8` | proven |
| meter squarer | no entry lost: an offer finds its channel's hold empty or being granted (`p_no_loss`) | `prove_n1_s4/n2_s4/n3_s4/n4_s4/n8_s8/n8_s16` | proven |
| meter squarer | every entry comes back once, to its own channel, unchanged, SQ_LATENCY cycles after its grant (`p_back_unchanged`); nothing comes back that was not offered, so none is squared twice (`p_back_offered`); one-hot, none in a START cycle | `prove_n1_s4/n2_s4/n3_s4/n4_s4/n8_s8/n8_s16` | proven |
| meter squarer | every full hold is granted within N-1 cycles of waiting (`p_wait_bound`, `p_granted_at_bound`, `p_grant_in_time`) | `prove_n1_s4/n2_s4/n3_s4/n4_s4/n8_s8/n8_s16` | proven |
| meter FIFO (the stream's chunk buffer) | never overflows: occupancy within DEPTH and equal to the specified queue's count; full and empty follow the count | `prove_depth2/4/8/16` | proven |
| meter FIFO | no write taken when full: count stays DEPTH (DEPTH-1 with a pop) and the head is kept (`p_full_push_ignored`) | `prove_depth2/4/8/16` | proven |
| meter FIFO | data order: while not empty the head is the oldest entry not yet popped (`p_head_oldest`) | `prove_depth2/4/8/16` | proven |
| slave port | every accepted write and read gets exactly one response, in order per channel, with its own payload and answer; accepted and answered never differ by more than one | `prove_a2d8/a8d32` | proven |
| slave port | no ready while its holding register is full or a response of its channel waits; a response holds unchanged until taken; SLVERR read data zero | `prove_a2d8/a8d32` | proven |
| replay timing | every period exactly PERIOD cycles (phase against a reference counter, wrap only after PERIOD-1); pins follow the NRZ/RZ/R1 table; released after an abort, a reset in operation and while inactive | `prove_w8/w32` | proven |
| replay vector memory | every SRAM write is the reference's pending vector at its pointer, below DEPTH (the load never writes past DEPTH-1); TREADY, LOAD_ERROR, LOAD_OVERFLOW and the drain as the reference; one port user per cycle | `prove_d4/d8` | proven |
| replay sequencer with timing | timing active exactly in PLAY, a period end every PERIOD cycles through instruction, repeat, pass and wait boundaries; each current slot the reference successor of the one before (the prefetch never plays out of order); pins released with the state IDLE in the cycle after STOP or a fail stop, and outside PLAY | `prove_s2/s3` | proven |
| busdec cycle decoder | state as the specification's table (MEM and IO never change into each other); a bus record at the edge after every trailing edge and only then; strobe pairs opened minus records = a cycle open (one record per strobe pair); type, address, data, T-states and waits as specified | `prove` | proven |
| busdec filter | trace state, trigger and match count as the reference; nothing kept while IDLE; STOP_AFTER keeps exactly POST_COUNT records after the trigger record | `prove` | proven |
| busdec records | stored within DEPTH and equal to the reference count; no macro write while full; a record written exactly when offered with room, dropped exactly when full; DROPPED_COUNT; a stalled beat held | `prove_depth4/8/256` | proven |
| romread sequencer | every phase exactly its programmed cycles, each read T_SETUP + T_ACCESS + T_RECOVER, READS reads per address; CE/OE never low outside a read; address stable while OE is low (pulsed) and in every ACCESS cycle | `prove_d8/d16` | proven |
| romread packer | beats carry the next words in order with TKEEP and TLAST as specified; words in = words out + held, all out at stream done (none lost or repeated); no beat into a full FIFO; an offered beat held until taken | `prove_d8/d16` | proven |

Scaling: WIDTH 1 or 2, MAX_PERIOD 15 (and the full 4096 for the qualifier), FILTER_LEN 2 for the aligner's rate
(the fastest legal rate, so it covers every FILTER_LEN), DEPTH 4 and 8. PERIOD_W, COUNT_W and SKEW_W are the
package's. Signature analyzer: GATE_W 4 and 6 for the gate, CHANNELS 1, 2 and 32 for the LFSR bank,
CHANNELS 1 and 2 with GATE_W 4 for the result path; MIN_CLOCK_W and SIG_W are the package's. Meter: the divider
engine at DIVISOR_W x QUO_W = 4 x 4, 5 x 5, 6 x 6, 8 x 4 and 4 x 8 (the block uses 48 x 48), every Q from 1 to
QUO_W; the arbiter at CHANNELS 1, 2, 3, 4 and 8 (8 is the block's maximum, 3 a non-power of two); the FIFO at
WIDTH 2 and DEPTH 2, 4, 8 and 16 (the block uses it at WIDTH 128, DEPTH 2 as the stream's chunk buffer); the
squarer at its full widths (the 68-bit entry, the 24-bit squarer) with N channels in the group and SPACING:
1, 2, 3 and 4 at SPACING 4 (FILTER_LEN 2, the tightest rate; 1 and 3 are the partial groups of 5 and 3
channels), 8 at SPACING 8 and 16 (FILTER_LEN 4 and 8 with eight channels in one group). Slave port: ADDR_W x
DATA_W 2 x 8 and 8 x 32. Replay: WIDTH 8 and 32 for the timing generator, DEPTH 4 and 8 for the vector memory,
SEQ_LEN 2 and 3 with DEPTH 4 for the sequencer (COUNT, SEQ_REPEAT, PERIOD at full width; the block uses DEPTH 256,
SEQ_LEN 16). Bus-cycle decoder: the cycle decoder and the filter at their full widths (no parameters), the
records FIFO at DEPTH 4, 8 and 256 (on the project's macro model). ROM reader: ADDR_W 11 and DATA_W 8 and 16 for
the sequencer (every timing field, SAMPLES and READS over their full ranges), the packer at DATA_W 8 and 16 with
the package's FIFO depth of 4.

## Results

Last run of `make formal` (in `.ci/run`, four tasks at a time; wall-clock seconds per task, two engines in
parallel per prove task):

| unit | task | mode | status | engine that won | k (depth) | s |
|---|---|---|---|---|---|---|
| busdec_cycle | cover | cover | PASS | smtbmc yices | 12 | 1 |
| busdec_cycle | prove | prove | PASS | smtbmc yices k-ind | 4 | 1 |
| busdec_filter | cover | cover | PASS | smtbmc yices | 12 | 1 |
| busdec_filter | prove | prove | PASS | smtbmc yices k-ind | 8 | 2 |
| busdec_records | cover_depth4 | cover | PASS | smtbmc yices | 20 | 1 |
| busdec_records | prove_depth256 | prove | PASS | smtbmc yices k-ind | 4 | 2 |
| busdec_records | prove_depth4 | prove | PASS | smtbmc yices k-ind | 4 | 2 |
| busdec_records | prove_depth8 | prove | PASS | smtbmc yices k-ind | 4 | 2 |
| km_axil_slave | cover_a2d8 | cover | PASS | smtbmc yices | 12 | 1 |
| km_axil_slave | prove_a2d8 | prove | PASS | smtbmc yices k-ind | 2 | 1 |
| km_axil_slave | prove_a8d32 | prove | PASS | smtbmc yices k-ind | 2 | 1 |
| km_capture_ctrl | cover_depth4 | cover | PASS | smtbmc yices | 16 | 1 |
| km_capture_ctrl | prove_depth4 | prove | PASS | smtbmc yices k-ind | 4 | 1 |
| km_capture_ctrl | prove_depth8 | prove | PASS | smtbmc yices k-ind | 4 | 2 |
| km_edge_qualifier | cover | cover | PASS | smtbmc yices | 24 | 0 |
| km_edge_qualifier | prove | prove | PASS | smtbmc yices k-ind | 8 | 0 |
| km_edge_qualifier | prove_max4096 | prove | PASS | smtbmc yices k-ind | 8 | 1 |
| km_glitch_filter | cover_len3 | cover | PASS | smtbmc yices | 12 | 0 |
| km_glitch_filter | prove_len2 | prove | PASS | smtbmc yices k-ind | 4 | 0 |
| km_glitch_filter | prove_len3 | prove | PASS | smtbmc yices k-ind | 5 | 0 |
| km_glitch_filter | prove_len8 | prove | PASS | smtbmc yices k-ind | 10 | 0 |
| km_pin_frontend | cover_len2 | cover | PASS | smtbmc yices | 20 | 0 |
| km_pin_frontend | prove_len2 | prove | PASS | smtbmc yices k-ind | 8 | 1 |
| km_pin_frontend | prove_len3 | prove | PASS | smtbmc yices k-ind | 8 | 1 |
| km_skew_aligner | control_skew1 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew2 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew3 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew4 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew5 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew6 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew7 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | cover_skew2 | cover | PASS | smtbmc yices | 24 | 6 |
| km_skew_aligner | cover_skew4 | cover | PASS | smtbmc yices | 24 | 41 |
| km_skew_aligner | data_skew2 | prove | PASS | smtbmc yices k-ind | 6 | 7 |
| km_skew_aligner | data_skew4 | prove | PASS | smtbmc yices k-ind | 6 | 10 |
| km_skew_aligner | index_skew2 | prove | PASS | smtbmc yices k-ind | 6 | 2 |
| km_skew_aligner | index_skew4 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_strobe_sampler | cover | cover | PASS | smtbmc yices | 24 | 0 |
| km_strobe_sampler | prove | prove | PASS | smtbmc yices k-ind | 20 | 1 |
| meter_arbiter | cover_ch4 | cover | PASS | smtbmc yices | 12 | 0 |
| meter_arbiter | prove_ch1 | prove | PASS | smtbmc yices k-ind | 2 | 0 |
| meter_arbiter | prove_ch2 | prove | PASS | smtbmc yices k-ind | 2 | 1 |
| meter_arbiter | prove_ch3 | prove | PASS | smtbmc yices k-ind | 2 | 1 |
| meter_arbiter | prove_ch4 | prove | PASS | smtbmc yices k-ind | 2 | 1 |
| meter_arbiter | prove_ch8 | prove | PASS | smtbmc yices k-ind | 2 | 3 |
| meter_divider | cover_w4 | cover | PASS | smtbmc yices | 24 | 1 |
| meter_divider | prove_d4q8 | prove | PASS | smtbmc yices k-ind | 2 | 18 |
| meter_divider | prove_d8q4 | prove | PASS | smtbmc yices k-ind | 2 | 15 |
| meter_divider | prove_w4 | prove | PASS | smtbmc yices k-ind | 2 | 2 |
| meter_divider | prove_w5 | prove | PASS | smtbmc yices k-ind | 2 | 7 |
| meter_divider | prove_w6 | prove | PASS | smtbmc yices k-ind | 2 | 64 |
| meter_fifo | cover_depth4 | cover | PASS | smtbmc yices | 16 | 0 |
| meter_fifo | prove_depth16 | prove | PASS | smtbmc yices k-ind | 2 | 6 |
| meter_fifo | prove_depth2 | prove | PASS | smtbmc yices k-ind | 2 | 0 |
| meter_fifo | prove_depth4 | prove | PASS | smtbmc yices k-ind | 2 | 1 |
| meter_fifo | prove_depth8 | prove | PASS | smtbmc yices k-ind | 2 | 1 |
| meter_square | cover_n4_s4 | cover | PASS | smtbmc yices | 16 | 4 |
| meter_square | prove_n1_s4 | prove | PASS | smtbmc yices k-ind | 4 | 2 |
| meter_square | prove_n2_s4 | prove | PASS | smtbmc yices k-ind | 4 | 2 |
| meter_square | prove_n3_s4 | prove | PASS | smtbmc yices k-ind | 4 | 4 |
| meter_square | prove_n4_s4 | prove | PASS | smtbmc yices k-ind | 4 | 7 |
| meter_square | prove_n8_s16 | prove | PASS | smtbmc yices k-ind | 4 | 26 |
| meter_square | prove_n8_s8 | prove | PASS | smtbmc yices k-ind | 4 | 25 |
| replay_seq | cover_s2 | cover | PASS | smtbmc bitwuzla | 24 | 18 |
| replay_seq | prove_s2 | prove | PASS | smtbmc bitwuzla k-ind | 2 | 19 |
| replay_seq | prove_s3 | prove | PASS | smtbmc bitwuzla k-ind | 2 | 37 |
| replay_timing | cover_w8 | cover | PASS | smtbmc yices | 24 | 1 |
| replay_timing | prove_w32 | prove | PASS | smtbmc yices k-ind | 2 | 2 |
| replay_timing | prove_w8 | prove | PASS | smtbmc yices k-ind | 2 | 2 |
| replay_vecmem | cover_d4 | cover | PASS | smtbmc yices | 40 | 2 |
| replay_vecmem | prove_d4 | prove | PASS | smtbmc yices k-ind | 2 | 3 |
| replay_vecmem | prove_d8 | prove | PASS | smtbmc yices k-ind | 2 | 7 |
| romread_pack | cover_d8 | cover | PASS | smtbmc yices | 30 | 2 |
| romread_pack | prove_d16 | prove | PASS | smtbmc yices k-ind | 4 | 12 |
| romread_pack | prove_d8 | prove | PASS | smtbmc yices k-ind | 4 | 40 |
| romread_seq | cover_d8 | cover | PASS | smtbmc yices | 40 | 7 |
| romread_seq | prove_d16 | prove | PASS | smtbmc yices k-ind | 4 | 6 |
| romread_seq | prove_d8 | prove | PASS | smtbmc yices k-ind | 4 | 5 |
| sig_gate | clock_w4 | prove | PASS | abc pdr | - | 5 |
| sig_gate | clock_w6 | prove | PASS | abc pdr | - | 20 |
| sig_gate | control_w4 | prove | PASS | smtbmc yices k-ind | 4 | 1 |
| sig_gate | control_w6 | prove | PASS | smtbmc yices k-ind | 4 | 1 |
| sig_gate | cover_w4 | cover | PASS | smtbmc yices | 24 | 1 |
| sig_lfsr | cover_ch2 | cover | PASS | smtbmc yices | 24 | 0 |
| sig_lfsr | prove_ch1 | prove | PASS | smtbmc yices k-ind | 2 | 0 |
| sig_lfsr | prove_ch2 | prove | PASS | smtbmc yices k-ind | 2 | 0 |
| sig_lfsr | prove_ch32 | prove | PASS | smtbmc yices k-ind | 2 | 4 |
| sig_result | cover_ch2 | cover | PASS | smtbmc yices | 20 | 1 |
| sig_result | prove_ch1 | prove | PASS | smtbmc yices k-ind | 4 | 1 |
| sig_result | prove_ch2 | prove | PASS | smtbmc yices k-ind | 4 | 1 |

"k-ind" is smtbmc k-induction with the helpers at depth k; for cover tasks the depth is the BMC depth searched
(every cover was reached within it; the step each one needs is in the task's log). Whole run (90 tasks, all
PASS, `make formal` exit 0): about 3 minutes of wall time at four tasks at a time, 488 s summed over the tasks. Both kinds of
winner appear: the engine that did not answer first was stopped. Where both engines close fast, which one answers
first varies from run to run.

## Helpers and what is not proven

- Edge qualifier: without the `h_` helpers k-induction ends UNKNOWN (step trace starts with the unit's state
  and the reference apart) and abc pdr proves `prove` alone but had no answer on `prove_max4096` within its 300 s
  (rerun with the violation count properties in); with the state and counter mapping k-induction closes both.
  The violation count properties need no helper of their own. The prove tasks run at depth 8 so that the base
  case reaches a clear pulse in a violation's cycle (`c_clear_with_viol`, with violations counted before it, step 6;
  `c_count_one_after_clear`, step 7). A planted fault on a copy, the clear winning over that cycle's violation,
  fails `p_viol_count_clear` in the base case of both prove tasks (step 5) and leaves `c_count_one_after_clear`
  unreached; `a_viol_count_clear` stops the unit bench on it. The saturating step is proven, but no cover reaches
  it: it needs 65,535 violations, beyond any BMC depth here (the unit bench's saturate test reaches it). A planted
  fault that drops the saturation leaves `prove` undecided (the step fails, abc pdr had no answer after 200 s), so
  the base case alone would not show it. The qualifier's rows of the results table are from a run of its tasks
  alone (`make -C formal JOBS=km_edge_qualifier`), not from a whole run.
- Skew aligner: the step traces started from both FIFOs full after the loss, then from A holding MAX_SKEW+1
  and B nearly full; `h_occ_a_lead_bound` (A never holds more than MAX_SKEW+1) and `h_occ_total` (both
  together at most MAX_SKEW+2) close it. Without the rate assumption abc pdr finds a real B overflow after a
  loss in six steps, so the FIFO bound depends on that rate; the pin front end and strobe sampler proofs give
  it, unit by unit.
- Data: the watched cycle number is an arbitrary constant; the helpers place that entry in its FIFO slot.
  Without them abc pdr alone did not close within 300 s.
- Capture ring: `h_unread_range` and `h_ring` (the unread slots are the run from the read pointer, ending at the
  write pointer). At DEPTH = 256 neither engine closes within 300 s, so that size is not in the table.
- Sig gate: the clock tasks (`clock_w4/w6`) rely on abc pdr alone: k-induction's step fails at depth 4 with
  the present helpers (`h_count_le_len` among them), so their PASS is abc pdr's. In the last run abc pdr won
  `control_w4` and k-induction `control_w6`.
- Sig result path: the proof covers the gate-to-result path (signature, clock count, gate length, gate count,
  the two gate events), not the MISMATCH and UNSTABLE masks, the fast-clock count, the previous-signature flag
  or the selected-channel read-out.
- Meter divider engine: the first step traces started from an illegal Q (`h_ref_steps`), from a dividend
  inconsistent with the stored operands (`h_ref_dividend`), and from a quotient left over in the check step
  (`h_check_operands` includes `quo_r == 0`). With those and the step, shift and remainder mapping (`h_bits`,
  `h_rem_below`, `h_identity`: quotient so far x divisor + remainder = the dividend bits shifted in)
  k-induction closes at depth 2. The multiply in the identity sets the cost: 4 x 4 in 1 s, 6 x 6 in 74 s;
  7 x 7 (depth 2) was stopped unfinished after 300 s and 8 x 8 (depth 4) timed out at 300 s, abc pdr giving no
  answer in either, so those sizes are not in the table. The engine is proven at reduced widths only, not at
  the block's 48 x 48; the widths 4, 6 and 8 of the divisor split the trial subtract as 48 does (low half one
  bit wider than the high half), 5 splits it evenly. The proof is of the engine alone, not of
  `meter_divider`'s operand selection, sequencing or result registers (their widths are the package's and
  cannot be scaled).
- Meter arbiter: `h_last` (the pointer matches the reference) and `h_passed_ahead` (a waiting channel's passed
  grants plus the channels still ahead of it in the scan are at most CHANNELS-1) make no starvation inductive.
  The grant count is reset by clear, as START also clears the channels' slots; a channel whose request drops
  starts counting again.
- Meter squarer: one entry of an arbitrary channel, offered at an arbitrary cycle, is watched; `h_watch_hold`,
  `h_watch_op` and `h_watch_tag` place it (hold, operand register, the stage beside the multiplier that its
  time since the grant names), `h_outstanding` equates each channel's count of entries offered and not yet back
  with its hold and its stage valids, `h_held_age` ties a hold's wait to the channel's time since its offer, and
  `h_wait_ahead` (a hold's wait plus the channels still ahead of it in the scan is at most N-1) closes the grant
  bound. The multiplier's product is not a property here: the square's value is checked in simulation only
  (`a_square_exact` in `meter_sq_pipe` and in `meter_square`). Planted faults run on copies (the
  operand register's channel number wrong, the valid pipeline a stage short, a full hold dropped when another
  channel offers) each failed the proof; the last one fails `p_grant_in_time` with the helpers removed, and is
  invisible at N = 2 (with SPACING 4 a channel whose hold is full is then always the one granted).
- Meter FIFO: `h_pointers` and `h_entry` (each live entry sits at the read pointer plus its age). The FIFO
  proof shows that a push while full is ignored; that the record store's fetch never pushes a chunk into a full
  buffer is not proven here (`a_fetch_room` in `meter_result`, in simulation only).
- Meter concurrent SVA: each meter property above has its concurrent form at the end of its unit, where
  Verilator runs it: the engine's `a_division_identity`, `a_overflow_exact`, `a_overflow_saturates`,
  `a_quotient_width`, `a_done_timing` with `a_done_arrives`, and the `a_busy_*`/`a_idle_*` set; the arbiter's
  `a_grant_round_robin`, `a_grant_onehot`, `a_grant_requested`, `a_grant_when_ready`, `a_grant_if_requested`
  and `a_no_starvation`; the squarer's `a_no_loss`, `a_wait_bound`, `a_granted_at_bound`, `a_back_once`,
  `a_back_unchanged` and `a_back_in_time`; the FIFO's `a_count_bounded`, `a_full_push_ignored`,
  `a_full_push_pop_ignored`, `a_count_matches` and `a_head_oldest`. The FIFO's full and empty flags following
  the count (two assignments in the unit) have no assertion of their own.
- Slave port: `h_w_held`, `h_w_data`, `h_aw_addr`, `h_aw_held` added one at a time from the step traces;
  without them k-induction fails its step at depth 4 on `p_wready_room` and abc pdr proves the 8 x 32 task alone.
  The read side needs none. Reset is free after step 0.
- Replay: assumptions are reset in step 0 (free later for the timing and memory units), a legal timing set and
  table held from RUN to the end of the run, RUN only while IDLE, read-back and load addresses below DEPTH set only
  while not busy. The sequencer tasks use `smtbmc bitwuzla` with abc pdr (yices did not finish the induction step
  in 120 s); its 23 helpers (the prefetch queue holds the current slot's successors in order, the walker one slot
  beyond) were partly added in groups. Not proven: the period stamp, strobe flags, compare, records, register
  file, reset in operation for the sequencer, the trigger filter's timing, and the shipped DEPTH 256 / SEQ_LEN 16.
- Bus-cycle decoder: reset in step 0 only; for the filter the register file's guarantees (MODE never 3, START
  never with STOP, configuration static while tracing). The filter task runs at depth 8: at depth 4 a planted
  POST_COUNT fault needed 5 steps. abc pdr won no task. Not proven: the protocol checks, state records,
  timestamp, prefix flag, the records FIFO's full data order and TDATA content, the window LOW <= HIGH refusal.
- ROM reader: reset in step 0 only; a legal configuration static while not IDLE, START only in IDLE and never with
  ABORT; for the packer, words and bookings only within a run and a booking only with room (what the sequencer,
  sampler and register file do; the units are not proven together). The packer's data integrity is shown with
  words tagged by their index. A planted one-cycle-long SETUP escaped `romread_seq prove_d8` within 150 s (caught
  by BMC at depth 24 without helpers). abc pdr concluded on no task. Not proven: sampler, check unit, register
  file, reset in operation, the start and end overhead.
- Not covered here: comparator, stream readout, registers, monitor control; the signature analyzer's front end
  and register file; the meter's channel, the squarer's arithmetic (`meter_sq_pipe`), frequency product, result
  bank, record store and its fetch schedule, and register file.
