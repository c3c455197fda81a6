# kestrel-match

A lockstep compare monitor in synthesizable SystemVerilog. It watches an original vintage board (side A) and a
replica of one of its chips (side B) pin for pin, pairs their bus cycles through clock noise, glitches and up to
MAX_SKEW (4) cycles of lead or lag, flags the first real divergence, keeps a pre/post-trigger trace of 128-bit
records in one SRAM macro and streams it out on AXI4-Stream, under AXI4-Lite control. One 400 MHz clock; target
library ASAP7.

The specification is `doc/spec.rst`: block diagram, parameters, ports, unit behaviour, latency table, record
format, register map and the bad-input table.

## Layout

| folder | contents |
|---|---|
| `rtl/` | one module per file, `km_pkg.sv` (shared types and codes), `rtl.f` (synthesis file list), `sim.f` (adds `model/fakeram_256x128.sv`, the project's simulation model of the SRAM macro), `lint_waivers.vlt` |
| `tb/<bench>/` | one self-checking bench per folder (`files.f`, top `tb_<bench>`); `tb/top/` is the top-level bench with the board and replica models, AXI4-Lite master, AXI4-Stream sink and the reference model `km_ref_pkg.sv` |
| `tests/cases/` | test lists (`<bench> <test> <plusargs>`), `known_issues.txt` |
| `tb/gate/` | gate-level release checks on the routed netlist (`make gatesim`) |
| `formal/` | SymbiYosys proofs of the glitch filter, edge qualifier, pin front end, strobe sampler, skew aligner and capture ring |
| `syn/` | OpenROAD-flow-scripts settings (`config.mk`) and timing constraints (`constraints.sdc`) |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, and SymbiYosys with yices and abc. `.ci/run`
checks for each of them and fails if one is missing.

The test command (what CI runs):

    make lint elab test formal coverage

- `make lint`: Verilator `-Wall` and slang on the whole design, and Verible's format check on every `.sv` file.
- `make elab`: Yosys reads the whole design and fails on any latch, combinational loop, undriven or multiply
  driven net.
- `make test`: builds every bench once with Verilator (`--assert`, `--x-initial unique`) and runs each line of
  `tests/cases/*.txt` from random initial state (`+verilator+rand+reset+2`) on its fixed seed; prints the
  measured targets and a `N passed, N failed` line.
- `make formal`: the SymbiYosys proofs (`formal/README.md`), about two minutes.
- `make coverage`: every bench rebuilt with Verilator line, branch and user coverage, every test line run, the
  data merged and reported per RTL file (`tests/coverage.sh`); fails below 90% line or branch coverage, on an
  exclusion that is wrong (`tests/coverage_waivers.txt`, one reason each) and on a test-plan cover point never
  hit. Verilator counts statements in procedural blocks, not continuous assignments.
- `make pnr`: the OpenROAD flow on ASAP7 into `build/pnr` (release only, not part of CI).
- `make gatesim`: after `make pnr`, the top-level bench on the routed netlist (Verilator, one test) and a
  start-from-X reset check in Icarus (`tb/gate/tb_gate_reset.v`); release only, not part of CI.

## Status

What was run for this state of the repository, and what it showed:

| check | how | result |
|---|---|---|
| lint | `make lint` | Verilator `-Wall` and slang clean on the whole design with no waiver in use (one inline waiver in `km_axil_regs.sv`, for the byte-lane address bits its word-index function ignores); every `.sv` file matches `verible-verilog-format --column_limit=110` |
| elaboration | `make elab` | no latch, combinational loop, undriven or multiply driven net |
| unit tests | `make test` | benches for the glitch filter, edge qualifier, strobe sampler, skew aligner (MAX_SKEW 1, 4, 7), comparator, capture ring with readout (DEPTH 8 and 256), register file (two parameter sets), monitor control, each against its own model written from the specification |
| top-level tests | `make test` | 32 runs of the top-level bench against the reference model `tb/top/km_ref_pkg.sv`: main path, divergence at every skew -4..+4, random runs, and the customer's corner cases and bad-input cases (list below) |
| model self-check | `make test` | `tb/refcheck`: the reference model alone against hand-computed cases from the specification |
| coverage | `make coverage` | line 100% (106/106 points) and branch 100% (203/203) over `rtl/` after 9 excluded points, each with its reason; every test-plan cover point (`doc/spec.rst`, Verification) hit |
| proofs | `make formal` | every property proven (k-induction or PDR, first result wins), none bounded; see `formal/README.md` |

Targets, as measured by `make test` on the top-level bench (every top test prints them; a miss fails the test):

| target (specification) | measured |
|---|---|
| false divergences with glitches of up to 2 samples on every pin: 0 | 0 in all 32 runs |
| divergence flagged within 8 core cycles of the later sample of its pair | 6 cycles on every measured divergence (the specification's figure) |
| all pre-trigger records intact | intact in all 32 runs, including overflow under TREADY held low |
| stream: one beat per core cycle while TREADY is high | 1.00 beats per cycle |

Top-level tests (`tests/cases/top.txt`, each checked against the reference model): `match` (thousands of bus
cycles, glitches on every pin, skew -4..+4, software trigger), `diverge` (every skew, several sample offsets),
`random`, `skew_max` (MAX_SKEW held, then MAX_SKEW+1), `glitch` (FILTER_LEN-1 versus FILTER_LEN samples on data
and clock), `trig_first` (trigger in the first armed cycle after reset), `backpressure` (POST_LEN beyond the free
ring with TREADY held low, and a slow TREADY that keeps up), `bad_access`, `cfg_armed`, `arm_busy`, `bus_stop`
(A, B, both, before and after the trigger), `period` (edges just below MIN and above MAX), `reset_op` (reset
while armed, mid-transaction and mid-stream), `rand_init`.

Each top-level test group has been seen to fail on a planted fault that breaks the behaviour it checks (one-line
faults applied to a copy of the RTL, never to the product): `tests/planted_faults.md`.

`make pnr` was run once to the end and `make gatesim` on its netlist: the top-level `diverge` test passed on
the netlist with the same figures as on the RTL, and every control output was known after reset from an all-X
start. Not run here: planted-fault (mutant) runs against the whole test suite.

## Known issues

Each entry: what, and why.

- `make pnr` misses hold at the fast corner. One full run on this RTL and these settings: 19,636 cells after
  synthesis, every net routed, no router DRC violation, setup met at the slow corner (WNS 0, worst slack
  +528 ps, minimum period 1,972 ps), but 162 hold endpoints fail at the fast corner, worst -13 ps, all at the
  SRAM macro's inputs (its 50 ps hold time plus the 50 ps clock uncertainty). Two more runs, repairing hold with
  40 ps and 20 ps margin, stopped in clock-tree repair at the buffer limit. Not yet fixed; the likely RTL fix is
  to launch the macro's inputs from falling-edge flops.
- `make mutants` (30 planted RTL faults across the units, one table): not built yet.
- `make gatesim` runs the netlist in Verilator with the project's one-line model of the ASAP7 flop
  (`tb/gate/asap7_dff_verilator.v`): with the platform's flop model Verilator mis-evaluated the netlist (o_irq
  high after reset) where Icarus, on the same models, did not. Icarus is used only for the reset check, since it
  races between flops at different clock-buffer depths in this netlist.
- Coverage counts Verilator's points only: continuous assignments and the wiring of `km_pin_frontend` and
  `kestrel_match` carry no line point.
- The top-level bench runs only the default parameters (WIDTH 32, FILTER_LEN 3, MAX_SKEW 4, DEPTH 256); other
  values are exercised only by the unit benches (FILTER_LEN 2/3/8, MAX_SKEW 1/4/7, DEPTH 8/256) and the proofs.
- After a capture ends, bus cycles still in the aligner FIFOs drain through the comparator, so PAIR_COUNT,
  MISMATCH_COUNT, DIV_* and the DIVERGED event can still change once the monitor is IDLE; the specification does
  not define this, and the reference model does not check those results in that case.
- The AXI4-Lite write is decoded, byte-merged and range-checked in the cycle of its last handshake, straight from
  the input ports into every register enable, because the specification makes fields change at that edge; setup
  was met in the one complete flow run, but it is the longest input path of the block.
- With MIN_PERIOD above MAX_PERIOD (both legal on their own) no edge is accepted and, after a violation at count
  MAX, the timeout comes one cycle later than the specification's table reads; the case is not tested.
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
- In the planted-fault table, four kills come only from RTL assertions (`random`, `cfg_armed` and two power-up
  faults), and `rand_init_2` misses the TRIG_CAUSE fault when its random power-up value is 0.
- No known failing test: `tests/cases/known_issues.txt` is empty.
