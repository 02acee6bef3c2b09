"""Early last bits in a stream header: a group that runs past the pattern, and a clean end before the stream's own."""

import json
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases, lnl_tb_run  # noqa: E402
from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_early_last.json").read_text())
TESTER_DIR = sim.BUILD_ROOT / "top" / "early_last_cases"
INFIELD_DIR = sim.BUILD_ROOT / "top_infield" / "early_last_cases"
VALUE_FLAGS = ("lbist", "setup", "hold", "error", "error_pattern", "tp_table", "tp_phases", "tp_entries")
FRAMING = 1


@pytest.fixture(scope="module")
def tester_design():
    return lnl_tb_run.build_design()


@pytest.fixture(scope="module")
def infield_design():
    return lnl_tb_infield_run.build_design()


def check_plant(name, spec, patterns, error_code, error_cycle, first_loads, tp):
    """The planted header ends the session where the case is named."""
    planted = spec["lbist"] + spec["error_pattern"]
    if name == "overrun":
        # the pattern with the last bit starts loading, and its vector shows up to the stop
        assert error_code == FRAMING, error_code
        assert planted in [pattern for _, pattern in first_loads], first_loads
        assert tp[-1] == (error_cycle + 1, 0), tp
        assert len(patterns) == planted + 1
    else:
        assert not error_code, error_code
        assert len(patterns) == planted + 1


@pytest.mark.parametrize("name", ["overrun", "clean_end"])
def test_tester_early_last(tester_design, name):
    spec = CASES["tester"][name]
    case_dir = sim.shared(f"top_early_last_{name}", lambda: lnl_tb_cases.write_model_case(
        spec, TESTER_DIR / name, VALUE_FLAGS, ()))
    status = json.loads((case_dir / "status.json").read_text())
    first_loads = [(cycle - 1, pattern) for pattern, (cycle, _, _) in enumerate(status["tp_changes"][:-1])]
    check_plant(name, spec, status["tp_vectors"], status["error_code"], status["error_cycle"], first_loads,
                lnl_tb_cases.tp_lines(case_dir))
    lnl_tb_run.run_case(tester_design, case_dir)


@pytest.mark.parametrize("name", ["overrun", "clean_end"])
def test_infield_early_last(infield_design, name):
    spec = CASES["infield"][name]
    case_dir = INFIELD_DIR / name

    def write():
        result = lnl_tb_infield_cases.write_case(spec, case_dir)
        return dict(error_code=result.error_code, error_cycle=result.timing.error_cycle,
                    patterns=len(result.session.patterns), first_loads=result.timing.first_loads)
    lnl_tb_infield_run.cloud_table()
    outcome = sim.shared(f"top_infield_early_last_{name}", write)
    check_plant(name, spec, range(outcome["patterns"]), outcome["error_code"], outcome["error_cycle"],
                outcome["first_loads"], lnl_tb_cases.tp_lines(case_dir))
    lnl_tb_infield_run.run_case(infield_design, case_dir)
