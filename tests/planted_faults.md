# Planted faults against the top-level tests

These are deliberate test bugs, not product code: each is a one-line change applied alone to a copy of the RTL,
the top-level bench rebuilt there and every line of `tests/cases/top.txt` run against it
(`Vtb_top +verilator+rand+reset+2 +verilator+seed+N +seed=N +test=T`). The group's own lines decide the result;
"also" names other groups that failed. The unmodified RTL passes all lines before and after. Line numbers are
those of the RTL when the table was made. "RTL SVA" means a concurrent assertion of the design ended the run
before the bench reached its own verdict.

| test group | file:line | old text | new text | result |
|---|---|---|---|---|
| match | km_comparator.sv:113 | `dont_care_nxt = dont_care_nxt \| i_cond_dcmask[cond][WIDTH-1:0]` | `dont_care_nxt = dont_care_nxt` | killed (3/3) by the bench's per-cycle o_trigger/o_irq vs model check (DUT triggers at cycle 345, model does not); TARGET false_divergences=58. Also: diverge, random, skew_max, cfg_armed, reset_op, rand_init |
| match | km_comparator.sv:110 | `dont_care_nxt = i_dc_mask;` | `dont_care_nxt = '0;` | killed (3/3): o_trigger/o_irq vs model (false divergence). Also: same groups as the row above |
| diverge | km_comparator.sv:128 | `mismatch && !div_latched_r && !i_run_start` | `mismatch && !i_run_start` | killed (3/3) by RTL SVA a_div_once (km_comparator.sv:300) on the 2nd divergence; the bench's own check was not reached. Also: random 2,4,5,6, glitch, cfg_armed, reset_op |
| diverge | km_comparator.sv:162 | `div_write ? a_ext : div_a_r` | `div_write ? b_ext : div_a_r` | killed (3/3) by the register check: read 0x84 DIV_A, RDATA differs from the model. Also: random, glitch, bad_access, cfg_armed, reset_op, rand_init |
| random | km_edge_qualifier.sv:69 | `(i_level == !i_falling)` | `(i_level == 1'b1)` | killed on seeds 2..6 by RTL SVA a_accept_active_level (km_pin_frontend.sv:89); **survived on random_1** (seed 1 has no falling-edge run). No other group fails |
| random | km_comparator.sv:127 | `s1_is_pair && differs && !mismatch` | `s1_is_pair && !mismatch` | killed (6/6) by the stream record compare (MASKED_DIFF, flag bit 24, set on equal pairs). Also: every other group |
| skew_max | km_skew_aligner.sv:61 | `SKEW_W'(MAX_SKEW)` | `SKEW_W'(MAX_SKEW + 1)` | killed (2/2) by the o_trigger/o_irq vs model check: the model raises ALIGN_LOST (events 0x002), the DUT does not. Also: random_2, bus_stop |
| glitch | km_glitch_filter.sv:15 | `HIST_LEN = FILTER_LEN - 1` | `HIST_LEN = FILTER_LEN - 2` | killed (2/2) by the o_irq vs model check (the DUT raises an event the model does not). Also: every group, since filter latency changes too |
| trig_first | km_capture_ctrl.sv:109 | `held_nxt       = '0;` | `held_nxt       = held_r;` | killed (2/2), after the test gained a first-cycle trigger that follows a run with pre-trigger records: the stream carries a stale record the model does not have. Before that change it survived |
| trig_first | km_monitor_ctrl.sv:83 | `i_trig_ext && !trig_ext_prev_r` | `i_trig_ext` | killed (2/2) by the o_trigger vs model check (part 3: a held i_trig_in triggers). No other group fails |
| trig_first | km_monitor_ctrl.sv:186 | `trig_ext_prev_r   <= i_trig_ext;` | `trig_ext_prev_r   <= i_trig_ext && (state_r != MON_IDLE);` | killed (2/2) by the o_trigger vs model check (part 3: a level already high at ARM is seen as an edge). No other group fails |
| backpressure | km_capture_ctrl.sv:40 | `UNREAD_W'(DEPTH)` | `UNREAD_W'(DEPTH + 1)` | killed (2/2) by the stream record compare: record 2 is n 314 where the model has n 58, so an unread pre-trigger record was overwritten; then TLAST is missing and 259 records arrive where 258 were written. No other group fails |
| bad_access | km_axil_regs.sv:471 | `in_window(i_axil_araddr) && MAPPED_WORDS[rd_word]` | `in_window(i_axil_araddr)` | killed (1/1) by the AXI response check: read 0x18 gives RRESP OKAY, the model expects SLVERR (19 errors). No other group fails |
| cfg_armed | km_axil_regs.sv:350 | `!monitor_armed && wr_pre_trig_legal` | `wr_pre_trig_legal` | killed (2/2) by RTL SVA a_cfg_static_armed, after the test wrote in-range values to the range-checked registers. Before that change it survived (every random value was refused by the range check) |
| cfg_armed | km_axil_regs.sv:347 | `!monitor_armed && wr_period_legal` | `wr_period_legal` | killed (2/2) by RTL SVA a_cfg_static_armed, after the test wrote in-range values to the range-checked registers. Before that change it survived (every random value was refused by the range check) |
| cfg_armed | km_axil_regs.sv:345 | `wr_ok = !monitor_armed;` | `wr_ok = !monitor_armed \|\| (wr_word == word_index(REG_DC_MASK));` | killed (2/2) by RTL SVA a_cfg_static_armed (km_axil_regs.sv:595). No other group fails |
| arm_busy | km_axil_regs.sv:354 | `(monitor_armed \|\| i_results.readout_busy)` | `monitor_armed` | killed (1/1) by the AXI response check: a write to 0x08 CMD ARM gets BRESP OKAY, the model expects SLVERR. After that, o_trigger vs model and "TVALID dropped while stalled" fail. No other group fails |
| bus_stop | km_edge_qualifier.sv:71 | `count_r < i_max_period` | `count_r <= i_max_period` | killed (2/2) by RTL SVA a_timeout_exact (km_edge_qualifier.sv:208). Also: period |
| bus_stop | km_capture_ctrl.sv:156 | `if (i_timeout) begin` | `if (1'b0) begin` | killed (2/2) by the stream/model check: TLAST is missing on record 67 of 68, and 69 records arrive where 68 were written (the timeout did not end the triggered capture). Also: period |
| period | km_edge_qualifier.sv:70 | `count_r < i_min_period` | `count_r <= i_min_period` | killed (1/1) by the o_irq vs model check (a violation at period == MIN_PERIOD). No other group fails |
| reset_op | km_monitor_ctrl.sv:172 | `state_r           <= MON_IDLE;` | `state_r           <= state_nxt;` | killed (2/2) by the register check: after a reset while armed, STATUS (0x0c) reads 1 where the model has 0; later a CFG write gets SLVERR and the run ends on the cycle watchdog. Also: random 4,5,6 (the random power-up state survives reset) |
| reset_op | km_stream_out.sv:95 | `stored_r        <= '0;` | `stored_r        <= stored_nxt;` | killed (2/2) by RTL SVA a_stream_after_trigger (kestrel_match.sv:515) at cycle ~4 (the random power-up value survives reset). Not specific to reset_op: it kills every group except random 4..6 |
| rand_init | km_comparator.sv:205 | `div_index_r      <= '0;` | `div_index_r      <= div_index_nxt;` | killed (3/3) by RTL SVA a_div_zero_until_latched (km_comparator.sv:313) at cycle ~4. Not specific: it kills every group except random 5,6 |
| rand_init | km_monitor_ctrl.sv:174 | `trig_cause_r      <= '0;` | `trig_cause_r      <= trig_cause_nxt;` | killed on seeds 1 and 3 by the register check: read 0xb4 TRIG_CAUSE after reset is 0x06/0x19, the model expects 0. **Survived on rand_init_2** (its random power-up value was 0). Also: bad_access, reset_op |

Known gaps in this table: for `random`, `cfg_armed` and the two power-up faults the only kill shown is by an RTL
assertion, not by the bench's own checks; `random_1` alone does not use falling edges; `rand_init_2` misses the
TRIG_CAUSE fault when its random power-up value happens to be 0.
