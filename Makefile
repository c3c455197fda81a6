# kestrel-match: lint, elaboration and tests. Benches build once into build/<bench>/ and run per test line.
SHELL        := /bin/bash
BUILD        ?= build
VERILATOR    ?= verilator
JOBS         ?= $(shell nproc)
TOP          := kestrel_match
TESTLISTS    ?= $(filter-out $(KNOWNLIST),$(wildcard tests/cases/*.txt))
KNOWNLIST    := tests/cases/known_issues.txt
VERIBLE_FLAGS := --column_limit=110
RTL_SRCS     := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' rtl/rtl.f)
SV_FILES     := $(shell find rtl tb formal -name '*.sv' 2>/dev/null | sort)
BENCHES      := $(sort $(notdir $(wildcard tb/*)))
TB_VFLAGS    := --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
                -Wno-lint -Wno-style --build-jobs 2 -O1

.PHONY: all lint elab test benches formal clean format pnr
all: lint elab test

lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f rtl/sim.f
	slang --quiet --top $(TOP) -f rtl/sim.f
	@bad=0; for f in $(SV_FILES); do verible-verilog-format $(VERIBLE_FLAGS) --verify $$f >/dev/null 2>&1 \
	  || { echo "format: $$f differs from verible-verilog-format $(VERIBLE_FLAGS)"; bad=1; }; done; exit $$bad
	@echo "lint: clean"

ELAB_YS := read_slang -f rtl/sim.f --top $(TOP); hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
           select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; check -assert -noinit
elab:
	mkdir -p $(BUILD)
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab.log -p '$(ELAB_YS)'
	@echo "elab: no latch, loop, undriven or multiply driven net"

format:
	for f in $(SV_FILES); do verible-verilog-format $(VERIBLE_FLAGS) --inplace $$f; done

# Every bench tb/<name>/ has files.f (paths from the repository root) and a top module tb_<name>.
define BENCH_RULE
$(BUILD)/$(1)/Vtb_$(1): $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f tb/$(1)/*)
	mkdir -p $(BUILD)
	$(VERILATOR) $(TB_VFLAGS) --top-module tb_$(1) -f tb/$(1)/files.f --Mdir $(BUILD)/$(1) -o Vtb_$(1) \
	  > $(BUILD)/$(1).build.log 2>&1 || { tail -40 $(BUILD)/$(1).build.log; exit 1; }
endef
$(foreach b,$(BENCHES),$(eval $(call BENCH_RULE,$(b))))

benches: $(foreach b,$(BENCHES),$(BUILD)/$(b)/Vtb_$(b))

test:
	$(MAKE) -j$(JOBS) benches
	tests/run_tests.sh $(BUILD) $(KNOWNLIST) $(TESTLISTS)

formal:
	$(MAKE) -C formal BUILD=$(abspath $(BUILD))/formal

clean:
	rm -rf $(BUILD)

# Release flow (outside per-landing CI): OpenROAD-flow-scripts on ASAP7, in a build folder outside the sources.
FLOW_HOME ?= /opt/orfs/flow
pnr:
	mkdir -p $(BUILD)/pnr
	cd $(BUILD)/pnr && KM_ROOT=$(CURDIR) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/pnr NUM_CORES=$(JOBS)
