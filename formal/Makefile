# kestrel-match proofs: every task of every .sby file (in parallel with make -j; each task runs its two engines in
# parallel), then one summary table. Fails on FAIL or ERROR, and on UNKNOWN or TIMEOUT unless bounded.txt lists
# that task as bounded with its reason.
SHELL   := /bin/bash
BUILD   ?= $(CURDIR)/../build/formal
SBY     ?= sby
# abc needs a writable temporary folder
export TMPDIR := /tmp
JOBS    := $(basename $(wildcard *.sby))
BOUNDED := bounded.txt
# one word per task: <job>.<task>
TASKS   := $(foreach j,$(JOBS),$(addprefix $(j).,$(shell $(SBY) --dumptasks $(j).sby)))
RESULTS := $(addprefix $(BUILD)/,$(addsuffix .result,$(TASKS)))

.PHONY: all clean
all: $(RESULTS)
	@printf '%-20s %-16s %-7s %-8s %-22s %5s %6s\n' unit task mode status engine depth secs
	@cat $(RESULTS)
	@bad=0; while read -r job task mode status rest; do \
	  case $$status in \
	    PASS) ;; \
	    UNKNOWN|TIMEOUT) grep -q "^$$job $$task " $(BOUNDED) 2>/dev/null \
	      && echo "bounded: $$job $$task: $$(grep "^$$job $$task " $(BOUNDED) | cut -d' ' -f3-)" \
	      || { echo "undecided and not listed as bounded: $$job $$task"; bad=1; } ;; \
	    *) echo "failed: $$job $$task ($$status), see $(BUILD)/$$job.$$task/logfile.txt"; bad=1 ;; \
	  esac; done < <(cat $(RESULTS)); exit $$bad

# Wall-clock limit per task, above every task's own sby timeout: sby was seen to stay alive after logging a FAIL
# when its other engine had been stopped under make -j, so a stuck task is ended and reads as it logged it (or
# ERROR), never waits for CI's limit.
TASK_WALL ?= 900
# A task's result line: unit, task, mode, status, winning engine, depth, wall-clock seconds. Always rerun.
$(BUILD)/%.result: FORCE
	@mkdir -p $(BUILD)
	@job=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); dir=$(BUILD)/$*; \
	echo "sby $$job.sby $$task"; \
	timeout --kill-after=30 $(TASK_WALL) $(SBY) -f -d $$dir $$job.sby $$task > $(BUILD)/$*.log 2>&1; \
	log=$$dir/logfile.txt; \
	status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null || echo ERROR); \
	mode=$$(sed -n 's/^mode *//p' $$dir/config.sby | head -1); \
	depth=$$(sed -n 's/^depth *//p' $$dir/config.sby | head -1); \
	secs=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log | tail -1); \
	pick() { sed -n "s/.*summary: engine_[0-9]* (\\(.*\\)) returned $$1/\\1/p" $$log | head -1; }; \
	if grep -q 'successful proof by k-induction' $$log; then engine="$$(pick 'pass for induction') k-ind"; \
	else engine=$$(pick 'PASS$$'); [ -n "$$engine" ] || engine=$$(pick 'pass$$'); \
	  [ -n "$$engine" ] || engine=$$(pick 'FAIL.*'); \
	  [ -n "$$engine" ] || { engine=$$(pick 'pass for basecase'); [ -n "$$engine" ] && engine="$$engine base"; }; fi; \
	[ "$$mode" = prove ] && [ "$$engine" = "abc pdr" ] && depth=-; \
	printf '%-20s %-16s %-7s %-8s %-22s %5s %6s\n' $$job $$task "$$mode" "$$status" "$${engine:--}" \
	  "$${depth:--}" "$${secs:--}" > $@

FORCE:

clean:
	rm -rf $(BUILD)
