"""Testbench self-check against the stand-in top: models, drivers and monitors."""

import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases, lnl_tb_run  # noqa: E402

CASE = sim.BUILD_ROOT / "top" / "cases" / "bringup"
PIPE_CASE = sim.BUILD_ROOT / "top" / "cases" / "bringup_pipe2"
PIPE_OPTIONS = dict(chain_count=193, chain_length=24, setup=4, hold=7, seed=3, pipe=2)


@pytest.fixture(scope="module")
def stub():
    lnl_tb_cases.stub_case(CASE, chain_count=193, chain_length=24, setup=5, hold=7, seed=3)
    lnl_tb_cases.stub_case(PIPE_CASE, **PIPE_OPTIONS)
    return lnl_tb_run.build_stub()


@pytest.mark.parametrize("scenario,offset", [
    ("normal", None),
    ("core_reset", 112),
    ("tap_reset_trst", 40),
    ("tap_reset_tms", 100),
    ("reset_access", None),
])
def test_top_bringup(stub, scenario, offset):
    lnl_tb_run.run_case(stub, CASE, scenario=scenario, event_offset=offset)


# Two scan-enable stages: the port leads the flops by two cycles, and a core
# reset in the load (offset 40) or just after the last load shift (offset 99)
# meets stages that hold a 1
@pytest.mark.parametrize("scenario,offset", [
    ("normal", None),
    ("core_reset", 40),
    ("core_reset", 99),
])
def test_top_bringup_pipelined(stub, scenario, offset):
    lnl_tb_run.run_case(stub, PIPE_CASE, scenario=scenario, event_offset=offset)


def test_top_bringup_catches_a_wrong_response(stub, tmp_path):
    bad = tmp_path / "bad"
    lnl_tb_cases.stub_case(bad, chain_count=193, chain_length=24, setup=5, hold=7, seed=3)
    events = (bad / "events.txt").read_text().splitlines()
    first = next(n for n, line in enumerate(events) if line.startswith("out "))
    fields = events[first].split()
    fields[3] = f"{int(fields[3], 16) ^ 1:04x}"
    events[first] = " ".join(fields)
    (bad / "events.txt").write_text("\n".join(events) + "\n")
    with pytest.raises(AssertionError, match="chan_out"):
        lnl_tb_run.run_case(stub, bad)


# The stand-in drives the rise after capture at the right port cycle, so a
# case that expects it one cycle later at the flops sees both checks fail
def test_top_bringup_catches_a_late_scan_enable_edge(stub, tmp_path):
    bad = tmp_path / "late_rise"
    lnl_tb_cases.stub_case(bad, **PIPE_OPTIONS)
    events = (bad / "events.txt").read_text().splitlines()
    rise = [n for n, line in enumerate(events) if line.startswith("se ") and line.endswith(" 1")][1]
    cycle = int(events[rise].split()[1])
    events[rise] = f"se {cycle + 1} 1"
    (bad / "events.txt").write_text("\n".join(events) + "\n")
    with pytest.raises(AssertionError, match=r"scan enable at the flops 1, expected 0"):
        lnl_tb_run.run_case(stub, bad)
