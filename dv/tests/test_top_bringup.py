"""Testbench self-check against the stand-in top: models, drivers and monitors."""

import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases, lnl_tb_run  # noqa: E402

CASE = sim.BUILD_ROOT / "top" / "cases" / "bringup"


@pytest.fixture(scope="module")
def stub():
    lnl_tb_cases.stub_case(CASE, chain_count=193, chain_length=24, setup=5, hold=7, seed=3)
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
