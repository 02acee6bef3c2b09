"""LBIST-only sessions of the tester build: no stream phase, whatever chan_in carries after the sync word."""

import json
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases, lnl_tb_run  # noqa: E402

SPEC = json.loads((ROOT / "dv" / "tests" / "cases" / "top_lbist_only.json").read_text())
CASE_DIR = sim.BUILD_ROOT / "top" / "lbist_only_cases"
VALUE_FLAGS = ("lbist", "setup", "hold", "pipe", "lbist_hold", "wrong_golden")
SWITCHES = ("lbist_only", "reset_settings")
STATUS_LBIST_MATCH = 1 << 12
STATUS_FINAL_MATCH = 1 << 13


@pytest.fixture(scope="module")
def design():
    return lnl_tb_run.build_design()


def lbist_only_case(name):
    return sim.shared(f"top_lbist_only_{name}", lambda: lnl_tb_cases.write_model_case(
        SPEC["cases"][name], CASE_DIR / name, VALUE_FLAGS, SWITCHES))


def final_status(case_dir):
    """STATUS as the case's final checks read it, with its mask."""
    for line in (case_dir / "final.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "read" and int(fields[1], 16) == 0x002:
            return int(fields[2], 16), int(fields[3], 16)
    raise AssertionError(f"{case_dir} reads no STATUS")


@pytest.mark.parametrize("name", sorted(SPEC["cases"]))
def test_top_lbist_only_case_shape(name):
    """Each case is the session it is named after, by the model: N LBIST
    patterns and nothing else, no channel word taken, no X in the MISR, and
    the outcome and match bits that its golden signatures give."""
    spec = SPEC["cases"][name]
    case = lbist_only_case(name)
    status = json.loads((case / "status.json").read_text())
    assert status["error_code"] == 0 and status["x_violations"] == 0, status
    assert status["registers"]["PATTERNS"] == spec["lbist"], status["registers"]
    assert (case / "stream.txt").read_text() == ""
    lbist_word = next(int(line.split()[2], 16) for line in (case / "config.txt").read_text().splitlines()
                      if line.startswith("write 008 "))
    assert lbist_word >> 31 == 1 and lbist_word & 0xFFFF == spec["lbist"]
    value, mask = final_status(case)
    assert mask & (STATUS_LBIST_MATCH | STATUS_FINAL_MATCH) == STATUS_LBIST_MATCH | STATUS_FINAL_MATCH
    assert value & 0x1F == (0xC if spec["outcome"] == "pass" else 0x14), hex(value)
    wrong = spec.get("wrong_golden")
    if wrong:
        assert bool(value & STATUS_LBIST_MATCH) == (wrong != "lbist")
        assert bool(value & STATUS_FINAL_MATCH) == (wrong != "final")
    # the final compare reads the MISR after the last flush shift, as the LBIST golden compare does
    assert status["misr"] == status["lbist_misr"]


# Three LBIST-only sessions in one simulation, each checked cycle by cycle on
# every port and by its final registers, with chan_in held at zero or driven
# with junk after each sync word
@pytest.mark.parametrize("run", sorted(SPEC["runs"]))
def test_top_lbist_only_sessions(design, run):
    names = SPEC["runs"][run]["cases"]
    first, second, third = (lbist_only_case(name) for name in names)
    lnl_tb_run.run_case(design, first, scenario="three_sessions", next_case=second, third_case=third,
                        plusargs=[f"+chan_idle={SPEC['runs'][run]['chan_idle']}"])
