"""FAIL_LOG0 and FAIL_LOG1 read zero while the failure log holds no entry."""

import json
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases, lnl_tb_run  # noqa: E402

SPEC = json.loads((ROOT / "dv" / "tests" / "cases" / "top_empty_fail_log.json").read_text())
CASE_DIR = sim.BUILD_ROOT / "top" / "empty_fail_log_cases"
VALUE_FLAGS = ("flip_words",)
SWITCHES = ("compare", "pop_log")


@pytest.fixture(scope="module")
def design():
    return lnl_tb_run.build_design()


def logging_case(pop_log):
    name = "top_c96_l8_logging" + ("_popped" if pop_log else "")
    return sim.shared(f"top_empty_fail_log_{name}", lambda: lnl_tb_cases.write_model_case(
        {**SPEC["logging"], "pop_log": pop_log}, CASE_DIR / name, VALUE_FLAGS, SWITCHES))


def test_top_logging_case_fills_the_log():
    for pop_log in (False, True):
        status = json.loads((logging_case(pop_log) / "status.json").read_text())
        assert status["error_code"] == 0 and len(status["fail_log"]) == SPEC["entries"], status["fail_log"]
    final = (logging_case(True) / "final.txt").read_text().splitlines()
    assert final.count("write 001 00000008") == SPEC["entries"]
    assert final[-2:] == ["read 030 00000000 ffffffff", "read 031 00000000 ffffffff"]


# Both entry words read zero after the power-up reset from random initial
# state, after a core reset that ends a session with the log holding entries,
# and after the next session's entries have all been popped
@pytest.mark.parametrize("seed", SPEC["seeds"])
def test_top_empty_fail_log_reads_zero(design, seed):
    lnl_tb_run.run_case(design, logging_case(False), scenario="empty_fail_log", next_case=logging_case(True),
                        seed=seed)
