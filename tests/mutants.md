# Mutants: planted one-line RTL faults

**These are deliberate test bugs, not product code.** Each row is one fault in one line of the monitor's RTL. It
is applied to a copy of `rtl/` and `tb/` in `$(BUILD)/mutants/<id>/`; the repository's RTL is never changed, and
no mutant is a switch in the product. The list the run reads is `tests/cases/mutants.tsv` (tab-separated: id,
file, line, old text, new text, bench, test names, waiver reason if any); `tests/mutants.sh` is the runner.

The companion blocks have lists and tables of their own, drawn and run the same way: for block `<block>` the list
is `tests/cases/mutants_<block>.tsv` and its table `tests/mutants_<block>.md` (`sig`, `meter`, `replay`,
`busdec`, `romread`). This file describes the runner for all six and holds the monitor's table.

## What `make mutants` does

    make mutants BUILD=<build folder> JOBS=<n> [MUTANT_BLOCKS="<block> ..."] [MUTANTS="<id> ..."]

`make mutants` runs the lists of the picked blocks one after the other (`MUTANT_BLOCKS`, default every block but
the meter, whose list has survivors not closed: `match sig busdec replay romread`) and fails if any of them fails
or if a block's list is missing. `MUTANTS` runs only the named ids, in whichever lists hold them; an id in no list
is an error. Each list's copies go to `$(BUILD)/<list name>/<id>/`: the monitor's to `$(BUILD)/mutants/<id>/`, a
companion's to `$(BUILD)/mutants_<block>/<id>/`.
For each list:

1. Builds the unmodified benches the list names, with the Makefile's bench rule (the same binaries as
   `make test`), and runs every test line the list names on them: each must pass, else the run fails (a kill is
   only a kill if the test passes without the fault).
2. For each mutant, in parallel (`xargs -P JOBS`): copies `rtl/` and `tb/` to `$(BUILD)/<list name>/<id>/`, checks
   that the named line holds the old text exactly once (if not, the table is stale and the mutant is an
   error), replaces it with the new text (one line changes, checked with `diff`), builds the named bench there
   with the Makefile's Verilator flags (`TB_VFLAGS`), and runs the named test lines exactly as
   `tests/run_tests.sh` does (`+verilator+rand+reset+2 +verilator+seed+N` and the line's plusargs).
3. Result: **killed** when a test line fails with the bench's own report (`TEST FAILED`, a bench check, an RTL
   assertion or the bench's cycle watchdog); **survived** when every named line passes; **error** for a stale
   line, a build error, a wall-clock time-out (600 s per test line) or a run that ends without a verdict or a
   failure report (a crash), none of which is a kill. A survivor with a waiver reason in the list is
   **waived**; at most two may be.
4. A row whose bench is `eqy` is not simulated: the mutated copy (`rtl/`) is checked against the unmodified RTL
   (`gold/rtl/`) with eqy and the configuration in `tests/equiv/` the row names. **equivalent** needs eqy's
   `DONE (PASS, rc=0)`; anything else is an error.
5. Prints the table below with each result and `N passed, N failed` (passed: killed or equivalent; failed:
   survived without a waiver, or error). The target fails on any failed mutant, on a bench failing its lines
   without a fault, on more than two waivers, or when the full list does not hold 30 mutants.

## How the lines were drawn

The lines were drawn once, from the RTL of commit 8b51dd9 (the last change to `rtl/km_*.sv` before the draw;
HEAD at the draw, 251aa21, holds the same `rtl/km_*.sv`), with the candidates written from `git show
8b51dd9:<file>` into a scratch tree and the commands below run there. The id, file and line columns of
`tests/cases/mutants.tsv` are that draw's output, in order.

Candidates (`tests/mutants.sh candidates`, or `candidates match`, 929 lines; `candidates <block>` gives a
companion's, from `rtl/<block>/` without its package and top level, by the same rule): statement lines (assignment, `if`, `else if`, `case`,
`return`) of `rtl/km_*.sv` except `km_pkg.sv`; not comments, declarations, module headers and port lists,
typedef bodies, instance connections, generate blocks' own lines, lint sinks (`unused_*`) or anything inside
`` `ifndef SYNTHESIS `` (the SVA). `kestrel_match.sv` is not a `km_*` file (it only wires the units).

Control or data, decided for every candidate before the draw, by the rule in the script:

- **control**: the line holds a condition (`if`, `else if`, `case`), or it assigns a state, handshake,
  pointer, counter, enable or flag signal. By name: drop `_r`, `_nxt`, `o_`, `_a`, `_b`; the line is control if
  the last word of the assigned name is a control word, or some word is and the last one is not a data word.
  Control words: state, valid, ready (and the AXI `bvalid`, `rvalid`, `bresp`, `rresp`, `tvalid`, `tlast`,
  `awready`, `wready`, `arready`), ptr, occ, count, occupied, unread, held, pending, seen, started, lost,
  lose, latched, trigger, triggered, capturing, armed, arm, disarm, run, start, done, busy, beat, slot,
  stored, fetch, grant, req, avail, enable, enabled, ok, commit, fire, handshake, in, en, ce, we, write, pop,
  push, nonempty, accept, timeout, violation, viol, event, events, irq, last, full, limit, below, above,
  beyond, edge, step, mapped, legal, prev, locked, causes, pair, follow, sent, strobe, flag, zero, is, out,
  counters, ordered.
  Data words: data, stamp, delta, skew, mask, value, record, rdata, wdata, diff, cause, cycles, index, addr,
  word, merged, period, reason, lane.
- **data**: every other candidate (payload, masks, stamps, record fields, register values, configuration
  fields, result reports).

At the draw commit: 595 control and 334 data candidates. Each class was shuffled with a fixed random source
and taken in shuffled order, at most 3 lines of one class from one file (so the 30 lines spread over the
units), 15 per class (GNU coreutils 9.7 `shuf`):

    tests/mutants.sh candidates > candidates.tsv
    for class in control data; do
      awk -F'\t' -v c=$class '$1 == c' candidates.tsv | shuf --random-source=<(yes 20261219) |
        awk -F'\t' '++n[$2] <= 3 && ++taken <= 15'
    done

m01..m15 are the control draw and m16..m30 the data draw, in drawn order. The draw reached 8 of the 12
`km_*` files: `km_stream_out.sv`, `km_glitch_filter.sv`, `km_pin_frontend.sv` and `km_sync_2ff.sv` were not
drawn. For each drawn line one realistic fault was written: a flipped condition, an off-by-one compare, a
wrong signal or register, a dropped term, a wrong or missing reset or clear, a RAM write that merges into the
old word. The killing test was then chosen among the test lines of the unit's bench, or of the top-level
benches for the edge qualifier (its unit bench was under rework when the list was made; `top_bus_stop_1`
reads the timeout registers) and where only they reach the line (bits above WIDTH 8 in `tb/top_small`).

Line numbers are those of the draw commit. If an RTL line moves, the runner's old-text check reports the
mutant as stale and `make mutants` fails until the row is updated.

### Rows moved since the draw

The monitor's register file (`km_axil_regs.sv`) was reworked onto the shared AXI4-Lite slave port
(`km_axil_slave.sv`, added to `rtl/rtl.f`): its AW/W holding registers, write response and read handshake
left the file, and every line below them moved up. The six rows in that file were re-pointed to the line
where their old text stands now, with the same old text, new text and test; none was redrawn, so the draw,
its seed and the 15/15 control/data split are unchanged.

| id | class | drawn line | line now | why |
|---|---|---|---|---|
| m02 | control | km_axil_regs.sv:486 | km_axil_slave.sv:127 | the read channel's RREADY handling (`if (rvalid_r && i_axil_rready) begin`) moved into the slave port, which the register file instantiates; the same fault, RVALID dropped without RREADY, now stands in the port |
| m06 | control | km_axil_regs.sv:414 | km_axil_regs.sv:395 | moved up by the removed channel logic; the CMD arm of the commit decode |
| m11 | control | km_axil_regs.sv:421 | km_axil_regs.sv:402 | moved up; the W1C clear of EVENTS |
| m17 | data | km_axil_regs.sv:443 | km_axil_regs.sv:424 | moved up; the conditional qualifier mask field |
| m19 | data | km_axil_regs.sv:230 | km_axil_regs.sv:210 | moved up; the EDGE_CFG read view |
| m20 | data | km_axil_regs.sv:428 | km_axil_regs.sv:409 | moved up; the EDGE_CFG FALLING_B field |

The six moved rows were run at their new lines with the register-file bench (`tb/axil_regs`) at the register
file's new timing (`make mutants MUTANT_BLOCKS=match MUTANTS="m02 m06 m11 m17 m19 m20"`, 2026-12-20: 6 killed,
0 survived, 436 s); their results below are from that run.

The pair count since the arm added to `km_comparator.sv` (for TRIG_INDEX) and the renamed input of
`km_monitor_ctrl.sv` moved eight more rows down, with their text unchanged: m01 (line 82 to 83), m15 (125 to
126), m24 (186 to 187), m04 (181 to 189), m14 (231 to 241), m18 (144 to 148), m22 (142 to 146) and m23 (151
to 155). All eight were run at their new lines (`make mutants MUTANT_BLOCKS=match MUTANTS="m01 m04 m14 m15 m18
m22 m23 m24"`: 8 killed or equivalent, 0 survived); the kill messages of m04, m14, m18, m22 and m23 below are
from that run.

## Survivors and how each was closed

A first run of the same list had four survivors; every other mutant was killed by the test line the list
names. Each survivor was first judged for equivalence:

- **m13** (strobe sampler: the valid flop loses its reset). Not equivalent at the unit's ports: with the armed
  input high in the first cycle after a reset, a strobe due in the reset cycle becomes a bus cycle, and the
  specification resets all control state. `ss_random_s1` resets only with the armed input low, so it survived.
  New test `reset_armed` in `tb/strobe_sampler` (`ss_reset_armed_s1..s3` in `tests/cases/unit_fe.txt`), written
  from the specification: resets in operation with the armed input held high through and after the reset,
  every cycle checked against the model; it prints how many strobes fell due in a reset cycle and fails if
  none did. It passes on the unmodified RTL (seeds 1, 2, 3) and kills m13.
- **m07**, **m26** (skew aligner: the arm-cycle clear of `out_viol_b_nxt` or `out_delta_nxt` replaced by a
  second clear of another field, so the field keeps its normal value). Every pop needs `i_armed`, and in
  kestrel_match the arm cycle (ARM in IDLE, `o_run_start` of the monitor control) is never an armed cycle
  (`o_armed` is state not IDLE), so both values are 0 there, as with the clear. Proved with eqy,
  `tests/equiv/eq_arm_aligner.eqy`: the harness `tests/equiv/eq_arm_aligner.sv` drives the aligner's run start
  and armed inputs from `km_monitor_ctrl` as the top level does, every other input free, and every aligner
  output is compared. The arm nets and pop decisions are kept out of eqy's net matching, so each partition
  reaches back to the monitor's state register. The aligner's unit bench also arms in a cycle that is not
  armed, so `al_runstart_s1` could not see them either; with the armed input high in the arm cycle (not a
  case of the monitor) they would differ only on `o_viol_b` or `o_delta` in a cycle with `o_valid` low, for
  which the specification gives no value.
- **m15** (monitor control: the `default` branch keeps `state_r` instead of going to IDLE). The state register
  resets to IDLE and only IDLE, ARMED and TRIGGERED are ever assigned, so encoding 3 cannot be reached. Proved
  with eqy, `tests/equiv/monitor_default.eqy`: `km_monitor_ctrl` alone, the state register left out of the
  matching and the whole unit one partition with the state on `o_state`, sat strategy (induction) depth 4.

Each eqy configuration was also run by hand against a fault that is not equivalent, to show the proof can
fail: the aligner's `out_viol_b_nxt` cleared to 1 instead of 0 (partition `out_viol_b_nxt` fails), and the
monitor's TRIGGERED state leaving to ARMED instead of IDLE (fails). These controls are not part of
`make mutants`. No mutant is waived.

## Table

The result column is what `make mutants BUILD=/tmp/build_mut JOBS=3` printed (tests/mutants.sh, run of
2026-12-19 on the list and RTL as committed with this table), except the six moved rows (m02, m06, m11, m17, m19,
m20), which are from the run of 2026-12-20 named above. A kill through `Assertion failed in
tb_<bench>.fail` or a line starting `ERROR`/`MISMATCH` is the bench's own check against its model; a kill
through `u_dut.a_*`, `u_qualifier.a_*` or another RTL instance is an RTL assertion that ended the run before
the bench's verdict (m02, m05, m06, m09, m12, m14, m25).

| id | file:line | old text | new text | test | result |
|---|---|---|---|---|---|
| m01 | km_monitor_ctrl.sv:83 | `= i_cmd_sw_trigger;` | `= i_trig_ext;` | monitor_ctrl_directed_s1 | killed monitor_ctrl_directed_s1: [661] %Error: tb_monitor_ctrl.sv:110: Assertion failed in tb_monitor_ctrl.fail: cycle 66: o_trigger_now: expected 0000000000000001 got 0000000000000000 |
| m02 | km_axil_slave.sv:127 | `if (rvalid_r && i_axil_rready) begin` | `if (rvalid_r) begin` | axil_regs_directed_s1 | killed axil_regs_directed_s1: [115] %Error: km_axil_slave.sv:193: Assertion failed in tb_axil_regs.u_env_alt.u_dut.u_port.a_rvalid_held: 'assert' failed. |
| m03 | km_strobe_sampler.sv:56 | `strobe && i_armed` | `i_accept && i_armed` | ss_offset1_s1 | killed ss_offset1_s1: MISMATCH cycle 11: o_valid expected 0 got 1 |
| m04 | km_comparator.sv:189 | `= mismatch_count_r;` | `= pair_count_r;` | comparator_directed_s1 | killed comparator_directed_s1: [220] %Error: tb_comparator.sv:121: Assertion failed in tb_comparator.fail: cycle 22: o_mismatch_count: expected 00000000000000000000000000000002 got 0000000000 |
| m05 | km_edge_qualifier.sv:138 | `timeout_seen_nxt   = 1'b0;` | `timeout_seen_nxt   = timeout_seen_r;` | top_bus_stop_1 | killed top_bus_stop_1: [7313750] %Error: km_edge_qualifier.sv:243: Assertion failed in tb_top.dut.u_frontend_a.u_qualifier.a_run_start_clears: 'assert' failed. |
| m06 | km_axil_regs.sv:395 | `word_index(REG_CMD)` | `word_index(REG_EVENTS)` | axil_regs_directed_s1 | killed axil_regs_directed_s1: [24145] %Error: km_axil_regs.sv:538: Assertion failed in tb_axil_regs.u_env_default.u_dut.a_commands_at_commit: 'assert' failed. |
| m07 | km_skew_aligner.sv:305 | `out_viol_b_nxt     = 1'b0;` | `out_viol_a_nxt     = 1'b0;` | tests/equiv/eq_arm_aligner.eqy | equivalent: tests/equiv/eq_arm_aligner.eqy |
| m08 | km_edge_qualifier.sv:155 | `if (timeout && !timeout_seen_r) begin` | `if (timeout && timeout_seen_r) begin` | top_bus_stop_1 | killed top_bus_stop_1: ERROR: cycle 2068: read 0xac: RRESP 0 RDATA 0x00000000, model 0 0x0000004d (care 0xffffffff) |
| m09 | km_edge_qualifier.sv:70 | `count_r < i_max_period` | `count_r <= i_max_period` | top_bus_stop_1 | killed top_bus_stop_1: [4283750] %Error: km_edge_qualifier.sv:205: Assertion failed in tb_top.dut.u_frontend_a.u_qualifier.a_timeout_exact: 'assert' failed. |
| m10 | km_skew_aligner.sv:344 | `lost_event_r     <= 1'b0;` | `lost_event_r     <= 1'b1;` | al_skew_s1 | killed al_skew_s1: MISMATCH cycle 1 MAX_SKEW=4: o_lost/o_lost_event expected 0/0 got 0/1 |
| m11 | km_axil_regs.sv:402 | `= wr_data[NUM_EVENTS-1:0] & wr_lane_mask[NUM_EVENTS-1:0];` | `= wr_data[NUM_EVENTS-1:0];` | axil_regs_random_s1 | killed axil_regs_random_s1: [1765] %Error: ar_env.sv:128: Assertion failed in tb_axil_regs.u_env_alt.fail: [ADDR_W 10 DEPTH 16] cycle 177: o_events_clear 0a1, expected 000 |
| m12 | km_skew_aligner.sv:292 | `rd_ptr_b_nxt       = '0;` | `rd_ptr_b_nxt       = rd_ptr_b_r;` | al_runstart_s1 | killed al_runstart_s1: [455] %Error: km_skew_aligner.sv:437: Assertion failed in tb_skew_aligner.u_aligner_skew4.a_ptr_b_consistent: 'assert' failed. |
| m13 | km_strobe_sampler.sv:62 | `valid_r       <= 1'b0;` | `valid_r       <= valid_nxt;` | ss_reset_armed_s1 | killed ss_reset_armed_s1: MISMATCH cycle 326: o_valid expected 0 got 1 |
| m14 | km_comparator.sv:241 | `div_latched_r    <= div_latched_nxt;` | `div_latched_r    <= div_write;` | comparator_directed_s1 | killed comparator_directed_s1: [135] %Error: km_comparator.sv:341: Assertion failed in tb_comparator.u_dut.a_div_zero_until_latched: 'assert' failed. |
| m15 | km_monitor_ctrl.sv:126 | `state_nxt = MON_IDLE;` | `state_nxt = state_r;` | tests/equiv/monitor_default.eqy | equivalent: tests/equiv/monitor_default.eqy |
| m16 | km_capture_ctrl.sv:166 | `END_OVERFLOW` | `END_POST_LEN` | capture_stream_overflow_s1 | killed capture_stream_overflow_s1: [675] %Error: cs_env.sv:156: Assertion failed in tb_capture_stream.u_env_small.fail: [DEPTH 8] cycle 68: END_REASON 1, expected 2 |
| m17 | km_axil_regs.sv:424 | `= wr_merged & PIN_MASK;` | `= wr_data & PIN_MASK;` | axil_regs_random_s1 | killed axil_regs_random_s1: [1425] %Error: ar_env.sv:128: Assertion failed in tb_axil_regs.u_env_default.fail: [ADDR_W 8 DEPTH 256] cycle 143: o_cfg 00000440000000000000000000000000022b77c |
| m18 | km_comparator.sv:148 | `care_diff_ext = '0;` | `care_diff_ext = '1;` | top_small_diverge_1 | killed top_small_diverge_1: ERROR: cycle 4147: read 0x8c: RRESP 0 RDATA 0xffffff10, model 0 0x00000010 (care 0xffffffff) |
| m19 | km_axil_regs.sv:210 | `= cfg_r.falling_a;` | `= cfg_r.falling_b;` | axil_regs_directed_s1 | killed axil_regs_directed_s1: [3125] %Error: ar_env.sv:128: Assertion failed in tb_axil_regs.u_env_default.fail: [ADDR_W 8 DEPTH 256] cycle 313: read: RDATA 0000d700 RRESP 00, expected 0000d |
| m20 | km_axil_regs.sv:409 | `wr_merged[EDGE_FALLING_B]` | `wr_merged[EDGE_FALLING_A]` | axil_regs_directed_s1 | killed axil_regs_directed_s1: [3085] %Error: ar_env.sv:128: Assertion failed in tb_axil_regs.u_env_default.fail: [ADDR_W 8 DEPTH 256] cycle 309: o_cfg 37d004400000000000000000000000000000000 |
| m21 | km_strobe_sampler.sv:80 | `= data_r;` | `= i_pins;` | ss_offset0_s1 | killed ss_offset0_s1: MISMATCH cycle 11: bus cycle expected data 08b3f582 stamp fff463 viol 0, got data c172ff1c stamp fff463 viol 0 |
| m22 | km_comparator.sv:146 | `b_ext = '0;` | `b_ext = '1;` | top_small_match_1 | killed top_small_match_1: ERROR: cycle 6269: stream record 0: got {A 00000015 B ffffff11 n 371 flags c1f0ffe4}, model {A 00000015 B 00000011 n 371 flags c1f0ffe4} |
| m23 | km_comparator.sv:155 | `= b_ext;` | `= a_ext;` | comparator_directed_s1 | killed comparator_directed_s1: [110] %Error: tb_comparator.sv:121: Assertion failed in tb_comparator.fail: cycle 11: o_record: expected e230baa7000000001234567912345678 got e230baa70000000012 |
| m24 | km_monitor_ctrl.sv:187 | `<= trig_cause_nxt;` | `<= causes_enabled;` | monitor_ctrl_directed_s1 | killed monitor_ctrl_directed_s1: [81] %Error: tb_monitor_ctrl.sv:110: Assertion failed in tb_monitor_ctrl.fail: cycle 8: o_trig_cause: expected 0000000000000001 got 0000000000000000 |
| m25 | km_skew_aligner.sv:395 | `= out_delta_r;` | `= out_delta_nxt;` | al_delta_s1 | killed al_delta_s1: [105] %Error: km_skew_aligner.sv:486: Assertion failed in tb_skew_aligner.u_aligner_skew1.a_single_no_delta: 'assert' failed. |
| m26 | km_skew_aligner.sv:303 | `out_delta_nxt      = '0;` | `out_skew_nxt       = '0;` | tests/equiv/eq_arm_aligner.eqy | equivalent: tests/equiv/eq_arm_aligner.eqy |
| m27 | km_capture_ctrl.sv:161 | `END_DISARM` | `END_TIMEOUT` | capture_stream_end_s1 | killed capture_stream_end_s1: [2115] %Error: cs_env.sv:156: Assertion failed in tb_capture_stream.u_env_small.fail: [DEPTH 8] cycle 212: END_REASON 3, expected 4 |
| m28 | km_ram_1rw.sv:35 | `<= i_wdata;` | `<= mem_r[i_addr] \| i_wdata;` | capture_stream_random_s1 | killed capture_stream_random_s1: [195] %Error: cs_env.sv:156: Assertion failed in tb_capture_stream.u_env_small.fail: [DEPTH 8] cycle 20: record 0 beat 0: TDATA 7b7b41bf, expected 6b3b01a8 |
| m29 | km_capture_ctrl.sv:228 | `= write_record;` | `= i_record;` | capture_stream_pretrig_s1 | killed capture_stream_pretrig_s1: [425] %Error: cs_env.sv:156: Assertion failed in tb_capture_stream.u_env_small.fail: [DEPTH 8] cycle 43: RAM write data 4d5ac86f0000000c7b8785de9bd7e90c, expect |
| m30 | km_skew_aligner.sv:215 | `= skew_nxt;` | `= skew_r;` | al_skew_s1 | killed al_skew_s1: MISMATCH cycle 911 MAX_SKEW=7: o_skew expected -6 got -7 |

The same run: unmodified RTL, every named test line passed on every named bench (axil_regs, capture_stream,
comparator, monitor_ctrl, skew_aligner, strobe_sampler, top, top_small); `mutants: 30 killed or equivalent, 0
survived or error, 0 waived`; `30 passed, 0 failed`. Control lines (m01..m15): 13 killed, 2 equivalent (m07,
m15). Data lines (m16..m30): 14 killed, 1 equivalent (m26).

## Run time

`make mutants BUILD=/tmp/build_mut JOBS=3`, wall clock in all, on the shared 8-core machine with three jobs:

| run | wall clock | load average of the machine (other work) |
|---|---|---|
| the table's run | 1056 s (17.6 min) | about 17 |
| a repeat, same list and RTL, same results line for line | 552 s (9.2 min) | from about 14 down to 5 |

The unmodified benches were current both times, so the runner's own figure equals the wall clock. In `.ci/run`
on a clean clone, with 8 jobs on an otherwise idle 8-core machine, the runner reported 215 s (3.6 min) with the
same results (30 killed or equivalent, 0 survived or error, 0 waived). The cost is almost all Verilator builds,
one per simulated mutant (27); in the table's run the eqy proofs took 2 s (m15) and 43 to 44 s (m07, m26) each.
