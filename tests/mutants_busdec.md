# Mutants of the Z80 bus-cycle decoder: planted one-line RTL faults

**These are deliberate test bugs, not product code.** Each row is one fault in one line of the bus-cycle
decoder's RTL (`rtl/busdec/`), applied to a copy of `rtl/` and `tb/` in `$(BUILD)/mutants_busdec/<id>/`; the
repository's RTL is never changed, and no mutant is a switch in the product. The list is
`tests/cases/mutants_busdec.tsv`, in the monitor's format; the runner, its verdicts (killed, survived, waived,
equivalent, error) and `make mutants` are described in `tests/mutants.md`. This block alone:

    make mutants BUILD=<build folder> JOBS=<n> MUTANT_BLOCKS=busdec

## How the lines were drawn

The lines were drawn once, from the RTL of commit 3b0a83e (the last change to `rtl/busdec/*.sv` before the
draw; HEAD at the draw, f11d1a9, holds the same `rtl/busdec/` and `tests/mutants.sh`), with the files written
from `git show 3b0a83e:<file>` (`rtl/busdec/*` and `tests/mutants.sh`) into a scratch tree and the commands
below run there. The id, file and line columns of `tests/cases/mutants_busdec.tsv` are that draw's output, in
order.

Candidates (`tests/mutants.sh candidates busdec`, 577 lines): the statement lines of the block's units
`busdec_frontend.sv`, `busdec_cycle.sv`, `busdec_filter.sv`, `busdec_records.sv` and `busdec_regs.sv`, picked
and classed by the monitor's rule unchanged (same line filter, same control and data word lists,
`tests/mutants.md`). Not drawn from: `busdec_pkg.sv` (the package) and the top level `kestrel_busdec.sv`,
which wires the units; its two statements (`assign cnt_valid = dec_valid && (dec_rec.kind == KIND_BUS);` and
`assign o_trigger = triggered;`) are outside the candidate set by that rule. The shared files the block reuses
(`km_sync_2ff.sv`, `km_glitch_filter.sv`, `km_ram_1rw.sv`, `km_axil_slave.sv`) belong to the monitor's set.

At the draw commit: 270 control and 307 data candidates.

| file | control | data |
|---|---|---|
| `busdec_cycle.sv` | 94 | 94 |
| `busdec_filter.sv` | 30 | 30 |
| `busdec_frontend.sv` | 2 | 20 |
| `busdec_records.sv` | 45 | 23 |
| `busdec_regs.sv` | 99 | 140 |

The same command as for the monitor and the other companions, with the same fixed random source (GNU coreutils
9.7 `shuf`), at most 3 lines of one class from one file, 15 per class:

    tests/mutants.sh candidates busdec > candidates.tsv
    for class in control data; do
      awk -F'\t' -v c=$class '$1 == c' candidates.tsv | shuf --random-source=<(yes 20261219) |
        awk -F'\t' '++n[$2] <= 3 && ++taken <= 15'
    done

The data draw gives 15 lines. The control draw gives only 14: the front end has just two control candidates,
so the cap of 3 per file allows at most 4 x 3 + 2 = 14 control lines in this block. The 15th control line
(bd15) is the first line of the same shuffled control order that the cap passed over (position 11 of the
shuffle, the fourth `busdec_regs.sv` line), taken by this command, fixed before any fault was written:

    awk -F'\t' '$1 == "control"' candidates.tsv | shuf --random-source=<(yes 20261219) |
      awk -F'\t' '++n[$2] > 3' | head -1

bd01..bd14 are the control draw in drawn order, bd15 that fill line, bd16..bd30 the data draw in drawn order.
Spread over the units: control 3 each from `busdec_records`, `busdec_cycle` and `busdec_filter`, 4 from
`busdec_regs` (3 drawn, the fill line) and 2 from `busdec_frontend` (both of its control candidates); data 3
each from all five units. For each drawn line one realistic fault was written (a flipped or shifted condition,
a wrong signal, pin or register, a dropped term, a wrong or missing reset, an off-by-one tap or bound), and
its test chosen among the existing test lines of the unit's bench (`tb/busdec_frontend`, `tb/busdec_cycle`,
`tb/busdec_filter`); the records unit and the register file have no unit bench, so their rows run top-level
lines of `tb/busdec_top` (`tb/busdec_top_f4` for bd19: only AXIL_ADDR_W 9 reaches an offset of 0x100). The
known failing line `busdec_top_f4_rfsh_glitch` is not used.

The rule classes by signal name. bd04 (`pins_async.wait_req`, a pin inversion) is control only because `req`
is a control word; bd14 (`if (!i_rst_n)` of the data delay line) is control because it holds a condition. The
split is the rule's 15/15, not a judgement per line.

## Survivors and how each was closed

The first run (run 1 below, the list as drawn with the first tests) killed 28 of the 30; two survived. Each
was judged against the specification (`doc/busdec.rst`) first:

- **bd07** (cycle decoder: `stopped` cleared by a CLK rise only, not by any CLK edge). Not equivalent: the
  specification clears `stopped` at the edge after the next cycle with `edge` (rise or fall), so a clock that
  restarts with a falling edge shows CLK_STOPPED, and the CLKSTOP state record, half a T-state too long. The
  unit bench's clock-stop stimulus always holds CLK low and restarts with a rise, so `busdec_cy_violations`
  could not see it. The existing top-level line `busdec_top_clock_stop` stops the Z80 model's clock high (a
  static CPU) and restarts it with a fall, and the reference model checks the stream and the FIFO count every
  cycle; it kills bd07. The row was re-pointed to that line after run 1, chosen after reading the mutated line
  and the Z80 model's clock stop; no new test.
- **bd22** (cycle decoder: the pending-change time `spend_ts_r` loses its reset). Equivalent: the time reaches
  a record only in a state record while a change is pending (`spend_r` not 0); a change becomes pending only
  at a trailing edge with nothing pending, and that same edge loads the time from the timestamp; the cycle
  after a trailing edge is idle, so it is never another. The reset value is therefore never read, and the
  specification gives `pend_time` no reset value (a data register). Proved with eqy,
  `tests/equiv/busdec_spend_ts_reset.eqy`: `busdec_cycle` alone with every input free, the time left out of
  the matching and the unit in one partition (the pending set and the cycle state matched), sat strategy: the
  induction step holds at length 2. Every reset is an input step of that induction, so a reset value that is
  read later fails it.

The eqy configuration was also run by hand against three faults that are not equivalent, to show the proof can
fail (eqy `DONE (FAIL, rc=2)` for each, the induction not closing up to depth 4): the time loaded from the
next cycle's timestamp (`spend_ts_nxt = ts_nxt;`, line 272), the pending set reset to all ones
(`spend_r <= '1;`, line 324), and the timestamp reset to all ones (`ts_r <= '1;`, line 326). These controls
are not part of `make mutants`.

No mutant is waived and no new test was written; no bench or test list was changed.

Kills through an RTL assertion: bd05, bd10, bd12 and bd16 ended on an assertion of the RTL before the bench's
verdict. Their mutant binaries were rerun by hand on the same lines with Verilator's error limit raised
(`+verilator+error+limit+1000`), so that the run goes on past the assertion: for bd05, bd12 and bd16 the
bench's own checks fail too (BRESP, register reads, stream beats against the reference model). bd10 (the read
pointer stepped one cycle late, on `rd_inflight_r`) is killed only by `a_pointers_match_count`: on
`busdec_top_stream_rate`, and on `cycles_2m5`, `cycles_4m`, `cycles_20m`, `random`, `fifo_full` and
`reset_op` run the same way, the stream matched the model and the bench printed TEST PASSED apart from the
assertion. By reading the unit, the fault changes the stream only when two reads follow each other, which
needs two records written in consecutive cycles into an empty FIFO with an empty stream buffer (a bus record
and the state record that waited for it, Throughput and latency); in those runs that case did not occur.

## Table

Final run: `make mutants BUILD=/tmp/mut_busdec JOBS=2 MUTANT_BLOCKS=busdec` on the list, the eqy configuration
and the RTL as committed with this table (2026-12-20). The result column is what the runner printed. A kill
through a line starting `ERROR` is the bench's own check against its model; a kill through `u_regs.*a_*` or
`u_records.a_*` is an RTL assertion that ended the run before the bench's verdict (bd05, bd10, bd12, bd16).

| id | file:line | old text | new text | test | result |
|---|---|---|---|---|---|
| bd01 | busdec/busdec_records.sv:164 | `if (pop) begin` | `if (beat_taken) begin` | busdec_top_stream_rate | killed busdec_top_stream_rate: ERROR cycle 12422: stream tvalid 1/1 tdata 03310000/00000400 tlast 0/0 |
| bd02 | busdec/busdec_regs.sv:504 | `win_enable_r     <= '0;` | `win_enable_r     <= '1;` | busdec_top_reset_op | killed busdec_top_reset_op: ERROR cycle 11705: read data 0000ff01 resp 0 expect 0000ff00 resp 0 (offset 00000058) |
| bd03 | busdec/busdec_cycle.sv:323 | `levels_prev_r <= '0;` | `levels_prev_r <= '1;` | busdec_cy_reset_op | killed busdec_cy_reset_op: ERROR cycle 5: rec_valid 1/0 rec 0000030800003f0000000000/000000000000000000000000 viol 00011/00011 halt 0/0 reset 0/0 stopped 0/0 |
| bd04 | busdec/busdec_frontend.sv:53 | `= !i_z80_wait_n;` | `= i_z80_wait_n;` | busdec_fe_clean | killed busdec_fe_clean: ERROR cycle 9: o_pins 0e8346afe1 expect 0ea346afe1, o_data_dly 00 expect 00 (offset 9) |
| bd05 | busdec/busdec_regs.sv:354 | `(wr_word == win_word(` | `(wr_word != win_word(` | busdec_top_bad_access | killed busdec_top_bad_access: [486250] %Error: busdec_regs.sv:592: Assertion failed in tb_busdec_top.dut.u_regs.g_win_assert[0].a_window_ordered: 'assert' failed. |
| bd06 | busdec/busdec_regs.sv:489 | `if (!i_rst_n) begin` | `if (1'b0) begin` | busdec_top_reset_op | killed busdec_top_reset_op: ERROR cycle 2: o_trigger 0/0 o_irq 1/0 |
| bd07 | busdec/busdec_cycle.sv:224 | `else if (clk_edge) begin` | `else if (clk_rise) begin` | busdec_top_clock_stop | killed busdec_top_clock_stop: ERROR cycle 1662: FIFO count 0 expect 1 |
| bd08 | busdec/busdec_cycle.sv:189 | `(cycle_type == TYPE_FETCH) &&` | `m1_seen_r &&` | busdec_cy_cycles | killed busdec_cy_cycles: ERROR cycle 1603: rec_valid 1/1 rec 0000001501cbf9630000062f/0000000501cbf9630000062f viol 00000/00000 halt 0/0 reset 0/0 stopped 0/0 |
| bd09 | busdec/busdec_filter.sv:154 | `rec_valid_r  <= 1'b0;` | `rec_valid_r  <= keep;` | busdec_fl_reset_op | killed busdec_fl_reset_op: ERROR cycle 9005: valid 1/0 rec 00a51d50b100547c816e3fed/000000000000000000000000 state 0/0 triggered 0/0 pulse 0/0 match_count 0/0 |
| bd10 | busdec/busdec_records.sv:155 | `if (rd_en) begin` | `if (rd_inflight_r) begin` | busdec_top_stream_rate | killed busdec_top_stream_rate: [68750] %Error: busdec_records.sv:225: Assertion failed in tb_busdec_top.dut.u_records.a_pointers_match_count: 'assert' failed. |
| bd11 | busdec/busdec_filter.sv:117 | `if (i_start) begin` | `if (i_start && !triggered_r) begin` | busdec_fl_always | killed busdec_fl_always: ERROR cycle 641: valid 0/0 rec 00540640e600b969418f190c/00540640e600b969418f190c state 0/2 triggered 1/0 pulse 0/0 match_count 2/0 |
| bd12 | busdec/busdec_records.sv:156 | `rd_ptr_r <= rd_ptr_r + PTR_W'(1);` | `rd_ptr_r <= wr_ptr_r;` | busdec_top_stream_rate | killed busdec_top_stream_rate: [31061250] %Error: busdec_records.sv:225: Assertion failed in tb_busdec_top.dut.u_records.a_pointers_match_count: 'assert' failed. |
| bd13 | busdec/busdec_filter.sv:124 | `if (trigger) begin` | `if (i_rec_valid && match) begin` | busdec_fl_at_trigger | killed busdec_fl_at_trigger: ERROR cycle 64: valid 0/0 rec 00e606c268a5d413f94f6bc7/00e606c268a5d413f94f6bc7 state 2/1 triggered 0/0 pulse 0/0 match_count 1/1 |
| bd14 | busdec/busdec_frontend.sv:97 | `if (!i_rst_n) begin` | `if (1'b0) begin` | busdec_fe_reset_op | killed busdec_fe_reset_op: ERROR cycle 2: o_pins 0000000000 expect 0000000000, o_data_dly f7 expect 00 (offset 10) |
| bd15 | busdec/busdec_regs.sv:370 | `wr_ok = 1'b0;` | `wr_ok = word_ro[wr_word];` | busdec_top_bad_access | killed busdec_top_bad_access: ERROR cycle 98: BRESP 0 expect 2 |
| bd16 | busdec/busdec_regs.sv:457 | `= wr_commit && (wr_word` | `= wr_req && (wr_word` | busdec_top_ts_wrap | killed busdec_top_ts_wrap: [86250] %Error: busdec_regs.sv:604: Assertion failed in tb_busdec_top.dut.u_regs.a_no_timestamp_load_busy: 'assert' failed. |
| bd17 | busdec/busdec_frontend.sv:105 | `hist_r[i_data_offset-OFFSET_W'(1)]` | `hist_r[i_data_offset]` | busdec_fe_offsets | killed busdec_fe_offsets: ERROR cycle 21: o_pins 15ed4624df expect 15ed4624df, o_data_dly 00 expect 9f (offset 12) |
| bd18 | busdec/busdec_regs.sv:286 | `word_ro = '0;` | `word_ro = word_cfg;` | busdec_top_bad_access | killed busdec_top_bad_access: ERROR cycle 164: BRESP 2 expect 0 |
| bd19 | busdec/busdec_regs.sv:307 | `(AXIL_ADDR_W + 1)'(addr) < (AXIL_ADDR_W + 1)'(2 ** MAP_W)` | `(AXIL_ADDR_W + 1)'(addr) <= (AXIL_ADDR_W + 1)'(2 ** MAP_W)` | busdec_top_f4_bad_access | killed busdec_top_f4_bad_access: ERROR cycle 118: read data 42440100 resp 0 expect 00000000 resp 2 (offset 00000100) |
| bd20 | busdec/busdec_cycle.sv:365 | `waits_r       <= waits_nxt;` | `waits_r       <= tstates_nxt;` | busdec_cy_cycles | killed busdec_cy_cycles: ERROR cycle 23: rec_valid 1/1 rec 0001001001fda68d00000003/0000001001fda68d00000003 viol 00000/00000 halt 0/0 reset 0/0 stopped 0/0 |
| bd21 | busdec/busdec_cycle.sv:266 | `spend_nxt    = spend_r;` | `spend_nxt    = levels_prev_r;` | busdec_cy_cycles | killed busdec_cy_cycles: ERROR cycle 889: rec_valid 1/0 rec 000000080000101000000000/000000000000000000000000 viol 00000/00000 halt 0/0 reset 0/0 stopped 0/0 |
| bd22 | busdec/busdec_cycle.sv:325 | `spend_ts_r    <= '0;` | `spend_ts_r    <= spend_ts_nxt;` | tests/equiv/busdec_spend_ts_reset.eqy | equivalent: tests/equiv/busdec_spend_ts_reset.eqy |
| bd23 | busdec/busdec_filter.sv:178 | `= rec_r;` | `= kept_rec;` | busdec_fl_random | killed busdec_fl_random: ERROR cycle 53: valid 1/1 rec 00b51e57705958217e262b65/00b80ee5c6b551fff427f378 state 2/2 triggered 1/1 pulse 1/1 match_count 1/1 |
| bd24 | busdec/busdec_records.sv:169 | `dropped_r     <= '0;` | `dropped_r     <= dropped_r;` | busdec_top_fifo_full | killed busdec_top_fifo_full: ERROR cycle 24499: read data 00000033 resp 0 expect 00000000 resp 0 (offset 00000048) |
| bd25 | busdec/busdec_frontend.sv:57 | `= !i_z80_int_n;` | `= !i_z80_nmi_n;` | busdec_fe_random | killed busdec_fe_random: ERROR cycle 17: o_pins 1d08f23bab expect 1d0af23bab, o_data_dly 12 expect 12 (offset 8) |
| bd26 | busdec/busdec_filter.sv:72 | `i_win_enable[win] && i_win_types[win][i_rec.ctype]` | `i_win_types[win][i_rec.ctype]` | busdec_fl_windows | killed busdec_fl_windows: ERROR cycle 42: valid 0/1 rec 005b0c86f35e81d04a9ff069/005b0c86f35e81d04a9ff069 state 2/2 triggered 1/1 pulse 0/0 match_count 1/1 |
| bd27 | busdec/busdec_frontend.sv:51 | `= !i_z80_wr_n;` | `= !i_z80_rd_n;` | busdec_fe_clean | killed busdec_fe_clean: ERROR cycle 9: o_pins 0e2346afe1 expect 0ea346afe1, o_data_dly 00 expect 00 (offset 9) |
| bd28 | busdec/busdec_records.sv:151 | `drop_pulse_r  <= drop;` | `drop_pulse_r  <= full;` | busdec_top_fifo_full | killed busdec_top_fifo_full: ERROR cycle 15345: o_trigger 0/0 o_irq 1/0 |
| bd29 | busdec/busdec_filter.sv:152 | `matches_r    <= '0;` | `matches_r    <= matches_nxt;` | busdec_fl_reset_op | killed busdec_fl_reset_op: ERROR cycle 2: valid 0/0 rec 000000000000000000000000/000000000000000000000000 state 0/0 triggered 0/0 pulse 0/0 match_count 105648/0 |
| bd30 | busdec/busdec_records.sv:140 | `seq_r         <= '0;` | `seq_r         <= seq_r;` | busdec_top_reset_op | killed busdec_top_reset_op: ERROR cycle 53: stream tvalid 1/1 tdata dd000008/00000008 tlast 1/1 |

The final run also printed: unmodified RTL, every named test line passed on every named bench (busdec_cycle,
busdec_filter, busdec_frontend, busdec_top, busdec_top_f4); `mutants: 30 killed or equivalent, 0 survived or
error, 0 waived (at most 2); benches failing on the unmodified RTL: 0; 559 s`; `30 passed, 0 failed`. With the
table as it stands: 29 killed (control bd01..bd15: 15; data bd16..bd30: 14), 1 proved equivalent (bd22), 0
waived.

Earlier runs, on the same RTL: run 1, `make mutants BUILD=/tmp/mut_busdec JOBS=2 MUTANT_BLOCKS=busdec` on the
list as drawn (bd07 on `busdec_cy_violations`, bd22 on `busdec_cy_reset_op`): `28 killed or equivalent, 2
survived or error`, the two survivors above, every other result as in the table; run 2, `MUTANTS="bd07 bd22"`
after the two rows were changed: `2 killed or equivalent, 0 survived or error`; a full run of the list before
its header comment was rewrapped printed the same table (665 s).

## Run time

Wall clock on the shared 8-core machine (load average 7 to 10 from other work), `JOBS=2`:

| run | what | wall clock |
|---|---|---|
| run 1 | the whole list as drawn (benches already built) | 8 min 11 s; the runner's figure 488 s |
| run 2 | `MUTANTS="bd07 bd22"` | 1 min 9 s; the runner's figure 66 s |
| final | the whole list as it stands (benches already built) | 9 min 21 s; the runner's figure 559 s |

The unmodified benches the list names were built beforehand (`make benches` of the busdec lists, 2 min 26 s);
in the final run `make mutants` found them up to date. The cost is almost all Verilator builds, one per
mutant; every test line of the list runs in under 2 s.
