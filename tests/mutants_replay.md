# Mutants of the vector replay sequencer: planted one-line RTL faults

**These are deliberate test bugs, not product code.** Each row is one fault in one line of the replay
sequencer's RTL (`rtl/replay/`), applied to a copy of `rtl/` and `tb/` in `$(BUILD)/mutants_replay/<id>/`; the
repository's RTL is never changed, and no mutant is a switch in the product. The list is
`tests/cases/mutants_replay.tsv`, in the monitor's format; the runner, its verdicts (killed, survived, waived,
equivalent, error) and `make mutants` are described in `tests/mutants.md`. This block alone:

    make mutants BUILD=<build folder> JOBS=<n> MUTANT_BLOCKS=replay

## How the lines were drawn

The lines were drawn once, from the RTL of commit 7652042 (the last change to `rtl/replay/*.sv` before the
draw; HEAD at the draw, e2d42d4, holds the same `rtl/replay/`). Each file was written from
`git show HEAD:<file>` into a scratch tree, with `tests/mutants.sh` of that HEAD, and the commands below ran
there. The id, file and line columns of `tests/cases/mutants_replay.tsv` are that draw's output, in order.

Candidates (`tests/mutants.sh candidates replay`, 703 lines): the statement lines of the block's units
`replay_compare.sv`, `replay_records.sv`, `replay_regs.sv`, `replay_seq.sv`, `replay_timing.sv` and
`replay_vecmem.sv`, picked and classed by the monitor's rule unchanged (same line filter, same control and
data word lists, `tests/mutants.md`). Not drawn from: `replay_pkg.sv` (the package) and the top level
`kestrel_replay.sv`, as for the other blocks. The top level is not only wiring: it holds the FAIL pulse
(`result_valid && result_fail`), the event vector handed to the register file and `o_running`/`o_fail`; the
rule leaves these lines out, so no mutant stands in them. The shared files the block reuses (`km_sync_2ff.sv`,
`km_glitch_filter.sv`, `km_ram_1rw.sv`, `km_axil_slave.sv`) belong to the monitor's candidate set.

At the draw commit: 288 control and 415 data candidates:

| unit | control | data |
|---|---|---|
| `replay_compare.sv` | 34 | 64 |
| `replay_records.sv` | 36 | 18 |
| `replay_regs.sv` | 67 | 146 |
| `replay_seq.sv` | 93 | 100 |
| `replay_timing.sv` | 22 | 46 |
| `replay_vecmem.sv` | 36 | 41 |

The same command as for the monitor, with the same fixed random source (GNU coreutils 9.7 `shuf`), at most 3
lines of one class from one file, 15 per class:

    tests/mutants.sh candidates replay > candidates.tsv
    for class in control data; do
      awk -F'\t' -v c=$class '$1 == c' candidates.tsv | shuf --random-source=<(yes 20261219) |
        awk -F'\t' '++n[$2] <= 3 && ++taken <= 15'
    done

rep01..rep15 are the control draw and rep16..rep30 the data draw, in drawn order. Every unit was drawn:
control 3 lines each from `replay_seq`, `replay_regs`, `replay_compare` and `replay_vecmem`, 2 from
`replay_records`, 1 from `replay_timing`; data the same spread (3 each from `replay_vecmem`, `replay_seq`,
`replay_regs` and `replay_compare`, 2 from `replay_records`, 1 from `replay_timing`). For each drawn line one
realistic fault was written (a wrong signal, field or register, the successor's op for the slot's own, a
dropped handshake term, a flipped or shifted condition, a missing pointer step, a missing or wrong reset, a
skipped byte merge, a wrong field stride) and its test chosen among the test lines of the unit's bench
(`tb/replay_seq`, `tb/replay_timing`, `tb/replay_compare`); the vector memory, the records FIFO and the
register file have no unit bench, so their rows run top-level lines of `tb/replay_top`, and rep19 of
`tb/replay_top_w8` (the field stride it plants differs only below WIDTH 32).

The rule classes by signal name, with the monitor's word lists, and some draws differ from their intent: rep16
(`rb_capture_r`, the read-back capture flag) and rep27 (`cls`, the decode class that gives SLVERR) are control
in intent and data by the rule; rep03 (`o_vector_count`) is a result counter that software reads, control only
because `count` is a control word. The split is the rule's 15/15.

## Survivors and how each was closed

The first run (run 1 below, the list as drawn) killed 27 of the 30 with the test first named; three survived.
Each was judged against the specification (`doc/replay.rst`) first:

- **rep02** (register file: the table legality flag resets to 1 instead of 0). Equivalent. The flag is
  registered from the table every cycle (`table_legal_nxt`), so it differs from the unmodified RTL only in the
  cycle after a reset cycle; it is read only in the decision of a write the slave port presents, and the
  port's AW and W holding flags, whose AND is that request, reset in the same cycle, so no write is decided
  there. Proved with eqy, `tests/equiv/replay_regs_reset.eqy`: `replay_regs` with its `km_axil_slave` at the
  default parameters, the flag, the write decision made from it (`wr_ok`, `wr_error`) and both holding flags
  kept out of the matching so that the one partition (`group *`) holds the reset relation, sat strategy
  (induction) depth 2 (the ROM that `proc_rom` makes of the decode case is mapped to logic, `memory_map`,
  since the sat strategy refuses memories). By hand it took 2 min 9 s. The configuration was also run by hand
  against a fault that is not equivalent, to show the proof can fail: the flag's normal load (line 559,
  `table_legal_r <= table_legal_nxt;`) replaced by `table_legal_r <= 1'b1;` (an empty table's RUN accepted):
  `DONE (FAIL, rc=2)`.
  An earlier form of the configuration that matched `wr_ok` failed on the real mutant too (partition `wr_ok`,
  which differs in the cycle after reset though no write is decided), which is why the decision nets are
  unmatched. These controls are not part of `make mutants`.
- **rep23** (compare: FIRST_FAIL_BITS resets to the cycle's `fail_bits` instead of 0). Not equivalent: after a
  reset FIRST_FAIL_BITS reads a non-zero value with FIRST_FAIL_INFO.VALID 0, and the specification's reset
  value is 0. `replay_compare_reset_op` did not see it because the compare bench checks the first-fail outputs
  only while its model's first fail is valid. The existing line `replay_top_rand_init` reads every register
  right after the reset from random initial state and kills it; the row now names that line, no new test.
- **rep28** (register file: READ_ADDR takes the written data without the byte merge). Not equivalent: the
  specification honours WSTRB byte by byte and range-checks the merged value, so a READ_ADDR write whose byte
  lane 0 is not written keeps the read address. `replay_top_bad_access` writes byte strobes to other
  configuration registers only. New test `readback_strobes` in `tb/replay_top` (`replay_top_readback_strobes`,
  and `replay_top_w8_readback_strobes` at WIDTH 8, DEPTH 16, in `tests/cases/replay_top.txt`), written after
  reading the mutated line: with known vectors at addresses 0..15, READ_ADDR writes with WSTRB 0000, 0010,
  0100, 1000, 1110 and 0110 and another address in lane 0 must answer OKAY and leave READ_ADDR and the four
  VEC registers at the held address's vector, and a write of lane 0 alone (random upper bytes) must move both
  to the new address; each value is checked against the test's own vectors as well as against the reference
  model every cycle.

`readback_strobes` adds one test task and one `run_test` arm to `tb/replay_top/replay_top_tests.svh`; the
other tests' code is unchanged. Both new lines pass on the unmodified RTL (`make test TESTLISTS=<a list of the
two lines> BUILD=/tmp/mut_replay JOBS=2 TEST_JOBS=2`: 2 passed, 0 failed; 20,964 and 7,930 checks) and
`replay_top_readback_strobes` kills rep28 (run 2). No mutant is waived.

Two weaknesses of the benches showed on the way and are not mended here: the compare unit bench does not check
the first-fail outputs while no fail is latched (so a reset or RUN that leaves them non-zero passes there),
and the top-level bench sees FIRST_FAIL_* only in the reads of its tests (`read_results` after a run,
`rand_init` at reset), not every cycle.

## Table

Run 1: `make mutants BUILD=/tmp/mut_replay JOBS=2 MUTANT_BLOCKS=replay` on the list as drawn, with the first
tests (2026-12-20): 27 killed, 3 survived (rep02 on `replay_top_rand_init`, rep23 on
`replay_compare_reset_op`, rep28 on `replay_top_bad_access`). Run 2: `MUTANTS="rep02 rep23 rep28"` after the
three rows were closed as above: 3 killed or equivalent. The final run, whose output the result column is,
exactly as printed: one full `make mutants BUILD=/tmp/mut_replay JOBS=2 MUTANT_BLOCKS=replay` on the list and
the benches as committed with this table (2026-12-20, RTL of commit 7652042 unchanged). A kill through a line
starting `ERROR` is the bench's own check against its reference model or the test's expectation; a kill
through `u_dut.a_*` is an RTL assertion that ended the run before the bench's verdict (rep04).

| id | file:line | old text | new text | test | result |
|---|---|---|---|---|---|
| rep01 | replay/replay_seq.sv:310 | `= walk_op;` | `= op_of(i_table, walk_next.idx);` | replay_seq_kinds | killed replay_seq_kinds: ERROR cycle 44 o_cur_vec: DUT 0000000000000001, model 0000000000000000 |
| rep02 | replay/replay_regs.sv:538 | `table_legal_r  <= 1'b0;` | `table_legal_r  <= 1'b1;` | tests/equiv/replay_regs_reset.eqy | equivalent: tests/equiv/replay_regs_reset.eqy |
| rep03 | replay/replay_compare.sv:206 | `= vector_count_r;` | `= fail_count_r;` | replay_compare_random | killed replay_compare_random: ERROR cycle 41 o_vector_count: DUT 0000000000000000, model 0000000000000001 |
| rep04 | replay/replay_seq.sv:311 | `= walk_next.done;` | `= walk_pos_r.done;` | replay_seq_repeat | killed replay_seq_repeat: [2745] %Error: replay_seq.sv:506: Assertion failed in tb_replay_seq.u_dut.a_last_is_end: 'assert' failed. |
| rep05 | replay/replay_records.sv:82 | `wr_ptr_r     <= '0;` | `wr_ptr_r     <= wr_ptr_r;` | replay_top_reset_op | killed replay_top_reset_op: ERROR cycle 2327 o_rec_tdata: DUT 000000007c4ff7d8, model 00000000fa57c47f |
| rep06 | replay/replay_seq.sv:134 | `pos.rep != instr.count - CNT_W'(1)` | `pos.rep != instr.count` | replay_seq_kinds | killed replay_seq_kinds: ERROR cycle 4549 o_mem_rd: DUT 0000000000000000, model 0000000000000001 |
| rep07 | replay/replay_vecmem.sv:94 | `if (handshake) begin` | `if (i_load_tvalid) begin` | replay_top_load_errors | killed replay_top_load_errors: ERROR cycle 45 o_load_tready: DUT 0000000000000000, model 0000000000000001 |
| rep08 | replay/replay_compare.sv:197 | `= result_valid_r;` | `= result_fail_r;` | replay_compare_random | killed replay_compare_random: ERROR cycle 41 o_result_valid: DUT 0000000000000000, model 0000000000000001 |
| rep09 | replay/replay_vecmem.sv:105 | `= ptr_r + PTR_W'(1);` | `= ptr_r;` | replay_top_load_errors | killed replay_top_load_errors: ERROR cycle 2148 RDATA of 00000038: DUT 0000000000000007, model 0000000000000008 |
| rep10 | replay/replay_records.sv:95 | `if (pop) begin` | `if (load_out) begin` | replay_top_capture_all | killed replay_top_capture_all: ERROR cycle 4184 o_rec_tdata: DUT 00000000b127859d, model 0000000000000010 |
| rep11 | replay/replay_regs.sv:381 | `case (wr_class)` | `case (rd_class)` | replay_top_bad_access | killed replay_top_bad_access: ERROR cycle 2443 BRESP: DUT 0000000000000002, model 0000000000000000 |
| rep12 | replay/replay_regs.sv:497 | `op == OP_WAIT) begin` | `op == OP_WAIT_TRIG) begin` | replay_top_bad_run | killed replay_top_bad_run: ERROR cycle 3237 BRESP: DUT 0000000000000000, model 0000000000000002 |
| rep13 | replay/replay_timing.sv:115 | `= phase_r == i_strobe_at;` | `= phase_r == i_strobe_at + TIME_W'(1);` | replay_timing_strobe_widths | killed replay_timing_strobe_widths: ERROR cycle 25 o_strobe_first: DUT 0000000000000000, model 0000000000000001 |
| rep14 | replay/replay_vecmem.sv:95 | `if (draining_r) begin` | `if (!draining_r) begin` | replay_top_load_errors | killed replay_top_load_errors: ERROR cycle 26 o_load_tready: DUT 0000000000000001, model 0000000000000000 |
| rep15 | replay/replay_compare.sv:167 | `first_valid_r     <= 1'b1;` | `first_valid_r     <= judge_unstable;` | replay_compare_first_fail | killed replay_compare_first_fail: ERROR cycle 50 o_first_valid: DUT 0000000000000000, model 0000000000000001 |
| rep16 | replay/replay_vecmem.sv:181 | `rb_capture_r <= 1'b0;` | `rb_capture_r <= 1'b1;` | replay_top_rand_init | killed replay_top_rand_init: ERROR cycle 85 RDATA of 00000040: DUT 0000000063b735c3, model 0000000000000000 |
| rep17 | replay/replay_seq.sv:349 | `cur_drive_nxt  = '0;` | `cur_drive_nxt  = cur_drive_r;` | replay_seq_random | killed replay_seq_random: ERROR cycle 1090 o_cur_drive: DUT 00000000da27ae69, model 0000000000000000 |
| rep18 | replay/replay_regs.sv:314 | `= REG_W'(period_r);` | `= REG_W'(drive_at_r);` | replay_top_bad_access | killed replay_top_bad_access: ERROR cycle 2030 RDATA of 00000020: DUT 0000000000000000, model 0000000000000004 |
| rep19 | replay/replay_vecmem.sv:156 | `ram_rdata[field*BEAT_W+:WIDTH]` | `ram_rdata[field*WIDTH+:WIDTH]` | replay_top_w8_chip_good | killed replay_top_w8_chip_good: ERROR cycle 496 o_dut_oe: DUT 0000000000000000, model 00000000000000ff |
| rep20 | replay/replay_timing.sv:157 | `ctx_addr_r   <= i_cur_addr;` | `ctx_addr_r   <= VADDR_W'(i_cur_stamp);` | replay_timing_random | killed replay_timing_random: ERROR cycle 58 o_ctx_addr: DUT 000000000000006b, model 0000000000000073 |
| rep21 | replay/replay_vecmem.sv:211 | `= ram_fields[FIELD_OE];` | `= ram_fields[FIELD_DRIVE];` | replay_top_chip_good | killed replay_top_chip_good: ERROR cycle 2456 o_dut_oe: DUT 0000000023f21058, model 0000000028cd7fff |
| rep22 | replay/replay_seq.sv:459 | `= cur_drive_r;` | `= cur_drive_nxt;` | replay_seq_prefetch | killed replay_seq_prefetch: ERROR cycle 20 o_cur_drive: DUT 00000000ecb5b3f3, model 00000000304f1050 |
| rep23 | replay/replay_compare.sv:133 | `first_fail_bits_r <= '0;` | `first_fail_bits_r <= fail_bits;` | replay_top_rand_init | killed replay_top_rand_init: ERROR cycle 137 RDATA of 00000068: DUT 00000000edb2091f, model 0000000000000000 |
| rep24 | replay/replay_compare.sv:212 | `= first_instr_r;` | `= result_instr_r;` | replay_compare_first_fail | killed replay_compare_first_fail: ERROR cycle 59 o_first_instr: DUT 000000000000000f, model 0000000000000009 |
| rep25 | replay/replay_compare.sv:211 | `= first_addr_r;` | `= i_ctx_addr;` | replay_compare_random | killed replay_compare_random: ERROR cycle 65 o_first_addr: DUT 0000000000000029, model 00000000000000a1 |
| rep26 | replay/replay_seq.sv:439 | `cur_care_r   <= cur_care_nxt;` | `cur_care_r   <= cur_expect_nxt;` | replay_seq_random | killed replay_seq_random: ERROR cycle 8 o_cur_care: DUT 000000008db65fcc, model 00000000e2254073 |
| rep27 | replay/replay_regs.sv:164 | `default: cls = CLASS_UNMAPPED;` | `default: cls = CLASS_RO;` | replay_top_bad_access | killed replay_top_bad_access: ERROR cycle 2133 RRESP: DUT 0000000000000000, model 0000000000000002 |
| rep28 | replay/replay_regs.sv:452 | `= wr_merged[VADDR_W-1:0];` | `= wr_data[VADDR_W-1:0];` | replay_top_readback_strobes | killed replay_top_readback_strobes: ERROR cycle 2169 RDATA of 0000003c: DUT 0000000000000006, model 0000000000000008 |
| rep29 | replay/replay_records.sv:69 | `= i_result_actual;` | `= i_result_fail_bits;` | replay_top_chip_wrong | killed replay_top_chip_wrong: ERROR cycle 2564 o_rec_tdata: DUT 0000000000000004, model 00000000b744a1c5 |
| rep30 | replay/replay_records.sv:74 | `= i_result_fail;` | `= i_result_unstable;` | replay_top_chip_stuck | killed replay_top_chip_stuck: ERROR cycle 2588 o_rec_tdata: DUT 0000000000000109, model 0000000000001109 |

The final run also printed: unmodified RTL, every named test line passed on every named bench (replay_compare,
replay_seq, replay_timing, replay_top, replay_top_w8); `mutants: 30 killed or equivalent, 0 survived or error,
0 waived (at most 2)`; `30 passed, 0 failed`. With the table as it stands: control rep01..rep15: 14 killed, 1
equivalent (rep02); data rep16..rep30: 15 killed; 0 waived.

## Run time

Wall clock on the shared 8-core machine (load average about 6 to 11 from other work), `JOBS=2`:

| run | what | wall clock |
|---|---|---|
| run 1 | benches prebuilt (9 min, same rules); their lines, 30 mutants | 30 min 31 s; runner 1829 s |
| run 2 | `MUTANTS="rep02 rep23 rep28"`: two mutant builds, one eqy proof | 3 min 39 s; runner 217 s |
| final | the full list, benches current | 38 min 20 s (2300 s); runner 2298 s |

The cost is almost all Verilator builds, one per simulated mutant (29); the 16 rows on `tb/replay_top` and
`tb/replay_top_w8` build slowest (about 4 to 5 min each under that load), the unit benches in about 1 to 2
min. The eqy proof of rep02 took 116 s in the final run.
