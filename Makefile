# Lunel-LBIST build and test targets
SHELL := bash
PY ?= python3
TOP_TESTER := lnl_top_tester
F_TESTER := rtl/lnl_tester.f
SLANG_UNDRIVEN := -Wunassigned-variable -Wundriven-port -Werror

.PHONY: all lint elab test ci

all: lint elab test

lint:
	verilator --lint-only -Wall syn/lint_waivers.vlt -f $(F_TESTER) --top-module $(TOP_TESTER)
	slang --lint-only -f $(F_TESTER) --top $(TOP_TESTER)

elab:
	slang $(SLANG_UNDRIVEN) -f $(F_TESTER) --top $(TOP_TESTER)
	mkdir -p build/elab
	TMPDIR=/tmp yosys -q -l build/elab/elab.log -s syn/elab.ys

test:
	$(PY) -m pytest -q dv/tests

ci: lint elab test formal mutants

.PHONY: mutants

mutants:
	$(PY) dv/mutants/mutants.py run

.PHONY: synth

synth:
	@test -n "$$FLOW_HOME" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts" >&2; exit 1; }
	rm -rf build/synth
	mkdir -p build/synth
	TMPDIR=/tmp yosys -q -l build/synth/yosys.log -c syn/synth.tcl
	sta -no_init -no_splash -exit syn/sta.tcl > build/synth/sta.log || \
	  { tail -n 40 build/synth/sta.log; exit 1; }
	sed -n '/^corner:/,$$p' build/synth/sta.log

.PHONY: formal

formal:
	formal/run.sh

.PHONY: stall

# Stall overhead of the seeded 2% cube sets: the model over more patterns, the
# tester build over a few with its counters checked against the model
stall:
	cd dv/model && $(PY) -m lnl_model.stall --set uniform --set cone --patterns 16
	LNL_STALL=1 $(PY) -m pytest -q -s dv/tests/test_top_stall.py
