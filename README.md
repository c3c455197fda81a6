# kestrel-match

A lockstep compare monitor in synthesizable SystemVerilog (release 1.0) and its companion blocks for the same
user: a signature analyzer, a period and duty meter, a vector replay sequencer, a Z80 bus-cycle decoder and a
ROM dump reader. One 400 MHz clock; target library ASAP7.

| block | top module | what it does | specification |
|---|---|---|---|
| monitor (`match`) | `kestrel_match` | watches an original vintage board (side A) and a replica of one of its chips (side B) pin for pin, pairs their bus cycles through clock noise, glitches and up to MAX_SKEW (4) cycles of lead or lag, flags the first real divergence, keeps a pre/post-trigger trace of 128-bit records in one SRAM macro and streams it out on AXI4-Stream | `doc/spec.rst` |
| signature analyzer (`sig`) | `kestrel_sig` | field-service signature analysis: CHANNELS (16) board nodes each get a 16-bit LFSR signature (x^16 + x^12 + x^9 + x^7 + 1) over a START/STOP gated window of board clocks; MISMATCH and UNSTABLE masks, the selected signature as four field-service characters | `doc/sig.rst` |
| period and duty meter (`meter`) | `kestrel_meter` | reciprocal counting of CHANNELS (4) oscillators against the core clock: per gate the sums, extremes and square sum of periods and high times (shared squarers); one shared divider gives mean period, duty and frequency; results in registers and as AXI4-Stream records from an SRAM macro | `doc/meter.rst` |
| vector replay sequencer (`replay`) | `kestrel_replay` | drives an original chip from recorded vectors (DRIVE, OE, EXPECT, CARE per pin, 256 in an SRAM macro) under a sequence table, with a programmable timing set (PERIOD, drive edge, NRZ/RZ/R1 pulse window, strobe window), compares the responses pin by pin and streams fail or capture records | `doc/replay.rst` |
| bus-cycle decoder (`busdec`) | `kestrel_busdec` | watches a Z80's pins and turns them into one record per bus cycle (fetch, memory and I/O read/write, interrupt acknowledge, refresh) with T-states, wait states, prefix flag and timestamp, state records, protocol checks, address windows, a trigger and trace modes; records through an SRAM macro FIFO | `doc/busdec.rst` |
| ROM dump reader (`romread`) | `kestrel_romread` | reads a 2716..27C080 or 27C1024-style ROM in a socket with programmed timing (pulsed or static), SAMPLES-agreeing samples and a READS majority per address, CRC-32, byte sum, blank check and float test, and streams the contents with TKEEP | `doc/romread.rst` |

Each block is usable alone, with its own top level, specification, tests and flow settings. Every register file
sits on the one AXI4-Lite slave port `km_axil_slave` (`doc/axil_slave.rst`): requests are registered before any
decode, a write takes effect and BVALID rises one cycle after its last handshake, a read returns the value of the
cycle after its AR handshake. The error rules are the monitor's: SLVERR for an unmapped offset, a read-only
register and a configuration write while running. The companions reuse the monitor's synchronizer
(`km_sync_2ff`), glitch filter (`km_glitch_filter`) and RAM wrapper (`km_ram_1rw`) by file list.

Changes to the monitor since release 1.0: its register file now uses the shared slave port, so every register
access takes one core cycle more (a field changes, and BVALID rises, at the edge after the later AW/W handshake;
command pulses follow one cycle later than before; reads return the value of the cycle after the AR handshake;
`doc/spec.rst`, "Register access timing"). TRIG_INDEX now counts pair records from the arm also when
CLEAR_COUNTERS is written while armed (before, it counted from the clear; `doc/spec.rst`, "Monitor control").
Nothing else in its function changed.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the monitor and the shared primitives (`km_sync_2ff`, `km_glitch_filter`, `km_ram_1rw`, `km_axil_slave`), one module per file, `km_pkg.sv`, `rtl.f` (synthesis list), `sim.f` (adds the project's SRAM macro model), `lint_waivers.vlt` |
| `rtl/<block>/` | a companion block: its package, units, top, `files.f` (with the shared files it uses) and lint waivers |
| `rtl/model/` | the project's simulation models of the SRAM macros used (`fakeram_256x128`, `fakeram7_64x256`) |
| `tb/<bench>/` | one self-checking bench per folder (`files.f`, top `tb_<bench>`); `tb/common/` the shared bench package, clock/watchdog module, and the one AXI4-Lite master model every bench uses (`km_axil_master_pkg.sv`, bundle `km_axil_if.sv`) |
| `tb/axil_slave/` | unit bench of the shared slave port against its own model |
| `tb/top/`, `tb/top_small/` | the monitor's top-level bench (board and replica models, the shared master with a bus observer feeding the reference model `km_ref_pkg.sv` at each write's commit edge, AXI4-Stream sink) at the default parameters and at WIDTH 8, FILTER_LEN 2, MIN_PERIOD 6, MAX_PERIOD 1024, MAX_SKEW 2, DEPTH 16 |
| `tb/<block>_<unit>/`, `tb/<block>_top*/` | the companions' unit benches and top-level benches with their parameter variants |
| `tb/gate/` | gate-level release checks on routed netlists (`make gatesim`) |
| `tests/cases/` | test lists (`<bench> <test> <plusargs>`), `known_issues.txt`, the mutant lists `mutants*.tsv` |
| `tests/` | test runner, coverage script and exclusions, mutant runner and tables (`mutants.md`), eqy proofs of equivalent mutants (`equiv/`) |
| `formal/` | SymbiYosys proofs of every block and of the slave port (`formal/README.md`) |
| `syn/`, `syn/<block>/` | OpenROAD-flow-scripts settings and timing constraints per block; `syn/flow_report.tcl` the sign-off figures; `syn/cts_repair.tcl` the clock-tree repair with a larger hold-buffer budget; `syn/ram_hold_margin.tcl` the post-global-route hold margin at SRAM macros |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with yices, bitwuzla and abc, eqy.
`.ci/run` checks for each of them and fails if one is missing.

The test command (what CI runs):

    make lint elab test formal coverage mutants

The whole command took 78 min in `.ci/run` on a clean clone with an empty HOME, on an 8-core machine running
nothing else: lint and elaboration of the six blocks, 714 test lines (713 passed, 0 failed, and the one line of
the known-issues list failing as listed), 90 proof tasks (all PASS), coverage (every bench rebuilt, every line
rerun), 150 mutants (monitor 517 s, signature analyzer 233 s, bus-cycle decoder 257 s, replay sequencer 879 s,
ROM reader 696 s).

- `make lint`: Verilator `-Wall` and slang on each block (`BLOCKS`, default `match sig meter replay busdec
  romread`), and Verible's format check on every `.sv` file.
- `make elab`: Yosys reads each block and fails on any latch, combinational loop, undriven or multiply driven
  net.
- `make test`: builds every bench once with Verilator (`--assert`, `--x-initial unique`) and runs each line of
  `tests/cases/*.txt` from random initial state (`+verilator+rand+reset+2`) on its fixed seed, `TEST_JOBS` at a
  time; prints the measured targets (`TARGET` lines) and a `N passed, N failed` line.
  `TESTLISTS="tests/cases/sig_top.txt"` runs one list.
- `make formal`: every SymbiYosys task, `FORMAL_JOBS` (4) at a time (`formal/README.md`); fails on FAIL, ERROR
  and on any undecided task.
- `make coverage`: every bench rebuilt with line, branch and user coverage, every test line run, the data merged
  and reported per RTL file (`tests/coverage.sh`); fails below 90% line or branch coverage for any block, on a
  wrong exclusion (`tests/coverage_waivers.txt`, one reason each) and on a cover point never hit. Verilator counts
  statements in procedural blocks, not continuous assignments.
- `make mutants`: the planted one-line faults (deliberate test bugs, `tests/mutants.md`), each applied to a copy
  of the RTL and run against its test line, or proved equivalent with eqy.
- `make pnr BLOCK=<block>` (optionally `FLOW_TARGET=<stage>`): the OpenROAD flow on ASAP7 into `build/pnr`;
  `make pnr_report BLOCK=<block>` (optionally `KM_REPORT_STAGE=<stage>`) prints per corner setup and hold WNS/TNS
  and violator counts; the same by path class (input port to register or macro, register to output port, input
  to output, internal, asynchronous input under its bound) and the worst of all paths from the synchronous
  inputs and to the outputs; per asynchronous group (`KM_ASYNC_GROUPS` in the block's `config.mk`) the bound's
  slack and the least and greatest delay to the first synchronizer flop and their spread; then router DRC count,
  unrouted nets, cells and area. It fails on a missing report, a group that matches no port, or an endpoint that
  fits no class. Release only, not part of CI.
- `make gatesim BLOCK=<block>`: after `make pnr`, the block's top-level bench on the routed netlist (one test)
  and a start-from-X reset check in Icarus (`tb/gate/`), for all six blocks. Release only, not part of CI.

Timing constraints (`syn/constraints.sdc`, `syn/<block>/constraints.sdc`): one 2.5 ns clock with 50 ps of
uncertainty for setup and hold. Every synchronous input may change from the clock edge itself to 750 ps after it
(`set_input_delay -min 0 -max 750`) and is driven by a BUFx2 cell; every synchronous output is needed 750 ps
before the next edge and must hold 25 ps after it (`set_output_delay -max 750 -min -25`, the receiving flop's
hold) into 4 fF. The asynchronous inputs (board pins, trigger and probe inputs) have no clock relation, so hold is
not checked on them (the one timing exception, with its reason in each file); instead their delay to the first
synchronizer flop is bounded to 500 ps, a fifth of a sample, with clock latency ignored, so the pins of one bus
keep their relative timing to within a sample. Because an input may change at the edge, every synchronous input,
the reset among them, needs about 120 ps of hold buffers at the fast corner behind the block's clock tree;
`syn/cts_repair.tcl` gives the clock-tree repair a budget of 60% of the cells for them (with the flow's default
of 20% the repair ran out of buffers in both blocks tried, the ROM reader and the signature analyzer).

## Status

What was run for this state of the repository, and what it showed. The CI figures (tests, proofs, coverage,
mutants) are from the `.ci/run` named above; the layout figures name their `make pnr` run.

### Monitor (release 1.0, register timing changed as above)

| check | make target | result |
|---|---|---|
| lint, elaboration | `make lint elab` | clean (waivers: the byte-lane address bits the word-index function ignores, inline in each register file; in each companion one file waiver for the monitor constants of `km_pkg` that the reused primitives bring in unused) |
| unit tests | `make test` | glitch filter, edge qualifier, strobe sampler, skew aligner (MAX_SKEW 1, 4, 7), comparator, capture ring with readout (DEPTH 8 and 256), register file (two parameter sets, on the shared master), monitor control, each against its own model; the shared slave port (27 runs, ADDR_W 8 and 12: every AW/W order, gaps, held-low BREADY/RREADY, a read and a write in flight, reset mid-transaction; latencies measured: 1 cycle to the field change and BVALID, 1 to RVALID, 3 cycles between back-to-back accesses) |
| top-level tests | `make test` | 73 runs of `tb/top` and `tb/top_small` against the reference model (list below); `tb/refcheck` checks the model alone |
| coverage | `make coverage` | line 100% (108/108 points) and branch 100% (202/202) over the monitor's files (with the shared primitives and the slave port) after the excluded ranges of `tests/coverage_waivers.txt` (constant functions, each with its reason); every cover point hit |
| proofs | `make formal` | glitch filter, edge qualifier (with the violation count after a clear), pin front end, strobe sampler, skew aligner, capture ring, and the shared slave port (every accepted request gets exactly one response, in order per channel; no ready while its holding register is full); see `formal/README.md` |
| mutants | `make mutants` | 30 planted faults (seed in `tests/mutants.md`), 15 in control logic; six rows moved with the register file's move to the shared port (five within `km_axil_regs.sv`, m02 to `km_axil_slave.sv`, where its text now stands): 27 killed by their test, 3 proved equivalent with eqy, none waived |
| layout | `make pnr`, `make pnr_report` | run to the end from a clean clone of this RTL (the RTL has changed since only in assertions; 51 min on 4 cores), extracted parasitics: setup WNS +407.4 ps (WC), +465.2 ps (BC); hold WNS +63.3 ps (WC), +1.0 ps (BC); no violating endpoint. Port paths: hold from the synchronous inputs +236.9 ps (WC), +51.0 ps (BC), to the outputs +283.4, +100.3 ps. Asynchronous inputs: bound met (worst slack +425.7 ps), delay to the first flop 51.8 to 62.6 ps (WC); spread side A 10.6 ps, side B 6.7 ps (WC), 3.2 and 1.1 ps (BC). DRC 0; unrouted 0; 23,222 cells without fill, 4,150 of them hold buffers |
| gate level | `make gatesim` | on the routed netlist of that run (`6_final.v`): `gatesim_top` (`diverge`, seed 1) passed with the RTL's figures (latency 6 cycles, pre-trigger records intact, 1.00 beats per cycle, 0 false divergences); `gatesim_reset` (Icarus, platform cell models, from all-X): every control output known after reset, 298 checks, 0 errors |

Monitor targets (`make test`, the two top-level benches; a miss fails the test): 0 false divergences in each of
the 73 runs; glitches of up to FILTER_LEN-1 samples were injected on every pin of both sides in 34 of them
(`match`, `diverge`, `random`, `skew_max`, `rand_init`, `clear_trig`; TARGET `glitched_pins`), on every pin but
one of side B in the 4 `glitch` runs, and on no pin in the other 35; divergence flagged 6 core cycles after the
later sample of its pair (required at most 8; 41 runs); all pre-trigger records intact (73 runs, including
overflow under TREADY held low); stream 1.00 beats per cycle while TREADY is high.

Top-level tests (`tests/cases/top.txt`, `top_small.txt`): `match`, `diverge` (every skew, several sample offsets),
`random`, `skew_max` (MAX_SKEW held, then MAX_SKEW+1), `glitch` (FILTER_LEN-1 versus FILTER_LEN samples on data
and clock), `trig_first` (trigger in the first armed cycle after reset), `backpressure` (POST_LEN beyond the free
ring with TREADY held low, and a slow TREADY), `bad_access`, `cfg_armed`, `arm_busy`, `arm_minmax`, `after_end`,
`bus_stop`, `period`, `period_max`, `reset_op` (reset while armed, mid-transaction and mid-stream), `rand_init`,
`clear_trig` (CLEAR_COUNTERS while armed, then a MISMATCH or SOFTWARE trigger: TRIG_INDEX counts from the arm).

### Signature analyzer and period and duty meter

| check | make target | signature analyzer (`kestrel_sig`) | period and duty meter (`kestrel_meter`) |
|---|---|---|---|
| unit tests | `make test` | 62 runs: front end, gate control, LFSR bank, each against its own model | 49 runs: channel (FILTER_LEN 2 and 8, with a squarer stand-in), divider (exact reference quotients), result and record store (FIFO_DEPTH 8 and 32), squarer (every square against an independent product) |
| top-level tests | `make test` | 73 lines of `tb/sig_top` at CHANNELS 16, 1 and 32 (board model with ringing clock, glitches on every probe, faulty-board variant; reference model of every signature and of the slave port, every AXI output compared each cycle) | 93 lines of `tb/meter_top` at CHANNELS 4, 1, 8 and 6 (two squarers) with oscillator models against a cycle reference model: both gate modes, every channel at the filter's bound at once with every square sum checked (`bound`), a full 32-record store drained beat by beat (`fifo_full`), EVENTS cleared only in written bytes (`events_strobe`), STUCK, OUT_OF_RANGE, OVERRUN, DROPPED, bad access, reset in operation, random initial state |
| coverage | `make coverage` | line 100% (70/70), branch 100% (96/96) | line 100% (163/163), branch 99.6% (257/258); not hit: the saturation branch of `meter_channel.sv:103` (2^32 cycles without a rise) |
| proofs | `make formal` | gate control, LFSR bank, result path (scaled) | divider engine (scaled), round-robin arbiter, shared squarer (no period lost or squared twice, every waiting channel granted within N-1 cycles), chunk FIFO |
| mutants | `make mutants` | 30 planted faults drawn with `shuf` (seed in `tests/mutants_sig.md`), 15 in control logic: 30 killed (sig18 and sig28 only by RTL assertions); the tests `cmd_bytes` and `fast_run` were written for the survivors sig09 and sig14 after reading their lines | `make mutants MUTANT_BLOCKS=meter` (not in the default run): 30 drawn (`tests/mutants_meter.md`): 25 killed (met09, met11, met12, met19, met26, met30 only by RTL assertions; `tb/meter_sq_pipe` and `events_strobe` written for met16 and met14), met18 and met21 waived as equivalent by reading (not proven), met04, met10 and met13 survive (judged equivalent, not proven): the list fails |
| size | `make pnr BLOCK=meter FLOW_TARGET=synth` | - | 43,942 cells after synthesis (8,331 flops) against the budget of at most 30,000 after the whole flow: missed (known issues) |
| layout | `make pnr BLOCK=...`, `make pnr_report` | to the end from a clean clone of this RTL (44 min on 2 cores), extracted parasitics: setup +428.4 ps (WC, the asynchronous inputs' bound), +466.5 ps (BC); hold +86.9 ps (WC), +15.9 ps (BC); no violating endpoint; port hold from the inputs +185.3 / +49.1 ps (WC / BC), to the outputs +194.5 / +66.3 ps; probe bus delay 52.1 to 60.6 ps, spread 8.5 ps (WC), 2.1 ps (BC); DRC 0, unrouted 0, 11,460 cells without fill | not run past synthesis on this RTL |
| gate level | `make gatesim BLOCK=... NETLIST=...` | on the routed netlist of that run: `single` passed (0 wrong signatures of 64, latency 2 cycles); reset check 232 checks, 0 errors | on a synthesis netlist of this RTL (`1_2_yosys.v`, 43,942 cells): `periods` passed (96 quotients, 0 mismatches); reset check 265 checks, 0 errors |

Signature analyzer targets (`tests/cases/sig_top.txt`): zero wrong signatures with glitches of up to
FILTER_LEN-1 samples on every input; every clock edge at the filter's bound taken (600 of 600 at CHANNELS 16, 1
and 32); the window's last sample (the filtered STOP edge, or the sample point D cycles after it for a positive
offset D) to results visible: 2 cycles at every offset -8..+7 at CHANNELS 1, 16 and 32 (required at most 4; TARGET
`sig_last_sample_to_results`, and `sig_last_sample_to_results_read` from register polls).

Meter targets (`tests/cases/meter_top.txt`): mean-period, frequency and duty error against the oscillator
models' true transitions within the specification's bound on every measured gate (worst mean-period ratio to the
bound 0.998); every quotient equal to the model's exact value (10,518 checked, 0 mismatches); every square sum at
the squarers' worst case equal to the model's (0 mismatches; worst wait N-1: 3 at CHANNELS 4, 7 at CHANNELS 8);
zero false STUCK or OUT_OF_RANGE with glitches of up to FILTER_LEN-1 samples.

### Vector replay sequencer, bus-cycle decoder, ROM dump reader

| check | make target | replay sequencer (`kestrel_replay`) | bus-cycle decoder (`kestrel_busdec`) | ROM dump reader (`kestrel_romread`) |
|---|---|---|---|---|
| unit tests | `make test` | 28 lines: sequencer with prefetch, timing generator, compare, each against its own model | 29 lines: front end (FILTER_LEN 2 and 8), cycle decoder (with RFSH falling before and after a fetch's MREQ rise, `rfsh_order`), filter/trigger, each against its own model | 13 lines: sequencer, sampler, CRC/sum unit (bitwise CRC from the definition; check value 0xCBF43926 for "123456789") |
| top-level tests | `make test` | 54 lines at WIDTH 32 and 8: a register-file/counter chip on a tri-state bus with output delays, driven only through `o_dut_drive`/`o_dut_oe` (stuck, slow, wrong-word variants); READ_ADDR writes without byte lane 0 (`readback_strobes`); AXI4-Stream source with TVALID gaps and sink with random and held-low TREADY; reference model checking every output every cycle | 32 lines at FILTER_LEN 2 and 4: a Z80 bus-functional model running instruction sequences (every prefix, HALT, INT, NMI, BUSRQ/BUSAK, RESET, WAIT generator, pin delays with RFSH's fall at T3 drawn apart from MREQ's rise, CLK ringing, glitches, faulty board) at 2.5, 4, 8 and 20 MHz CLK; directed fetches with RFSH one sample before MREQ's rise and one sample after it next to a FILTER_LEN-1 sample MREQ glitch (`rfsh_early`, `rfsh_glitch`); reference model of every record, counter and register | 53 lines at ADDR_W 11, 16, 20 and DATA_W 8, 16: ROM model from published read timing (access from address, CE and OE, float time, data undefined until valid), pull-ups, weak bits, stuck-low and shorted pins; cycle reference model of every beat, TKEEP, CRC, sum and event |
| coverage | `make coverage` | line 100% (110/110), branch 100% (164/164), no exclusion; every cover point hit | line 100% (95/95), branch 100% (160/160), no exclusion; every cover point hit | line 100% (84/84), branch 100% (148/148), no exclusion; every cover point hit |
| proofs | `make formal` | period exactly PERIOD in every state; slot order against a reference successor; pins released in the cycle after STOP or the end; the load never writes past DEPTH-1 (WIDTH 8, DEPTH 4/8, SEQ_LEN 2/3) | cycle decoder state machine (one record per strobe pair); filter and trace (stop POST_COUNT records after the trigger); records FIFO never overflows and drops exactly when full (DEPTH 4/8/256) | sequencer timing (every address exactly its programmed cycles, CE/OE never low outside a read, address stable while OE is low); packer never loses or repeats a word; FIFO never overflows |
| mutants | `make mutants` | 30 planted faults drawn with `shuf` (`tests/mutants_replay.md`), 15 in control logic: 29 killed (rep04 by an RTL assertion, before the bench's verdict), rep02 proved equivalent with eqy, none waived; `readback_strobes` was written for the survivor rep28 after reading its line | 30 drawn (`tests/mutants_busdec.md`), 15 in control logic (the 15th by a fixed fill rule: the cap of 3 lines per file leaves 14): 29 killed (bd10 only by an RTL assertion), bd22 proved equivalent with eqy, none waived | 30 drawn (`tests/mutants_romread.md`), 15 in control logic: 28 killed (rom05, rom07, rom08, rom11, rom14, rom20, rom21 and rom29 by RTL assertions, before the bench's verdict), rom10 and rom12 proved equivalent with eqy, none waived |
| layout | `make pnr BLOCK=...`, `make pnr_report` | to the end from a clean clone of this RTL (65 min on 2 cores), extracted parasitics: setup +430.1 ps (WC, the asynchronous inputs' bound), +467.1 ps (BC); hold +62.9 ps (WC), +5.6 ps (BC); no violating endpoint; port hold from the inputs +193.5 / +46.1 ps (WC / BC), to the outputs +262.7 / +108.7 ps; response pins' delay 52.2 to 59.2 ps, spread 7.0 ps (WC), 1.4 ps (BC); DRC 0, unrouted 0, 22,858 cells without fill (3,789 hold buffers) | to the end from a clean clone with this RTL (73 min on 2 cores of a machine running other jobs): setup +392.3 ps (WC, the bound), +449.1 ps (BC); hold +70.2 ps (WC), +8.0 ps (BC); no violating endpoint; port hold from the inputs +215.3 / +61.7 ps, to the outputs +265.9 / +108.9 ps; Z80 pins' delay 40.1 to 98.9 ps, spread 58.8 ps (WC), 26.3 ps (BC); DRC 0, unrouted 0, 14,303 cells without fill (3,696 hold buffers: 3,507 at clock-tree repair, 189 after global routing) | to the end (19 min on 2 cores): setup +410.2 ps (WC, the bound), +457.0 ps (BC); hold +87.8 ps (WC), +18.0 ps (BC); no violating endpoint; port hold from the inputs +148.1 / +33.2 ps, to the outputs +180.6 / +56.4 ps; data pins' delay 51.9 to 84.3 ps, spread 32.3 ps (WC), 12.7 ps (BC); DRC 0, unrouted 0, 7,493 cells without fill (1,777 hold buffers) |
| gate level | `make gatesim BLOCK=... NETLIST=...` | on the routed netlist of that run: `capture_all` passed (1,280 records at PERIOD 4, none dropped; 170,484 checks, 0 errors); reset check 2,608 checks, 0 errors | on the routed netlist: `cycles_20m` passed (0 missed and 0 false of 860 bus cycles, record latency 3 cycles); reset check 430 checks, 0 errors | on the routed netlist: `pulsed` passed (0 wrong bytes, none lost or repeated, CRC equal to the model's, every address step exact); reset check 1,156 checks, 0 errors (a first run on a synthesis netlist found TKEEP and TLAST unknown after reset; the packer now resets them) |

Replay targets (`tests/cases/replay_top.txt`): every period exactly PERIOD core cycles at PERIOD 4 through every
instruction, repeat, pass and wait boundary (0 wrong of 391 and 338 intervals); CAPTURE_ALL at PERIOD 4 with
TREADY high: no record dropped (1,280 of 1,280 at WIDTH 32, 80 of 80 at WIDTH 8); first fail latched 2 cycles and
its FAIL event 3 cycles after its strobe window's last sample (required at most 8); RUN to the first drive change
5 + DRIVE_AT cycles in every run, the specification's figure.

Bus-cycle decoder targets (`tests/cases/busdec_top.txt`): 0 missed and 0 false bus cycles against the Z80 model's
own log at 2.5, 4, 8 and 20 MHz with glitches of up to FILTER_LEN-1 samples on every input, in every line but the
known-issue line `busdec_top_f4_rfsh_glitch` (its fetch record has the wrong data, below); a record in the FIFO 3
cycles after its cycle's filtered trailing edge (required at most 8); the stream one beat per core cycle with
TREADY high (624 beats in 624 cycles).

ROM reader targets (`tests/cases/romread_top.txt`): 0 wrong bytes and the CRC equal to the model's for every
range; 0 bytes lost or repeated under TREADY high, random, held-low stretches and held low; each address exactly
READS x (T_SETUP + T_ACCESS + T_RECOVER) cycles while TREADY is high (0 of 10,362 address steps off), the whole run
equal to the specification's figure with its fixed overhead.

## Known issues

Each entry: what, and why. Tests that fail and do not fail CI are listed by name in `tests/cases/known_issues.txt`
(one at present, `busdec_top_f4_rfsh_glitch`, under the bus-cycle decoder below).

Shared:
- Missed target, period and duty meter: 43,942 cells after synthesis (`make pnr BLOCK=meter FLOW_TARGET=synth`),
  against at most 30,000 after the whole flow, after two attempts: the rebuild (shared squarers, frequency product
  inside the division sequence, record store in an SRAM macro) took it from 69,027 to 43,942; a second pass
  found no further cut that keeps the specification (8,331 flops, most with an enable, each a mux cell; a gate is
  held in the channel's slot, the divider's copy and the result bank; the register read mux spans about 2,350
  bits). Synthesis with abc for area instead of `-noabc` gave 43,250. The meter was therefore not routed.
- `make gatesim` runs the top-level test at zero delay (Verilator with the project's flop model), so unknown
  values show only in the Icarus reset check; that check tests that control outputs are known, not their reset
  values, for one input state and one reset length. The monitor's, analyzer's and meter's reset benches do not
  list BRESP and RRESP; the bus-cycle decoder's gate bench reads the FIFO count through the netlist's `stored`
  net names and stops if they are renamed.
- Hold buffers at every synchronous input (1,761 to 3,507 per block at clock-tree repair, see the layout rows):
  the constraints let an input change at the clock edge itself while the block's flops sit behind its clock tree
  (about 95 ps at the fast corner in the ROM reader, plus 50 ps of uncertainty). An integration whose neighbouring flops share a
  balanced tree could set a larger `-min` and save most of them; the figures here are for `-min 0`.
- `make pnr_report`: the asynchronous inputs' delays are late (max) arrivals at each corner, since hold is not
  analysed on them and the timer reports no early arrival; the path classes take each endpoint's worst path, so
  a port path behind a worse internal path at the same endpoint shows only in the "worst of all port paths"
  line.
- The shared master model's checks rely on Verilator 5.052 resuming its edge counter before the edge's
  non-blocking updates (the slave port bench's cycle-exact checks confirm it); no other simulator was tried. A
  call made while the DUT is held in reset is lost, so benches call `abort()` at reset.
- Coverage counts Verilator's points only: continuous assignments and pure wiring carry no line point. A cover
  point counts as hit when any of its instances in any bench hits it.
- CI time: 78 min for the test command, well above the half-hour aim: most of it is building every bench twice
  (for `make test` and for `make coverage`) and the five mutant runs (43 min of the 78; each mutant rebuilds its
  bench, about 4 minutes for a top-level bench).
- Repeated text: the six register files and the tops repeat the AXI4-Lite port list and the connections of the
  slave-port instance (ports, not logic); each gate-level file list repeats its bench's list without the RTL;
  the new blocks' unit benches repeat their clock and reset boilerplate.
- Saturation of the 32-bit counters of every block is not reached in simulation (2^32 events); only increments,
  clears and, where narrow, saturation are checked.
- Mutant candidates leave out each block's top level, and the replay sequencer's holds logic (the FAIL pulse, the
  event vector, `o_running` and `o_fail`), the decoder's one statement (`cnt_valid`); no mutant stands there.
- eqy's `sat` strategy (the monitor's m07, m15, m26, the replay sequencer's rep02, the decoder's bd22): a pass
  rests on its induction step, which starts from any state that matches; its base case gave no counterexample
  even for a plainly non-equivalent fault on the ROM reader's harnesses, so a `sat` FAIL is an unproven step, not
  a trace from reset. The ROM reader's two proofs use the `sby` strategy (k-induction with smtbmc) instead.

Monitor:
- The hold closure of the routed run rests on a 10 ps hold margin and an 80 ps uncertainty on the SRAM macro's
  clock pin in the post-global-route repair only (`syn/ram_hold_margin.tcl`); its worst fast-corner hold slack
  is +1.0 ps (internal paths).
- The top-level bench does not place glitches next to transitions with a strobe at the 3 x (FILTER_LEN-1) limit
  (specification, "Glitch filter"), so that sentence is not tested at its bound.
- A CLEAR_COUNTERS in the exact cycle a record leaves the comparator, or a violation is taken, is tested in the
  unit benches (and proven for the violation count), not at top level: the master's random gaps do not time a
  write to that cycle. The monitor control bench drives the run pair count with arbitrary values, not as the
  comparator makes it.
- `make gatesim` runs the netlist in Verilator with the project's one-line model of the ASAP7 flop
  (`tb/gate/asap7_dff_verilator.v`): with the platform's flop model Verilator mis-evaluated the netlist; Icarus is
  used only for the reset check, since it races between flops at different clock-buffer depths.
- The capture ring proofs run at DEPTH 4 and 8; at DEPTH 256 neither engine finished within 300 s. The aligner's
  FIFO bound is proven unit by unit (front-end and sampler output rate, then the aligner under that rate), not as
  one model; its data-order proof covers data and VIOL, not stamp, delta and skew.
- The top-level bench measures divergence latency only where `o_trigger` or DIVERGED rises from low; clock
  glitches are placed only where they cannot add or remove a filtered edge.
- Mutants: m02 (now in the slave port), m05, m06, m09, m12, m14 and m25 are killed only by RTL assertions; m07 and m26
  are proved equivalent in a harness of the monitor control and the aligner, not on the whole `kestrel_match`;
  m13 shows only at unit level, and its test (`reset_armed`) was written after reading the mutated line.
- Of the 24 faults of the earlier planted-fault run (table removed; `make mutants` supersedes it), one is mutant
  m09 and the other 23, re-pointed to today's lines on copies, were killed by today's unit test lists; five of
  those kills come only from RTL assertions (comparator `a_div_once`, register file `a_cfg_static_armed` three
  times, stream `a_stream_only_triggered`).
- The top bench's bus observer, not the master, compares responses with the model (the expected value is known
  only at the commit edge); each access waits one edge after its response, so the fastest back-to-back access
  sequence of the port (one every three cycles) runs only in the slave port's unit bench.

Signature analyzer:
- Reading GATE_COUNT before and after a group of result reads does not show a CLEAR followed by a gate closing
  in between (the count reads 1 both times), so the specification's consistency rule has that hole.
- Proofs are scaled (gate at GATE_W 4 and 6, LFSR bank at CHANNELS 1, 2 and 32, result path at CHANNELS 1 and 2);
  the clock-decision tasks are proven by abc pdr alone; the result proof does not cover the MISMATCH and UNSTABLE
  masks, the fast-clock count or the selected-channel read-out.
- The latency L is taken from the model's close cycle (L = close - 1) and o_irq latency only where GATE_DONE is
  enabled and o_irq was low; the bench waits one cycle after each register access, so it never runs the port's
  fastest sequence.
- Five runs print the glitch target as `unmeasured` (four check no signatures; `sig_top_c32_throughput` gave a
  FILTER_LEN-1 glitch to 35 of 36 inputs).

Period and duty meter:
- Mutants not closed: met04, met10 and met13 survive (judged equivalent: the chunk FIFO is never pushed when
  full, and no fetch comes in a write cycle; an eqy attempt on met04 left 5 of 1,853 partitions unproven, since
  eqy's sat strategy starts from any state, not from reset); met18 and met21 are waived as equivalent by reading
  (START clears the gate number before a gate closes; the cycles-since-rise counter is loaded by the rise that
  opens the first gate), not proven. So the meter's list is not in the default `make mutants` run.
- The squarer's product and the record store's fetch schedule, the frequency product and beat data are checked
  in simulation (SVA and the models) only; the divider engine is proven at reduced widths only (4x4 to 6x6, 8x4,
  4x8; the block uses 48x48), and `meter_divider prove_w6` took up to 298 s of its 300 s budget on a loaded
  machine (74 s idle).
- `meter_top_sq_over` (16.8 million cycles) takes 540 to 640 s on a fully loaded machine, within the runner's
  1200 s guard; the designs' simulation-only checkers (queues) are most of that time.
- The squarer has no unit bench of its own (checked through the channel bench's stand-in and at top level);
  `meter_regs` has no unit bench (top level only); the saturation branch of `meter_channel` (2^32 cycles without a
  rise) is not reached.
- Not reached in simulation time: GATE_NUMBER and RESULT_COUNT wrap, a 65536-period gate at 32.768 kHz (run at
  20 MHz), SUM_PERIOD and SUM_HIGH above 2^32 at top level.

Vector replay sequencer:
- Fast-corner hold closes at +5.6 ps (internal paths) after the post-global-route repair with its 10 ps margin;
  clock-tree repair runs with no margin (a 20 ps margin there once ran out of buffers, before the budget was
  raised; not tried again).
- Proofs at WIDTH 8, DEPTH 4/8, SEQ_LEN 2/3; reset in operation is proven for the timing and memory units only;
  the sequencer proof uses bitwuzla (yices did not finish its step); the record, compare and register units are
  not proven. Some proof properties (slot data, the exact end and abort equations, the pin format table) have
  no concurrent SVA counterpart in the RTL; `a_slot_order` uses the unit's own successor function.
- Unit benches run at WIDTH 32 only; the vector memory, records and register file have no unit bench; loading
  takes five cycles per vector; the chip model's delays are the bench's own figures, not a data sheet's.
- The compare unit bench checks the first-fail outputs only while a fail is latched, and the top-level bench reads
  FIRST_FAIL_* only where a test reads them; mutant rep23 (FIRST_FAIL_BITS reset non-zero) escaped its first test
  and is killed by `replay_top_rand_init`.
- The specification gives the cycle in which the current-vector stamp is cleared in two ways (the RTL clears it at
  the start pulse, three cycles after RUN).

Bus-cycle decoder:
- The Z80 figures (which clock edge starts and ends each strobe, where WAIT is sampled, automatic wait states)
  are typed in from the Zilog Z80 CPU User Manual, section "Timing", without a copy at hand to check them; the
  DATA_OFFSET reset value (2 samples before the trailing edge) is not checked against the manual's data hold
  time; WAITS counts every falling CLK edge with WAIT low inside the strobe; T_STATES counts CLK rising edges
  inside the strobe, not the data sheet's T-state numbers.
- The platform has no 1R1W register-file macro: the FIFO uses the single-port `fakeram_256x128` with its port
  shared between writes and reads; the 96-bit record fills 128 bits. The stream loses one beat cycle when records
  are written in two consecutive cycles as a read is due (the specification says so).
- Address and data are glitch-filtered like the strobes as their matched delay line; a record's violation flags
  are lost if the filter drops that record (counters and events keep them).
- A TIMESTAMP write that commits during a bus cycle which ends after START gives the first kept record the old
  time base and EPOCH and later records the new one, so the specification's rule that records of different EPOCH
  lie in different 2^32-cycle windows does not hold across such a load.
- The bench's Z80 model honours RESET and BUSRQ only between instructions, runs IM 1 only, keeps the address
  during bus release, and places its random glitches only away from real edges (a glitch next to an edge is in
  the directed `rfsh_glitch` runs only, after a fetch's MREQ rise); metastability is not modelled; the records
  FIFO's full data order is not proven (counts and pointers are).
- Failing test `busdec_top_f4_rfsh_glitch` (known-issues list): at FILTER_LEN 4 with the reset DATA_OFFSET 2, a
  glitch right after a fetch's MREQ rise moves the data sample point past the read data's 1-sample hold, and the
  FETCH record carries 0xFF instead of the opcode (type, address and counts right). The specification's data
  condition ("Z80 bus timing") asks DATA_OFFSET 6 at FILTER_LEN 4; `busdec_top_f4_rfsh_glitch_offset6` runs it and
  passes. So at the reset DATA_OFFSET the glitch rule's "data unchanged" holds at FILTER_LEN 2 only, and there only
  for read data held into the first pin sample with the strobe released.
- Mutant bd10 (the FIFO read pointer stepped a cycle late) is killed only by the RTL assertion
  `a_pointers_match_count`: the stream differs only after two records written in consecutive cycles into an
  empty FIFO with an empty stream buffer, which no top-level run produced. The cycle unit bench never restarts a
  stopped CLK with a falling edge (bd07 is killed at top level).

ROM dump reader:
- After ABORT no TLAST follows; a beat already offered stays until taken, so a sink that never takes it keeps the
  block busy until reset. A BUS_FAULT always ends the run before the first address. The float test cannot see two
  data pins shorted together (both pulled up); it shows as wrong data and a CRC MISMATCH.
- The shortest address period is 3 cycles in both modes (T_SETUP and T_RECOVER at least 1); UNSTABLE is set only
  at the end of a run.
- Proofs at ADDR_W 11 only; reset in operation and the sampler, check unit and register file are not proven; the
  packer's data integrity is shown with words tagged by their index; abc pdr concluded on none of the tasks
  (k-induction with helpers won every one).
- The whole chip is read only at ADDR_W 11; ADDR_W 20 with DATA_W 16 and AXIL_ADDR_W other than 8 are not run;
  the ROM timing grades are one part's data sheet (AT27C256R, "AC Characteristics for Read Operation").
- Mutants: rom10's equivalence is proven under the harness's assumption of the sequencer's strobe pattern (a
  sample that is not its read's first follows a sample), which is not proven itself (it rests on the specification
  and the sequencer's assertions); rom21 (the lane register without reset) changes no output and is killed only by
  the RTL assertion `a_lane_range` on seeds whose random initial value breaks it (seed 3 of `romread_seq_random`),
  and at DATA_W 8 nothing can see it.
