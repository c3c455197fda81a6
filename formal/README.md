# Formal proofs

SymbiYosys proofs of the key control properties of the glitch filter, edge qualifier, pin front end, strobe
sampler, skew aligner and capture ring, following "Proofs in SymbiYosys: prove mode and PDR" (sections "Prove
Mode in SymbiYosys", "Engines That Find Helpers Themselves", "When the Step Will Not Pass") and "Properties and
verdicts" (section "Verdicts").

## Running

    make formal                         # from the repository root; work folders in build/formal/
    make -C formal BUILD=/abs/dir       # the same, work folders under /abs/dir

`all` (the default) runs every task of every `*.sby` file one after the other, prints one line per task (unit,
task, mode, status, winning engine, k-induction depth, seconds) and fails on any FAIL or ERROR, and on any
UNKNOWN or TIMEOUT that `bounded.txt` does not list as bounded with its reason. At present every prove task closes,
so `bounded.txt` lists none. The whole run takes two to three minutes of wall time on two cores.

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

Scaling: WIDTH 1 or 2, MAX_PERIOD 15 (and the full 4096 for the qualifier), FILTER_LEN 2 for the aligner's rate
(the fastest legal rate, so it covers every FILTER_LEN), DEPTH 4 and 8. PERIOD_W, COUNT_W and SKEW_W are the
package's.

## Results

Last run of `make formal` (wall-clock seconds per task, two engines in parallel per prove task):

| unit | task | mode | status | engine that won | k (depth) | s |
|---|---|---|---|---|---|---|
| km_capture_ctrl | prove_depth4 | prove | PASS | smtbmc yices k-ind | 4 | 1 |
| km_capture_ctrl | prove_depth8 | prove | PASS | smtbmc yices k-ind | 4 | 1 |
| km_capture_ctrl | cover_depth4 | cover | PASS | smtbmc yices | 16 | 2 |
| km_edge_qualifier | prove | prove | PASS | smtbmc yices k-ind | 4 | 1 |
| km_edge_qualifier | prove_max4096 | prove | PASS | smtbmc yices k-ind | 4 | 2 |
| km_edge_qualifier | cover | cover | PASS | smtbmc yices | 24 | 2 |
| km_glitch_filter | prove_len2 | prove | PASS | abc pdr | - | 1 |
| km_glitch_filter | prove_len3 | prove | PASS | abc pdr | - | 0 |
| km_glitch_filter | prove_len8 | prove | PASS | smtbmc yices k-ind | 10 | 1 |
| km_glitch_filter | cover_len3 | cover | PASS | smtbmc yices | 12 | 1 |
| km_pin_frontend | prove_len2 | prove | PASS | smtbmc yices k-ind | 8 | 1 |
| km_pin_frontend | prove_len3 | prove | PASS | abc pdr | - | 1 |
| km_pin_frontend | cover_len2 | cover | PASS | smtbmc yices | 20 | 0 |
| km_skew_aligner | control_skew1 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew2 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew3 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew4 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew5 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew6 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | control_skew7 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | index_skew2 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | index_skew4 | prove | PASS | smtbmc yices k-ind | 6 | 1 |
| km_skew_aligner | data_skew2 | prove | PASS | smtbmc yices k-ind | 6 | 5 |
| km_skew_aligner | data_skew4 | prove | PASS | smtbmc yices k-ind | 6 | 7 |
| km_skew_aligner | cover_skew2 | cover | PASS | smtbmc yices | 24 | 6 |
| km_skew_aligner | cover_skew4 | cover | PASS | smtbmc yices | 24 | 38 |
| km_strobe_sampler | prove | prove | PASS | smtbmc yices k-ind | 20 | 0 |
| km_strobe_sampler | cover | cover | PASS | smtbmc yices | 24 | 0 |

"k-ind" is smtbmc k-induction with the helpers at depth k; for cover tasks the depth is the BMC depth searched
(every cover was reached within it; the step each one needs is in the task's log). Whole run: 104 s wall time on
a shared machine. Both kinds of winner appear: the engine that did not answer first was stopped.

## Helpers and what is not proven

- Edge qualifier: without the `h_` helpers k-induction ends UNKNOWN (step trace starts with the unit's state
  and the reference apart) and abc pdr proves it alone; with the state and counter mapping k-induction closes.
- Skew aligner: the step traces started from both FIFOs full after the loss, then from A holding MAX_SKEW+1
  and B nearly full; `h_occ_a_lead_bound` (A never holds more than MAX_SKEW+1) and `h_occ_total` (both
  together at most MAX_SKEW+2) close it. Without the rate assumption abc pdr finds a real B overflow after a
  loss in six steps, so the FIFO bound depends on that rate; the pin front end and strobe sampler proofs give
  it, unit by unit.
- Data: the watched cycle number is an arbitrary constant; the helpers place that entry in its FIFO slot.
  Without them abc pdr alone did not close within 300 s.
- Capture ring: `h_unread_range` and `h_ring` (the unread slots are the run from the read pointer, ending at the
  write pointer). At DEPTH = 256 neither engine closes within 300 s, so that size is not in the table.
- Not covered here: comparator, stream readout, registers, monitor control.
