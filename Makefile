# Lunel-LBIST build and test targets
SHELL := bash
PY ?= python3
TOP_TESTER := lnl_top_tester
F_TESTER := rtl/lnl_tester.f

.PHONY: all lint elab test ci

all: lint elab test

lint:
	verilator --lint-only -Wall -f $(F_TESTER) --top-module $(TOP_TESTER)
	slang --lint-only -f $(F_TESTER) --top $(TOP_TESTER)

elab:
	TMPDIR=/tmp yosys -q -s syn/elab.ys

test:
	$(PY) -m pytest -q dv/tests

ci: lint elab test
