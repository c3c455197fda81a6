# Mutants of the ROM dump reader: planted one-line RTL faults

**These are deliberate test bugs, not product code.** Each row is one fault in one line of the ROM dump
reader's RTL (`rtl/romread/`), applied to a copy of `rtl/` and `tb/` in `$(BUILD)/mutants_romread/<id>/`; the
repository's RTL is never changed, and no mutant is a switch in the product. The list is
`tests/cases/mutants_romread.tsv`, in the monitor's format; the runner, its verdicts (killed, survived,
waived, equivalent, error) and `make mutants` are described in `tests/mutants.md`. This block alone:

    make mutants BUILD=<build folder> JOBS=<n> MUTANT_BLOCKS=romread

## How the lines were drawn

The lines were drawn once, from the RTL of commit 35247e6 (the last change to `rtl/romread/*.sv` before the
draw; HEAD at the draw, e2d42d4, holds the same `rtl/romread/`), with the files written from `git show
e2d42d4:<file>` into a scratch tree and the commands below run there. The id, file and line columns of
`tests/cases/mutants_romread.tsv` are that draw's output, in order.

Candidates (`tests/mutants.sh candidates romread`, 567 lines): the statement lines of the block's units
`romread_seq.sv`, `romread_sample.sv`, `romread_check.sv`, `romread_pack.sv` and `romread_regs.sv`, picked and
classed by the monitor's rule unchanged (same line filter, same control and data word lists,
`tests/mutants.md`). Not drawn from: `romread_pkg.sv` (the package) and the top level `kestrel_romread.sv`,
which only wires the units (no statement line). The shared files the block reuses (`km_sync_2ff.sv`,
`km_axil_slave.sv`) belong to the monitor's candidate set.

| unit | control | data |
|---|---|---|
| `romread_seq.sv` | 64 | 56 |
| `romread_sample.sv` | 43 | 62 |
| `romread_check.sv` | 13 | 37 |
| `romread_pack.sv` | 34 | 28 |
| `romread_regs.sv` | 71 | 159 |
| all | 225 | 342 |

The same command as for the monitor, with the same fixed random source (GNU coreutils 9.7 `shuf`), at most 3
lines of one class from one file, 15 per class:

    tests/mutants.sh candidates romread > candidates.tsv
    for class in control data; do
      awk -F'\t' -v c=$class '$1 == c' candidates.tsv | shuf --random-source=<(yes 20261219) |
        awk -F'\t' '++n[$2] <= 3 && ++taken <= 15'
    done

rom01..rom15 are the control draw and rom16..rom30 the data draw, in drawn order. Every unit was drawn, 3
lines of each class from each of the five: control `romread_regs` (rom01..rom03), `romread_check` (rom04,
rom06, rom09), `romread_pack` (rom05, rom07, rom08), `romread_sample` (rom10..rom12), `romread_seq`
(rom13..rom15); data `romread_regs` (rom16, rom18, rom19), `romread_seq` (rom17, rom21, rom26),
`romread_sample` (rom20, rom27, rom30), `romread_pack` (rom22, rom23, rom29), `romread_check` (rom24, rom25,
rom28).

For each drawn line one realistic fault was written (a flipped or widened condition, a wrong signal, register
or pointer, a dropped term, a missing clear or reset, a wrong clear value, an off-by-one step, a hold that
follows its input) and its test chosen among the test lines of the unit's bench (`tb/romread_seq`,
`tb/romread_sample`, `tb/romread_check`); the packer and the register file have no unit bench, so their rows
run top-level lines of `tb/romread_top` (ADDR_W 16, DATA_W 8).

The rule classes by signal name, with the monitor's word lists, and some draws differ from their intent: rom09
(`state = crc;`, the CRC function's working value) and rom10 (`prev_nxt`, the previous data sample) are data
in intent and control by the rule (`state`, `prev`); rom17 (`finish_fault`, the fault flag of the run-end
strobe), rom21 (`lane_r`, the word position inside a beat, a counter) and rom26 (`reserve_nxt`, the beat
booking strobe) are control in intent and data by the rule (`lane` is a data word; `finish`, `fault` and
`reserve` are in neither list). The split is the rule's 15/15.

## Survivors and how each was closed

A first run of the list as drawn (run 1 below) killed 27 of the 30 with the test first named; three survived.
Each was judged against the specification (`doc/romread.rst`) first:

- **rom10** (sampler: the previous-sample register loads the pins in every cycle, not only on a sample).
  Equivalent at the block's outputs. The specification uses the previous sample only for a sample that is not
  its read's first (the in-read difference), and the sample window is the last SAMPLES cycles of ACCESS, which
  counts down by one from T_ACCESS >= SAMPLES; so the cycle before such a sample held a sample, which loads
  the register in both versions. It is not equivalent at the sampler's own ports under arbitrary strobes
  (control c10b below), so the proof takes the strobes' contract: `tests/equiv/romread_prev_sample.eqy` with
  the harness `tests/equiv/romread_sample_window.sv`, the sampler with every input free except that a data
  sample not marked first follows a data sample in the cycle before, with no START or ABORT pulse in that
  cycle. The harness does not prove that the sequencer keeps this contract; that rests on the specification's
  sequencer table (ACCESS entered with T_ACCESS, one less per cycle; ABORT goes to IDLE; START only in IDLE),
  the START legality rule (SAMPLES above T_ACCESS refused) and the assertions that check them in every
  Verilator test (`a_access_entry`, `a_phase_counts_down` in `romread_seq`, `a_start_legal`,
  `a_cfg_static_busy` in `romread_regs`). `romread_sample_random_s1` could not see the fault, rightly.
- **rom12** (sampler: the word-last output register follows the pipeline's flag in every cycle instead of
  holding). Equivalent at the block's outputs: the specification defines `o_word_last` together with a kept
  word (`o_word_valid`), and in `kestrel_romread` only the packer reads it, and only in a cycle with a word.
  The unit bench compares it only with a valid word, as the specification defines it, so
  `romread_sample_random_s3` could not see it. Proved with `tests/equiv/romread_word_last.eqy` and the harness
  `tests/equiv/romread_datapath.sv`: the sampler feeding the check unit and the packer as in
  `kestrel_romread`, every other input free, every output of the three units that the rest of the block reads
  compared.
- **rom21** (sequencer: the lane register loses its reset). Not visible at any output: the lane is read only
  in RECOVER, and every way from IDLE to RECOVER passes the START branch, which loads lane 0. The
  specification resets every control register, though, and at DATA_W 16 (two lanes) a lane of 2 or 3 breaks
  the sequencer's invariant `a_lane_range`. From the random initial state of `romread_seq_random_s3` (and
  `romread_seq_long_s6`) the DATA_W 16 environment starts with such a lane, the mutant keeps it through the
  reset, and the assertion fails in the first cycle after the reset; seeds 1, 2, 4 and 5 draw a legal lane and
  pass. The row now names `romread_seq_random_s3`, an existing line; no new test. This kill depends on that
  flop's random initial value under that seed. An eqy proof on `romread_seq` alone was also tried and did not
  close (the state register is also the output `o_state`, so it stays a match point; with the whole unit as
  one partition the induction was UNKNOWN at depth 8), so no equivalence proof is claimed for it.

How the two proofs were run. Both configurations put the design in one partition (`[collect *] group *`) and
use eqy's `sby` strategy (k-induction with smtbmc and bitwuzla, x-propagation, depth 6). eqy's `sat` strategy,
which the monitor's configurations use, was tried first and not kept: on these harnesses, and on small test
designs, its base case never found a counterexample, not even for a plainly non-equivalent fault (c10c below
ended UNKNOWN, not FAIL), so a pass there rests on its induction step alone. With the `sby` strategy each
control below, run by hand on a copy (not part of `make mutants`), fails with a base-case counterexample:

| control (a fault that is not equivalent) | configuration | eqy result |
|---|---|---|
| c10a: `romread_sample.sv:141` `prev_nxt = sync_data;` to `prev_nxt = prev_r;` (the register never loads) | `romread_prev_sample.eqy` | FAIL, counterexample at step 3 |
| c10c: `romread_sample.sv:117` `(sync_data ^ prev_r)` to `(sync_data & prev_r)` | `romread_prev_sample.eqy` | FAIL, counterexample at step 3 |
| c10b: the rom10 fault with the harness's contract removed (`sample_first = i_sample_first`) | `romread_prev_sample.eqy` | FAIL, counterexample at step 4 |
| c12a: `romread_sample.sv:178` `word_last_nxt  = wlast_r;` to `word_last_nxt  = 1'b0;` | `romread_word_last.eqy` | FAIL, counterexample at step 4 |
| c12b: `romread_sample.sv:178` `word_last_nxt  = wlast_r;` to `word_last_nxt  = s2_addr_last_r;` | `romread_word_last.eqy` | FAIL, counterexample at step 4 |

At depth 4, c10b, c12a and c12b ended UNKNOWN (their counterexamples need a fifth step), hence depth 6. By
hand the two proofs took 17 s (rom10) and 42 s (rom12). No mutant is waived.

## Table

The result column is what `make mutants BUILD=/tmp/mut_romread JOBS=2 MUTANT_BLOCKS=romread` printed
(tests/mutants.sh of commit e2d42d4) in one full run of 2026-12-20 on the list and the files as they stand
here (the final run). A kill through a line starting `MISMATCH` or `ERROR`, or `TEST FAILED`, is the bench's
own check against its model; a kill through `dut.*.a_*` is an RTL assertion that ended the run before the
bench's verdict (rom05, rom07, rom08, rom11, rom14, rom20, rom21, rom29).

| id | file:line | old text | new text | test | result |
|---|---|---|---|---|---|
| rom01 | romread/romread_regs.sv:267 | `word_mapped[word_index(REG_EVENTS)]` | `word_mapped[word_index(REG_IRQ_ENABLE)]` | romread_top_bad_input | killed romread_top_bad_input: MISMATCH cycle 50: read 00000000/10, model 00000000/00 (offset 00000010) |
| rom02 | romread/romread_regs.sv:266 | `word_mapped[word_index(REG_CMD)]` | `word_mapped[word_index(REG_STATUS)]` | romread_top_bad_input | killed romread_top_bad_input: MISMATCH cycle 42: read 00000000/10, model 00000000/00 (offset 00000008) |
| rom03 | romread/romread_regs.sv:290 | `in_map(wr_addr) && word_mapped[wr_word]` | `word_mapped[wr_word]` | romread_top_bad_input | killed romread_top_bad_input: MISMATCH cycle 1435: BRESP 00, model 10 |
| rom04 | romread/romread_check.sv:89 | `if (i_float_valid) begin` | `if (i_float_valid && i_float_last) begin` | romread_check_random_s1 | killed romread_check_random_s1: MISMATCH DATA_W 16 cycle 42: o_bus_fault 0 |
| rom05 | romread/romread_pack.sv:74 | `FIFO_COUNT_W'(push)` | `FIFO_COUNT_W'(i_word_valid)` | romread_top_pulsed | killed romread_top_pulsed: [791250] %Error: romread_pack.sv:177: Assertion failed in tb_romread_top.dut.u_pack.a_pointers: 'assert' failed. |
| rom06 | romread/romread_check.sv:93 | `if (i_clear) begin` | `if (i_abort) begin` | romread_check_random_s2 | killed romread_check_random_s2: MISMATCH DATA_W 16 cycle 18: o_crc 9ae0daaf, model 00000000 |
| rom07 | romread/romread_pack.sv:64 | `i_word_valid && beat_complete` | `i_word_valid && (plane_r == LAST_LANE)` | romread_top_partial | killed romread_top_partial: [608750] %Error: romread_pack.sv:177: Assertion failed in tb_romread_top.dut.u_pack.a_pointers: 'assert' failed. |
| rom08 | romread/romread_pack.sv:97 | `count_nxt       = '0;` | `count_nxt       = FIFO_COUNT_W'(1);` | romread_top_one_addr | killed romread_top_one_addr: [211250] %Error: romread_pack.sv:177: Assertion failed in tb_romread_top.dut.u_pack.a_pointers: 'assert' failed. |
| rom09 | romread/romread_check.sv:40 | `state = crc;` | `state = CRC_INIT;` | romread_check_random_s3 | killed romread_check_random_s3: MISMATCH DATA_W 8 cycle 8: o_crc 1ad5be0d, model 4f5344cd |
| rom10 | romread/romread_sample.sv:132 | `prev_nxt  = prev_r;` | `prev_nxt  = sync_data;` | tests/equiv/romread_prev_sample.eqy | equivalent: tests/equiv/romread_prev_sample.eqy |
| rom11 | romread/romread_sample.sv:140 | `if (data_sample) begin` | `if (s2_valid_r) begin` | romread_sample_random_s2 | killed romread_sample_random_s2: [10985] %Error: romread_sample.sv:264: Assertion failed in tb_romread_sample.u_env_narrow.dut.a_done_after_last_read: 'assert' failed. |
| rom12 | romread/romread_sample.sv:169 | `word_last_nxt      = word_last_r;` | `word_last_nxt      = wlast_r;` | tests/equiv/romread_word_last.eqy | equivalent: tests/equiv/romread_word_last.eqy |
| rom13 | romread/romread_seq.sv:96 | `state_nxt    = state_r;` | `state_nxt    = SEQ_IDLE;` | romread_seq_random_s1 | killed romread_seq_random_s1: MISMATCH ADDR_W 16 DATA_W 16 cycle 6: o_state 0, model 1 |
| rom14 | romread/romread_seq.sv:86 | `count_r - PHASE_LAST` | `count_r - PHASE_W'(2)` | romread_seq_random_s2 | killed romread_seq_random_s2: [65] %Error: romread_seq.sv:274: Assertion failed in tb_romread_seq.u_env_narrow.dut.a_phase_counts_down: 'assert' failed. |
| rom15 | romread/romread_seq.sv:106 | `if (i_start) begin` | `if (!i_start) begin` | romread_seq_random_s3 | killed romread_seq_random_s3: MISMATCH ADDR_W 16 DATA_W 16 cycle 4: o_state 1, model 0 |
| rom16 | romread/romread_regs.sv:480 | `samples_r        <= samples_nxt;` | `samples_r        <= reads_nxt;` | romread_top_bad_input | killed romread_top_bad_input: ERROR cycle 19: READ_CFG reset 00000101 |
| rom17 | romread/romread_seq.sv:200 | `finish_fault = 1'b0;` | `finish       = 1'b0;` | romread_seq_abort_s5 | killed romread_seq_abort_s5: MISMATCH ADDR_W 11 DATA_W 8 cycle 388: o_finish_fault 1 |
| rom18 | romread/romread_regs.sv:441 | `= i_first_nonblank;` | `= i_first_unstable;` | romread_top_blank | killed romread_top_blank: MISMATCH cycle 4006: read 00000000/00, model 000033b5/00 (offset 00000050) |
| rom19 | romread/romread_regs.sv:229 | `= result_count_r;` | `= crc_r;` | romread_top_one_addr | killed romread_top_one_addr: MISMATCH cycle 360: read d9d930ac/00, model 00000001/00 (offset 00000040) |
| rom20 | romread/romread_sample.sv:148 | `= ONES_W'(sync_data[bit_idx]);` | `= ones_r[bit_idx] + ONES_W'(sync_data[bit_idx]);` | romread_sample_random_s1 | killed romread_sample_random_s1: [505] %Error: romread_sample.sv:305: Assertion failed in tb_romread_sample.u_env_narrow.dut.a_ones_bound: 'assert' failed. |
| rom21 | romread/romread_seq.sv:223 | `lane_r     <= '0;` | `lane_r     <= lane_nxt;` | romread_seq_random_s3 | killed romread_seq_random_s3: [35] %Error: romread_seq.sv:361: Assertion failed in tb_romread_seq.u_env_wide.dut.g_lane_range.a_lane_range: 'assert' failed. |
| rom22 | romread/romread_pack.sv:138 | `<= merged;` | `<= pack_r;` | romread_top_pulsed | killed romread_top_pulsed: MISMATCH cycle 553: beat 004557ae/f/0, model e84557ae/f/0 |
| rom23 | romread/romread_pack.sv:145 | `fifo_data_r[rd_ptr_r]` | `fifo_data_r[wr_ptr_r]` | romread_top_tready | killed romread_top_tready: MISMATCH cycle 345: beat 72b7cf1f/f/0, model 146d0b93/f/0 |
| rom24 | romread/romread_check.sv:84 | `= i_word_addr;` | `= ADDR_W'(i_word);` | romread_check_random_s1 | killed romread_check_random_s1: MISMATCH DATA_W 16 cycle 6: o_first_nonblank 3231, model 00000 |
| rom25 | romread/romread_check.sv:97 | `first_nonblank_nxt = '0;` | `first_nonblank_nxt = first_nonblank_r;` | romread_check_random_s2 | killed romread_check_random_s2: MISMATCH DATA_W 16 cycle 69: o_first_nonblank 0e10, model 00000 |
| rom26 | romread/romread_seq.sv:175 | `reserve_nxt = lane_next == '0;` | `reserve_nxt = 1'b1;` | romread_seq_random_s2 | killed romread_seq_random_s2: MISMATCH ADDR_W 11 DATA_W 8 cycle 315: o_reserve 1, model 0 |
| rom27 | romread/romread_sample.sv:213 | `<= first_unstable_nxt;` | `<= waddr_nxt;` | romread_sample_random_s2 | killed romread_sample_random_s2: MISMATCH DATA_W 16 cycle 4: o_first_unstable 8091, model 00000 |
| rom28 | romread/romread_check.sv:76 | `first_nonblank_nxt = first_nonblank_r;` | `first_nonblank_nxt = i_word_addr;` | romread_check_random_s3 | killed romread_check_random_s3: MISMATCH DATA_W 8 cycle 8: o_first_nonblank 0001, model 00000 |
| rom29 | romread/romread_pack.sv:79 | `pack_nxt   = '0;` | `pack_nxt   = merged;` | romread_top_partial | killed romread_top_partial: [608750] %Error: romread_pack.sv:187: Assertion failed in tb_romread_top.dut.u_pack.a_partial_clean: 'assert' failed. |
| rom30 | romread/romread_sample.sv:134 | `first_nxt = first_r;` | `first_nxt = sync_data;` | romread_sample_random_s3 | killed romread_sample_random_s3: MISMATCH DATA_W 8 cycle 82: o_weak_mask df, model 00ff |

The same run also printed: unmodified RTL, every named test line passed on every named bench (romread_check,
romread_sample, romread_seq, romread_top); `mutants: 30 killed or equivalent, 0 survived or error, 0 waived
(at most 2); benches failing on the unmodified RTL: 0; 1880 s`; `30 passed, 0 failed`. Control lines
(rom01..rom15): 13 killed, 2 equivalent (rom10, rom12). Data lines (rom16..rom30): 15 killed.

Run 1 (2026-12-20, the same command on the list as drawn, rom10 on `romread_sample_random_s1`, rom12 on
`romread_sample_random_s3`, rom21 on `romread_seq_random_s1`) printed `27 passed, 3 failed`: those three
survived, and every other row's result was the same as in the table. Run 2 (`MUTANTS="rom10 rom12 rom21"`,
after the rows were changed) printed `3 passed, 0 failed`. No new test line was written, so no `make test` run
was needed for this list.

## Run time

Wall clock on the shared 8-core machine, `JOBS=2`, the unmodified benches already built:

| run | what | wall clock |
|---|---|---|
| run 1 | 30 mutants as drawn | 29 min 50 s; the runner's figure 1788 s |
| run 2 | rom10, rom12, rom21 | 44 s; the runner's figure 42 s |
| final | 30 mutants, the table above | 31 min 22 s (1882 s); the runner's figure 1880 s |

The cost is almost all Verilator builds, one per simulated mutant (28): in the final run each of the twelve
rows on `tb/romread_top` took about 4 to 4.5 min to build, a unit bench under 30 s; the two eqy proofs take
under a minute each.
