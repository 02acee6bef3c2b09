"""CTRL.abort while armed after a finished session: done with error 6, neither pass nor fail."""

import json
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases, lnl_tb_run  # noqa: E402

SPEC = json.loads((ROOT / "dv" / "tests" / "cases" / "top_armed_abort.json").read_text())
CASE_DIR = sim.BUILD_ROOT / "top" / "armed_abort_cases"
VALUE_FLAGS = ("lbist", "flip_words", "wrong_golden")
SWITCHES = ("compare",)


@pytest.fixture(scope="module")
def design():
    return lnl_tb_run.build_design()


def abort_case(name):
    return sim.shared(f"top_armed_abort_{name}", lambda: lnl_tb_cases.write_model_case(
        SPEC["cases"][name], CASE_DIR / name, VALUE_FLAGS, SWITCHES))


@pytest.mark.parametrize("name", sorted(SPEC["cases"]))
def test_top_armed_abort_case_outcome(name):
    status = json.loads((abort_case(name) / "status.json").read_text())
    assert status["error_code"] == 0
    assert status["pass"] == (SPEC["cases"][name]["outcome"] == "pass"), status


# Each session ends with pass or fail, is followed by CTRL.start (with or
# without CTRL.clear status before it) and by CTRL.abort about 20 cycles
# before the sync word is compared, and the next case then runs with every
# check on. The STATUS read after each abort expects done, error 6, neither
# pass nor fail, and the match bits of the session before.
@pytest.mark.parametrize("scenario", sorted(SPEC["runs"]))
def test_top_abort_while_armed(design, scenario):
    first, second, third = (abort_case(name) for name in SPEC["runs"][scenario])
    lnl_tb_run.run_case(design, first, scenario=scenario, next_case=second, third_case=third)
