# kestrel-match: lint, elaboration and tests. Benches build once into build/<bench>/ and run per test line.
SHELL        := /bin/bash
BUILD        ?= build
VERILATOR    ?= verilator
JOBS         ?= $(shell nproc)
KNOWNLIST    := tests/cases/known_issues.txt
TESTLISTS    ?= $(filter-out $(KNOWNLIST),$(wildcard tests/cases/*.txt))
VERIBLE_FLAGS := --column_limit=110
SV_FILES     := $(shell find rtl tb formal -name '*.sv' 2>/dev/null | sort)
TB_VFLAGS    := --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
                -Wno-lint -Wno-style --build-jobs 2 -O1

# Blocks: the monitor (match) and each companion, with its top module and simulation file list. A companion's
# own lint waivers, if any, are rtl/<block>/lint_waivers.vlt.
BLOCKS       ?= match sig meter replay busdec romread
TOP_match    := kestrel_match
FILES_match  := rtl/sim.f
WAIVE_match  := rtl/lint_waivers.vlt
TOP_sig      := kestrel_sig
FILES_sig    := rtl/sig/files.f
TOP_meter    := kestrel_meter
FILES_meter  := rtl/meter/files.f
TOP_replay   := kestrel_replay
FILES_replay := rtl/replay/files.f
TOP_busdec   := kestrel_busdec
FILES_busdec := rtl/busdec/files.f
TOP_romread  := kestrel_romread
FILES_romread := rtl/romread/files.f
waivers_of    = $(or $(WAIVE_$(1)),$(wildcard rtl/$(1)/lint_waivers.vlt))

.PHONY: all lint elab test benches formal clean format pnr pnr_report
all: lint elab test

lint:
	$(foreach b,$(BLOCKS),$(VERILATOR) --lint-only -Wall --top-module $(TOP_$(b)) $(call waivers_of,$(b)) \
	  -f $(FILES_$(b)) && slang --quiet --top $(TOP_$(b)) -f $(FILES_$(b)) &&) true
	@bad=0; for f in $(SV_FILES); do verible-verilog-format $(VERIBLE_FLAGS) --verify $$f >/dev/null 2>&1 \
	  || { echo "format: $$f differs from verible-verilog-format $(VERIBLE_FLAGS)"; bad=1; }; done; exit $$bad
	@echo "lint: clean ($(BLOCKS))"

ELAB_YS = read_slang -f $(FILES_$(1)) --top $(TOP_$(1)); hierarchy -check -top $(TOP_$(1)); proc; flatten; \
          opt_clean; select -assert-none t:$$$$dlatch t:$$$$adlatch t:$$$$dlatchsr t:$$$$sr; check -assert -noinit
elab:
	mkdir -p $(BUILD)
	$(foreach b,$(BLOCKS),TMPDIR=/tmp yosys -q -l $(BUILD)/elab_$(b).log -p '$(call ELAB_YS,$(b))' &&) true
	@echo "elab: no latch, loop, undriven or multiply driven net ($(BLOCKS))"

format:
	for f in $(SV_FILES); do verible-verilog-format $(VERIBLE_FLAGS) --inplace $$f; done

# Every bench tb/<name>/ has files.f (paths from the repository root) and a top module tb_<name>.
# BENCH_RULE(name, build folder, extra flags): the normal build and the coverage build share it. A bench that
# includes another bench's files.f or names its files (a parameter variant) is rebuilt when they change too.
define BENCH_RULE
$(2)/$(1)/Vtb_$(1): $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f rtl/*/*.f tb/common/* tb/$(1)/* \
  $(addsuffix /*,$(shell sed -n 's|^-f \(tb/[^ ]*\)/files\.f.*|\1|p' tb/$(1)/files.f)) \
  $(shell grep -o '^tb/[^ ]*' tb/$(1)/files.f))
	mkdir -p $(2)
	$(VERILATOR) $(TB_VFLAGS) $(3) --top-module tb_$(1) -f tb/$(1)/files.f --Mdir $(2)/$(1) -o Vtb_$(1) \
	  > $(2)/$(1).build.log 2>&1 || { tail -40 $(2)/$(1).build.log; exit 1; }
endef
# make test builds the benches its test lists name (every list by default).
TEST_BENCHES := $(sort $(shell grep -hvE '^\s*(\#|$$)' $(TESTLISTS) | awk '{print $$1}'))
$(foreach b,$(TEST_BENCHES),$(eval $(call BENCH_RULE,$(b),$(BUILD))))

benches: $(foreach b,$(TEST_BENCHES),$(BUILD)/$(b)/Vtb_$(b))

test:
	$(MAKE) -j$(JOBS) benches
	tests/run_tests.sh $(BUILD) $(KNOWNLIST) $(TESTLISTS)

# Coverage: each bench of the test lists rebuilt with line, branch and user coverage in $(BUILD)/cov/<bench>,
# every test line run once, merged with verilator_coverage and reported per RTL file (tests/coverage.sh).
COV_FLAGS    := --coverage-line --coverage-user
COV_WAIVERS  := tests/coverage_waivers.txt
COV_BENCHES  := $(TEST_BENCHES)
$(foreach b,$(COV_BENCHES),$(eval $(call BENCH_RULE,$(b),$(BUILD)/cov,$(COV_FLAGS))))

.PHONY: coverage cov-benches
cov-benches: $(foreach b,$(COV_BENCHES),$(BUILD)/cov/$(b)/Vtb_$(b))

coverage:
	$(MAKE) -j$(JOBS) cov-benches
	COV_FILELISTS="$(foreach b,$(BLOCKS),$(FILES_$(b)))" \
	  tests/coverage.sh $(BUILD)/cov $(KNOWNLIST) $(COV_WAIVERS) $(TESTLISTS)

# Proof tasks run FORMAL_JOBS at a time (each task runs its two engines in parallel).
FORMAL_JOBS  ?= 4
formal:
	$(MAKE) -C formal -j$(FORMAL_JOBS) BUILD=$(abspath $(BUILD))/formal

clean:
	rm -rf $(BUILD)

# Release flow (outside per-landing CI): OpenROAD-flow-scripts on ASAP7, in a build folder outside the sources.
# make pnr BLOCK=<block>: the monitor's settings are in syn/, a companion's in syn/<block>/. FLOW_TARGET picks a
# stage of the flow (for example synth or floorplan); empty runs it to the end.
FLOW_HOME   ?= /opt/orfs/flow
BLOCK       ?= match
FLOW_TARGET ?=
SYN_DIR      = $(if $(filter match,$(BLOCK)),syn,syn/$(BLOCK))
pnr:
	mkdir -p $(BUILD)/pnr
	cd $(BUILD)/pnr && KM_ROOT=$(CURDIR) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(SYN_DIR)/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/pnr NUM_CORES=$(JOBS) $(FLOW_TARGET)

# The sign-off figures of the last make pnr run (syn/flow_report.tcl): per corner setup/hold WNS and TNS,
# the same by path class, the asynchronous inputs' bound and spread per group (KM_ASYNC_GROUPS in config.mk),
# router DRC count, unrouted nets, cells and area. Fails on a missing result or report. REPORT_LOG_DIR puts
# the report's log outside the run's log folder, for a run whose folder must stay as it is.
REPORT_LOG_DIR ?=
pnr_report:
	cd $(BUILD)/pnr && KM_ROOT=$(CURDIR) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$(SYN_DIR)/config.mk WORK_HOME=$(abspath $(BUILD))/pnr run \
	  RUN_SCRIPT=$(CURDIR)/syn/flow_report.tcl RUN_LOG_NAME_STEM=flow_report \
	  $(if $(REPORT_LOG_DIR),LOG_DIR=$(abspath $(REPORT_LOG_DIR)))

# Gate-level release checks on a block's routed netlist (after make pnr BLOCK=<block>; outside the per-landing
# CI); make gatesim BLOCK=<match|sig|meter|replay|busdec|romread> runs both, NETLIST= picks another netlist of
# that block.
# gatesim_top: the block's top-level bench on the netlist under Verilator, one test (GATE_TEST, a short line of
# the bench's own list). The platform's UDP flop model is replaced by tb/gate/asap7_dff_verilator.v (Verilator
# mis-evaluates it); combinational cells as shipped, a RAM macro by its project model (rtl/model/).
# gatesim_reset: tb/gate/tb_gate_reset_<block>.v in Icarus on the netlist with the platform's cell models, from X.
NETLIST      ?= $(BUILD)/pnr/results/asap7/kestrel_$(BLOCK)/base/6_final.v
ASAP7_CELLS  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_BENCH_match := top
GATE_BENCH_sig   := sig_top
GATE_BENCH_meter := meter_top
GATE_BENCH_replay  := replay_top
GATE_BENCH_busdec  := busdec_top
GATE_BENCH_romread := romread_top
GATE_FILES_match := tb/gate/top_files.f
GATE_FILES_sig   := tb/gate/sig_top_files.f
GATE_FILES_meter := tb/gate/meter_top_files.f
GATE_FILES_replay  := tb/gate/replay_top_files.f
GATE_FILES_busdec  := tb/gate/busdec_top_files.f
GATE_FILES_romread := tb/gate/romread_top_files.f
GATE_RAM_match   := rtl/model/fakeram_256x128.sv
GATE_RAM_meter   := rtl/model/fakeram7_64x256.sv
GATE_RAM_replay  := rtl/model/fakeram_256x128.sv
GATE_RAM_busdec  := rtl/model/fakeram_256x128.sv
GATE_TEST_match  := +test=diverge +seed=1
GATE_TEST_sig    := +test=single +seed=1
GATE_TEST_meter  := +test=periods +seed=1
GATE_TEST_replay  := +test=capture_all +seed=11
GATE_TEST_busdec  := +test=cycles_20m +seed=4
GATE_TEST_romread := +test=pulsed +seed=1
GATE_BENCH    = $(GATE_BENCH_$(BLOCK))
GATE_TEST    ?= $(GATE_TEST_$(BLOCK))
GATE_SEED    ?= $(or $(patsubst +seed=%,%,$(filter +seed=%,$(GATE_TEST))),1)
GATE_DIR      = $(BUILD)/gate_$(BLOCK)
GATE_VCELLS  := $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(ASAP7_CELLS)/*RVT*.v)) \
                $(ASAP7_CELLS)/dff.v $(ASAP7_CELLS)/empty.v
GATE_VERDICT  = grep -q '^TEST PASSED' $(1) && ! grep -q '^TEST FAILED' $(1)

.PHONY: gatesim gatesim_top gatesim_reset gate_netlist
gatesim: gatesim_top gatesim_reset

gate_netlist:
	@test -n "$(GATE_BENCH)" || { echo "gatesim: no gate-level checks for block $(BLOCK)"; exit 1; }
	@test -s $(NETLIST) || { echo "gatesim: no netlist at $(NETLIST) (run make pnr BLOCK=$(BLOCK))"; exit 1; }
	@echo "gatesim: block $(BLOCK), netlist $(NETLIST)"

gatesim_top: gate_netlist
	mkdir -p $(GATE_DIR)
	$(VERILATOR) $(TB_VFLAGS) -Wno-SPECIFYIGN --timescale 1ps/1ps --top-module tb_$(GATE_BENCH) \
	  tb/gate/gate_waivers.vlt -f $(GATE_FILES_$(BLOCK)) $(NETLIST) $(GATE_VCELLS) --Mdir $(GATE_DIR)/top \
	  -o Vtb_$(GATE_BENCH) > $(GATE_DIR)/top.build.log 2>&1 || { tail -40 $(GATE_DIR)/top.build.log; exit 1; }
	$(GATE_DIR)/top/Vtb_$(GATE_BENCH) +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) $(GATE_TEST) \
	  > $(GATE_DIR)/top.log 2>&1; rc=$$?; grep '^TARGET' $(GATE_DIR)/top.log; tail -6 $(GATE_DIR)/top.log; \
	  [ $$rc -eq 0 ] && $(call GATE_VERDICT,$(GATE_DIR)/top.log)

gatesim_reset: gate_netlist
	mkdir -p $(GATE_DIR)
	iverilog -g2012 -DSYNTHESIS -s tb_gate_reset_$(BLOCK) -o $(GATE_DIR)/reset.vvp tb/gate/tb_gate_reset_$(BLOCK).v \
	  $(NETLIST) $(wildcard $(ASAP7_CELLS)/*RVT*.v) $(ASAP7_CELLS)/empty.v $(GATE_RAM_$(BLOCK)) \
	  > $(GATE_DIR)/reset.build.log 2>&1 || { grep -v 'ifnone with an edge' $(GATE_DIR)/reset.build.log; exit 1; }
	vvp -n $(GATE_DIR)/reset.vvp > $(GATE_DIR)/reset.log 2>&1; rc=$$?; \
	  cat $(GATE_DIR)/reset.log; [ $$rc -eq 0 ] && $(call GATE_VERDICT,$(GATE_DIR)/reset.log)

# Mutation run: deliberate one-line RTL faults, 30 per block (tests/cases/mutants.tsv for the monitor,
# tests/cases/mutants_<block>.tsv for a companion; tables in tests/mutants*.md), each applied to its own copy of
# the RTL in $(BUILD)/<list name>/<id>, built with the bench flags above and run on its test lines, or checked
# with eqy against the unmodified RTL (tests/equiv/); the unmodified benches a list names are built as for make
# test and must pass the same lines. MUTANT_BLOCKS picks the blocks; MUTANTS="<id> ..." runs only those ids (each
# must be in a picked block's list).
# The meter's list has survivors not yet closed (README, known issues): it runs with MUTANT_BLOCKS=meter.
MUTANT_BLOCKS ?= match sig busdec replay romread
MUT_LIST_match := tests/cases/mutants.tsv
MUT_LIST_sig   := tests/cases/mutants_sig.tsv
MUT_LIST_meter := tests/cases/mutants_meter.tsv
MUT_LIST_replay := tests/cases/mutants_replay.tsv
MUT_LIST_busdec := tests/cases/mutants_busdec.tsv
MUT_LIST_romread := tests/cases/mutants_romread.tsv
MUTANTS        ?=
mut_lists       = $(foreach blk,$(MUTANT_BLOCKS),$(or $(MUT_LIST_$(blk)),$(error mutants: no list for block $(blk))))
# the benches of a list's rows (of the MUTANTS rows only, when given) and the MUTANTS ids a list holds
mut_benches     = $(sort $(filter-out eqy,$(shell awk -F'\t' -v ids=" $(MUTANTS) " '!/^\#/ && NF > 6 && \
                    (ids == "  " || index(ids, " " $$1 " ")) { print $$6 }' $(1) 2>/dev/null)))
mut_ids         = awk -F'\t' -v ids=" $(MUTANTS) " '!/^\#/ && index(ids, " " $$1 " ") { print $$1 }' $(1) 2>/dev/null
mut_targets     = $(foreach l,$(mut_lists),$(foreach b,$(call mut_benches,$(l)),$(BUILD)/$(b)/Vtb_$(b)))
.PHONY: mutants
mutants:
	$(if $(strip $(mut_targets)),$(MAKE) -j$(JOBS) $(mut_targets),@true)
	@fail=0; for list in $(mut_lists); do ids=$$($(call mut_ids,$$list)); \
	  if [ -n "$(MUTANTS)" ] && [ -z "$$ids" ]; then continue; fi; echo "mutants: $$list"; \
	  VERILATOR="$(VERILATOR)" VFLAGS="$(TB_VFLAGS)" tests/mutants.sh run $(BUILD) $(JOBS) $$list $$ids \
	    || fail=1; done; \
	for id in $(MUTANTS); do cat $(mut_lists) 2>/dev/null | cut -f1 | grep -qx "$$id" \
	  || { echo "mutants: $$id is in no list of $(MUTANT_BLOCKS)"; fail=1; }; done; exit $$fail
