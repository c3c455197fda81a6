# kestrel-match

Release 1.0 of a lockstep compare monitor in synthesizable SystemVerilog, with its first two companion blocks.
One 400 MHz clock; target library ASAP7.

| block | top module | what it does | specification |
|---|---|---|---|
| monitor (`match`) | `kestrel_match` | watches an original vintage board (side A) and a replica of one of its chips (side B) pin for pin, pairs their bus cycles through clock noise, glitches and up to MAX_SKEW (4) cycles of lead or lag, flags the first real divergence, keeps a pre/post-trigger trace of 128-bit records in one SRAM macro and streams it out on AXI4-Stream, under AXI4-Lite control | `doc/spec.rst` |
| signature analyzer (`sig`) | `kestrel_sig` | field-service signature analysis: CHANNELS (16) board nodes each get a 16-bit LFSR signature (x^16 + x^12 + x^9 + x^7 + 1) over a START/STOP gated window of board clocks; MISMATCH mask against reference signatures, UNSTABLE mask against the previous gate, the selected signature as four field-service characters | `doc/sig.rst` |
| period and duty meter (`meter`) | `kestrel_meter` | reciprocal counting of CHANNELS (4) oscillators against the core clock: per gate of N periods or a time window the sums, extremes and square sum of periods and high times; one shared divider gives mean period, duty and frequency; results in registers and as AXI4-Stream records | `doc/meter.rst` |

Each block is usable alone, with its own top level, specification, tests and flow settings. The companions
reuse the monitor's synchronizer (`km_sync_2ff`) and glitch filter (`km_glitch_filter`) by file list and follow
its AXI4-Lite error rules (SLVERR for an unmapped offset, a read-only register and a configuration write while
running).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the monitor and the shared primitives, one module per file, `km_pkg.sv`, `rtl.f` (synthesis list), `sim.f` (adds `model/fakeram_256x128.sv`, the project's simulation model of the SRAM macro), `lint_waivers.vlt` |
| `rtl/sig/`, `rtl/meter/` | a companion block: its package, units, top, `files.f` (with the shared files it uses) and lint waivers |
| `tb/<bench>/` | one self-checking bench per folder (`files.f`, top `tb_<bench>`); `tb/common/` the shared bench package and clock/watchdog module |
| `tb/top/`, `tb/top_small/` | the monitor's top-level bench (board and replica models, AXI4-Lite master, AXI4-Stream sink, reference model `km_ref_pkg.sv`) at the default parameters and at WIDTH 8, FILTER_LEN 2, MIN_PERIOD 6, MAX_PERIOD 1024, MAX_SKEW 2, DEPTH 16 |
| `tb/sig_*`, `tb/meter_*` | the companions' unit benches and top-level benches (`*_top`, with `_c1`/`_c32` and `_c1`/`_c8` CHANNELS variants) |
| `tb/gate/` | gate-level release checks on the monitor's routed netlist (`make gatesim`) |
| `tests/cases/` | test lists (`<bench> <test> <plusargs>`), `known_issues.txt`, `mutants.tsv` |
| `tests/` | test runner, coverage script and exclusions, mutant runner and table (`mutants.md`), eqy proofs of equivalent mutants (`equiv/`), the earlier planted-fault table (`planted_faults.md`) |
| `formal/` | SymbiYosys proofs of all three blocks (`formal/README.md`) |
| `syn/`, `syn/sig/`, `syn/meter/` | OpenROAD-flow-scripts settings and timing constraints per block; `syn/flow_report.tcl` the sign-off figures |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with yices and abc, eqy. `.ci/run`
checks for each of them and fails if one is missing.

The test command (what CI runs):

    make lint elab test formal coverage mutants

The whole command took 15 min 23 s in `.ci/run` on an otherwise idle 8-core machine (`make mutants` 215 s of
it); 451 test lines, 57 proof tasks, 30 mutants.

- `make lint`: Verilator `-Wall` and slang on each block (`BLOCKS`, default `match sig meter`), and Verible's
  format check on every `.sv` file.
- `make elab`: Yosys reads each block and fails on any latch, combinational loop, undriven or multiply driven
  net.
- `make test`: builds every bench once with Verilator (`--assert`, `--x-initial unique`) and runs each line of
  `tests/cases/*.txt` from random initial state (`+verilator+rand+reset+2`) on its fixed seed; prints the measured
  targets (`TARGET` lines) and a `N passed, N failed` line. `TESTLISTS="tests/cases/sig_top.txt"` runs one list.
- `make formal`: every SymbiYosys task (`formal/README.md`); fails on FAIL, ERROR and on any undecided task.
- `make coverage`: every bench rebuilt with line, branch and user coverage, every test line run, the data merged
  and reported per RTL file (`tests/coverage.sh`); fails below 90% line or branch coverage for any block, on a
  wrong exclusion (`tests/coverage_waivers.txt`, one reason each) and on a cover point never hit. Verilator counts
  statements in procedural blocks, not continuous assignments.
- `make mutants`: the 30 planted one-line faults of the monitor (deliberate test bugs, `tests/mutants.md`), each
  applied to a copy of the RTL and run against its test line, or proved equivalent with eqy.
- `make pnr BLOCK=<match|sig|meter>` (optionally `FLOW_TARGET=<stage>`): the OpenROAD flow on ASAP7 into
  `build/pnr`; `make pnr_report` prints per corner setup and hold WNS/TNS and violator counts, router DRC count,
  unrouted nets, cells and area, and fails on a missing report. Release only, not part of CI.
- `make gatesim`: after `make pnr` of the monitor, the top-level bench on the routed netlist (Verilator, one
  test) and a start-from-X reset check in Icarus (`tb/gate/tb_gate_reset.v`). Release only, not part of CI.

## Release 1.0 status: the monitor

What was run for this state of the repository, and what it showed:

| check | make target | result |
|---|---|---|
| lint | `make lint` | Verilator `-Wall` and slang clean on each block; waivers: one inline in each register file (`km_axil_regs.sv`, `sig_regs.sv`, `meter_regs.sv`) for the byte-lane address bits the word-index function ignores, and in `rtl/sig/` and `rtl/meter/` one file waiver each for the monitor constants of `km_pkg` that the reused primitives bring in unused; every `.sv` file matches `verible-verilog-format --column_limit=110` |
| elaboration | `make elab` | no latch, combinational loop, undriven or multiply driven net in any block |
| unit tests | `make test` | benches for the glitch filter, edge qualifier, strobe sampler, skew aligner (MAX_SKEW 1, 4, 7), comparator, capture ring with readout (DEPTH 8 and 256), register file (two parameter sets), monitor control, each against its own model written from the specification |
| top-level tests | `make test` | 68 runs of `tb/top` and `tb/top_small` against the reference model `tb/top/km_ref_pkg.sv` (list below); `tb/refcheck` checks the model alone against hand-computed cases |
| coverage | `make coverage` | line 100% (106/106 points) and branch 100% (202/202) over the monitor's files after 5 excluded ranges (constant functions of the register file, each with its reason in `tests/coverage_waivers.txt`); every cover point hit |
| proofs | `make formal` | every task of the three blocks proven or reached (57 tasks: k-induction or PDR, first result wins), none bounded; see `formal/README.md` |
| mutants | `make mutants` | 30 planted faults drawn with `shuf` (seed in `tests/mutants.md`), 15 in control logic: 27 killed by their test, 3 proved equivalent with eqy, none waived |
| layout | `make pnr`, `make pnr_report` | at 2,500 ps with 50 ps clock uncertainty for setup and hold and delays on all synchronous ports, extracted parasitics (`6_final`): setup WNS +605.7 ps at WC, +832.7 ps at BC; hold WNS +54.2 ps at WC, +3.2 ps at BC; TNS 0 and no violating endpoint at either corner; router DRC violations 0; unrouted nets 0; 21,602 cells without fill, tap and decap (59,275 in all); die 10,930.5 um2 |
| gate level | `make gatesim` | on that routed netlist: `gatesim_top` (`diverge`, seed 1) passed with the RTL's figures (divergence latency 6 cycles, pre-trigger records intact, 1.00 beats per cycle); `gatesim_reset` (Icarus, platform cell models, from all-X): every control output known after reset, 298 checks, 0 errors |

Targets, as measured by `make test` on the two top-level benches (every top test prints them; a miss fails the
test):

| target (specification) | measured |
|---|---|
| false divergences with glitches of up to FILTER_LEN-1 samples on every pin: 0 | 0 in all 68 runs |
| divergence flagged within 8 core cycles of the later sample of its pair | 6 cycles on every measured divergence (36 runs; the specification's figure) |
| all pre-trigger records intact | intact in all 68 runs, including overflow under TREADY held low |
| stream: one beat per core cycle while TREADY is high | 1.00 beats per cycle |

Top-level tests (`tests/cases/top.txt`, `tests/cases/top_small.txt`, each checked against the reference model):
`match` (thousands of bus cycles, glitches on every pin, skew -MAX_SKEW..+MAX_SKEW, software trigger), `diverge`
(every skew, several sample offsets), `random`, `skew_max` (MAX_SKEW held, then MAX_SKEW+1), `glitch`
(FILTER_LEN-1 versus FILTER_LEN samples on data and clock), `trig_first` (trigger in the first armed cycle after
reset), `backpressure` (POST_LEN beyond the free ring with TREADY held low, and a slow TREADY that keeps up),
`bad_access`, `cfg_armed`, `arm_busy`, `arm_minmax` (ARM refused with MIN_PERIOD above MAX_PERIOD, then a legal
ARM), `after_end` (both boards run on for thousands of bus cycles after the capture, with a divergence; every
result register read twice, events and `o_irq` unchanged), `bus_stop` (A, B, both, before and after the
trigger), `period` and `period_max` (edges just below MIN and above MAX), `reset_op` (reset while armed,
mid-transaction and mid-stream), `rand_init`.

## Companion blocks: status

| check | make target | signature analyzer (`kestrel_sig`) | period and duty meter (`kestrel_meter`) |
|---|---|---|---|
| lint, elaboration | `make lint elab` | clean | clean |
| unit tests | `make test` | 62 runs: front end (27, with the gate behind it for the filter-bound rate), gate control (20, GATE_W 32 and 4) and LFSR bank (15), each against its own model | 46 runs: channel (22, FILTER_LEN 2 and 8), divider (13, exact 128-bit reference quotients, CHANNELS 4 and 8) and result/stream unit (11, FIFO_DEPTH 4 and 2) |
| top-level tests | `make test` | 71 runs of `tb/sig_top` at CHANNELS 16, 1 and 32 with a board model (counters, pattern, stuck and windowed nodes, ringing clock, glitches on every probe, START/STOP from its own counter, faulty-board variant) against a reference model that computes every signature from the bits the board drove: single and continuous mode, START = STOP, every edge polarity, every sample offset, qualifier, MAX_GATE timeout, NO_CLOCK, CLOCK_FAST and its saturation, reference compare and UNSTABLE, bad access, reset in operation, random initial state | 79 runs of `tb/meter_top` at CHANNELS 4, 1 and 8 with oscillator models (32.768 kHz, 1.8432, 3.579545, 14.31818 and 20 MHz, duty, jitter, drift, glitches, stuck, a late-resolving first synchronizer flop) against a cycle reference model: both gate modes, GATE_PERIODS 1 and 65536, every channel at once, STUCK high and low, OUT_OF_RANGE, OVERRUN, DROPPED under held TREADY, bad access, reset in operation, random initial state |
| coverage | `make coverage` | line 100% (69/69), branch 100% (100/100) after 6 excluded ranges (constant functions, the gate state case's unreachable default arm) | line 99.3% (143/144), branch 99.5% (193/194); not hit: the `default` arm of `meter_regs.sv:347` (a write commits only for the offsets that have their own arm) and the saturation branch of `meter_channel.sv:96` (2^32 cycles without a rise) |
| proofs | `make formal` | gate control (legal transitions, no result without START then STOP, GATE_TIMEOUT exactly at MAX_GATE, clock decisions) at GATE_W 4/6; LFSR bank equal to a bitwise reference LFSR at CHANNELS 1/2/32; result path at CHANNELS 1/2 | divider engine (dividend = quotient x divisor + remainder, remainder < divisor) at 4x4 to 6x6, 8x4, 4x8; round-robin no starvation at CHANNELS 1..8; result FIFO never overflows at DEPTH 2..16 |
| synthesis and timing | `make pnr BLOCK=... FLOW_TARGET=...`, `make pnr_report KM_REPORT_STAGE=...` | `make pnr BLOCK=sig` to the end (after the hold margin of `syn/sig/config.mk` was added, rerun from clock-tree synthesis on the same placement), `make pnr_report BLOCK=sig`: setup WNS +681.2 ps (WC), +1247.6 ps (BC); hold WNS +89.5 ps (WC), +15.9 ps (BC); no violating endpoint; router DRC 0, unrouted nets 0; 10,465 cells without fill (24,483 in all) | `make pnr BLOCK=meter FLOW_TARGET=cts` (clock-tree synthesis rerun with the hold margin of `syn/meter/config.mk` on the same placement), `make pnr_report BLOCK=meter KM_REPORT_STAGE=4_cts` (placement parasitics; not routed): setup WNS +159.7 ps (WC), +881.2 ps (BC); hold WNS +65.7 ps (WC), +9.9 ps (BC); no violating endpoint; 69,027 cells without fill (71,823 in all) |

Signature analyzer targets (`make test`, `tests/cases/sig_top.txt`): zero wrong signatures with glitches of up
to FILTER_LEN-1 samples on every input (0 in every run that checks signatures; 5 runs that check none print
`unmeasured`); every clock edge at the filter's bound taken (600 of 600 at CHANNELS 16, 1 and 32); filtered
STOP edge to results readable: 2 + max(SAMPLE_OFFSET, 0) cycles on every measured gate, the specification's
table, so the 4-cycle target is met for offsets -8..+2 and missed for +3..+7 (5 to 9 cycles; known issue
below).

Meter targets (`make test`, `tests/cases/meter_top.txt`): mean-period, frequency and duty error against the
oscillator models' true transitions within the specification's bound on every measured gate (worst ratio to
the bound 0.987, 0.982 and 0.651; with the late-resolving synchronizer flop, against the full bound, 0.597,
0.597, 0.201); every quotient equal to the model's exact value (0 mismatches); zero false STUCK or
OUT_OF_RANGE with glitches of up to FILTER_LEN-1 samples on every input (0 and 0 in all four glitch runs).

## Known issues

Each entry: what, and why. Tests that fail and do not fail CI are listed by name in `tests/cases/known_issues.txt`
(none at present).

Monitor:
- The hold closure rests on a 10 ps hold margin and an 80 ps uncertainty on the SRAM macro's clock pin in the
  post-global-route repair only (`syn/ram_hold_margin.tcl`); the worst fast-corner hold slack after detailed
  routing is +3.2 ps. Without that margin the same flow ended at -2.4 ps hold at BC (51 flop-to-flop endpoints).
  The figures in the status table are from `make pnr` run from synthesis on this state of the repository
  (21.5 min with `JOBS=8`), and `make gatesim` on its netlist.
- `make gatesim` runs the netlist in Verilator with the project's one-line model of the ASAP7 flop
  (`tb/gate/asap7_dff_verilator.v`): with the platform's flop model Verilator mis-evaluated the netlist (o_irq
  high after reset) where Icarus, on the same models, did not. Icarus is used only for the reset check, since it
  races between flops at different clock-buffer depths in this netlist. One top-level test runs at gate level.
- Coverage counts Verilator's points only: continuous assignments and the wiring of `km_pin_frontend` and the
  tops carry no line point. A cover point counts as hit when any of its instances in any bench hits it.
- The AXI4-Lite write is decoded, byte-merged and range-checked in the cycle of its last handshake, straight from
  the input ports into every register enable, because the specification makes fields change at that edge; setup
  is met with +605.7 ps, but it is the longest input path of the block.
- The 32-bit cycle, pair and mismatch counters are never driven to saturation in simulation (too many cycles);
  only their increments and clears are checked. The 16-bit violation counter's saturation is tested.
- The capture ring proofs run at DEPTH 4 and 8; at DEPTH 256 neither engine finished within 300 s.
- The aligner's FIFO bound is proven unit by unit (front-end and sampler output rate, then the aligner under that
  rate as an assumption), not as one combined model; the aligner's data-order proof covers data and VIOL, not the
  stamp, delta and skew fields.
- The top-level bench measures divergence latency only where `o_trigger` or the DIVERGED event rises from low
  (it clears DIVERGED after each divergence); a divergence arriving while DIVERGED is still set is not measured.
- Top-level clock glitches are placed only where they cannot add or remove a filtered edge; a FILTER_LEN pulse on
  the clock is tested as an edge under the period rule.
- Mutants: six (m02, m05, m09, m12, m14, m25) are killed only by RTL assertions that end the run before the
  bench's own verdict; m07 and m26 are proved equivalent in a harness of the monitor control and the aligner, not
  on the whole `kestrel_match` (an eqy run on the top level did not finish in 600 s); m13 (the strobe sampler's
  valid flop without reset) shows only at unit level, and the test that kills it (`reset_armed`) was written
  after reading the mutated line.
- The AXI4-Lite channel logic (address and data holding registers, write response, read handshake) is the same
  text in `km_axil_regs.sv`, `sig/sig_regs.sv` and `meter/meter_regs.sv`; only the decode differs. It belongs in
  one shared slave-port module; moving the monitor's copy now would change the laid-out netlist and the line
  numbers of six mutants, so it waits for the next change to the register files.
- The three top-level benches (`tb/top`, `tb/sig_top`, `tb/meter_top`) each have their own AXI4-Lite master
  model, written separately; they are not yet one shared model in `tb/common/`.
- In the earlier planted-fault table (`tests/planted_faults.md`), four kills come only from RTL assertions, and
  `rand_init_2` misses the TRIG_CAUSE fault when its random power-up value is 0.

Signature analyzer:
- Missed target: results readable 2 + max(SAMPLE_OFFSET, 0) core cycles after the filtered STOP edge, so the
  4-cycle target is missed for SAMPLE_OFFSET +3..+7 (5 to 9 cycles). A positive offset samples data that the board
  has not produced when the clock edge is filtered, so the last clock edge of a window can only be shifted in D
  cycles later; no re-timing of the result path removes that wait.
- Proofs are scaled (gate at GATE_W 4 and 6, LFSR bank at CHANNELS 1, 2 and 32, result path at CHANNELS 1 and
  2); the clock-decision tasks are proven by abc pdr alone (k-induction's step fails with the present helpers);
  the result proof does not cover the MISMATCH and UNSTABLE masks, the fast-clock count or the selected-channel
  read-out (the benches check those).
- The front-end bench checks that outputs hold between edges in a cycle where the configuration changes only in
  its `registers` test. The specification implies, without saying it in one sentence, that a delayed edge pulse
  keeps the edge select of the cycle it was formed in; model and RTL agree on that reading.
- `fast_saturate` checks CLOCK_FAST_COUNT after CLEAR only as below 16 in the test itself (the reference model
  compares the exact value of every read).

Period and duty meter:
- Laid out only to clock-tree synthesis (synthesis, placement, clock tree and their timing reports); global
  and detailed routing of its about 69,000 cells were not run, so it has no routed timing or DRC figure. The block is large for its function: every flop maps to DFFHQx4, the stream FIFO
  holds four 512-bit records in flops, and the 10 ps hold margin at clock-tree repair added about 10,700 hold
  buffers.
- Proofs are scaled: the division engine at DIVISOR_W x QUO_W 4x4, 5x5, 6x6, 8x4 and 4x8 (the block uses 48x48;
  7x7 and 8x8 did not finish in 300 s); `meter_divider`'s operand selection and sequencing are not proven; the
  FIFO at WIDTH 2; that `meter_result` never pushes into a full FIFO is not proven; the engine proof assumes
  that start and abort never come in the same cycle (the divider never does so; the specification is silent).
- Not reached in simulation time: the 32-bit counters' saturation (OOR, OVERRUN, STUCK, the cycles-since-rise
  counter, `meter_channel.sv:96`), GATE_NUMBER wrap, RESULT_COUNT wrap, a 65536-period gate at 32.768 kHz (run at
  20 MHz instead; the crystal runs a 256-period gate and a 10 ms time gate), SUM_PERIOD and SUM_HIGH above 2^32
  at top level.
- The top bench measures against the oscillators only the records that reach the stream (dropped records are
  checked through the result bank); `reset_op_s104` leaves one gate unmeasured (opened by the filter's first high
  level after a reset, which no oscillator edge made; the bench prints it). Its AXI4-Lite master has one write
  and one read outstanding and never varies AWREADY timing. Unit benches do not check outputs while reset is
  low (the specification does not define them); the divider unit bench runs CHANNELS 4 and 8, not 1.
