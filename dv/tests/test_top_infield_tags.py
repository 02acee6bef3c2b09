"""In-field build: the start that would reuse a session tag with forgotten beats."""

import json
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield_tags.json").read_text())
CASE_DIR = lnl_tb_infield_run.CASE_DIR
SHORT_CASE = "infield_c40_l8_tag_short"

# No rvalid gaps, so the held beats come back one a cycle from their release
# and the test knows the cycle of the last one beforehand
BACK_TO_BACK = ["+gap_percent=0"]


def settings(name):
    lines = (CASE_DIR / name / "infield.txt").read_text().splitlines()
    return {line.split()[0]: line.split()[1:] for line in lines}


def generate(name, spec):
    result = lnl_tb_infield_cases.write_case(spec, CASE_DIR / name)
    return name, (result.error_code, result.passed)


cases, design = lnl_tb_infield_run.module_fixtures("top_infield_tag_cases", CASES, generate)


# A session cut at its drain limit with its last beats held by the memory,
# fourteen short sessions, the session before the reuse (draining from its
# S + 1), refused starts by sm_start and CTRL.start, the held beats dropped on
# their return, and a start in the first cycle after the last of them
@pytest.mark.parametrize("kind,cut,code", [("sm", "infield_c72_l8_tag_cut_underrun", 4),
                                           ("apb", "infield_c72_l8_tag_cut_abort", 6)])
def test_infield_start_refused_on_tag_with_forgotten_beats(design, cases, kind, cut, code):
    assert cases[cut] == (code, False)
    assert cases[SHORT_CASE] == (0, True)

    # Every burst is requested well before the session ends, so the beats
    # from the lost word to the last stream word are the ones forgotten
    cut_settings = settings(cut)
    owed = int(cut_settings["words"][0]) - int(cut_settings["fault"][0])
    output = lnl_tb_infield_run.run_case(design, CASE_DIR / cut, scenario=f"tag_reuse_{kind}",
                                         second=CASE_DIR / SHORT_CASE, plusargs=BACK_TO_BACK)
    assert f"{owed} forgotten beats owed on the next tag" in output
    assert f"{owed} of them for an earlier session" in output
    assert "session 17:" in output
