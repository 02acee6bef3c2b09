"""In-field build: an LBIST-only session issues no read request."""

import json
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield_lbist_only.json").read_text())
CASE_DIR = lnl_tb_infield_run.CASE_DIR
NAME = "infield_c64_l4_lbist_only_n2"


def generate(name, spec):
    result = lnl_tb_infield_cases.write_case(spec, CASE_DIR / name)
    return name, (result.error_code, result.passed or result.failed, result.delivered, result.cycles)


cases, design = lnl_tb_infield_run.module_fixtures("top_infield_lbist_only_cases", CASES, generate)


# N = 2 at 64 chains by 4 cells: no stream word is taken, so the session ends
# on the model's schedule with a verdict and error 0, and the memory sees no
# request from the start to the end of the final checks
def test_infield_lbist_only_issues_no_request(design, cases):
    error, verdict, delivered, cycles = cases[NAME]
    assert CASES[NAME]["lbist"] == 2 and CASES[NAME]["lbist_only"]
    assert not error and verdict and delivered == 0 and cycles > 0
    output = lnl_tb_infield_run.run_case(design, CASE_DIR / NAME, plusargs=["+log_requests"])
    assert "memory: 0 bursts" in output
    assert "request:" not in output
