"""In-field build: the outcome that an abort in or next to the start cycle leaves after an ended session."""

import json
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402
from lnl_model import infield  # noqa: E402
from lnl_model.predictor import ERROR_ABORT  # noqa: E402
from lnl_model.session import STATUS_FIELDS  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield_stop_outcomes.json").read_text())
CASE_DIR = lnl_tb_infield_run.CASE_DIR

PASS_CASE = "infield_c64_l8_outcome_pass"
FAIL_CASE = "infield_c64_l8_outcome_fail"
BEFORE_START = "infield_c64_l8_abort_before_start_cycle"
IN_START = "infield_c64_l8_abort_in_start_cycle"
IN_START_WITH_CLEAR = "infield_c64_l8_abort_and_clear_in_start_cycle"
AFTER_START = "infield_c64_l8_abort_after_start_cycle"
APB_START = "infield_c64_l8_apb_start_first_abort"

REG_CTRL = 0x001
CTRL_ABORT = 0x2
CTRL_CLEAR_STATUS = 0x4


def ctrl_write(spec):
    """The timed CTRL write of a case whose abort is placed by its access phase."""
    data = CTRL_ABORT | (CTRL_CLEAR_STATUS if spec.get("clear_status") else 0)
    return f"access {spec['abort_access']} write {REG_CTRL:03x} {data:08x} 00000000"


def model_spec(spec):
    """The spec as the case writer takes it, with the abort as its error cycle,
    one cycle after the cycle in which the core performs the write."""
    model = {k: v for k, v in spec.items() if k not in ("abort_access", "clear_status")}
    model["abort"] = spec["abort_access"] + 1
    return model


def write_abort_case(spec, directory):
    """The case of spec with a CTRL.abort whose access phase is placed next to
    the sm_start pulse, written from the model.

    One performed in the cycle before the pulse finds no session and has no
    effect. One performed in the cycle of the pulse has its error cycle in S.
    With clear_status the same write also clears the status at the end of S,
    while the core is armed, which changes nothing that the start does not
    clear. Writes that the testbench's own abort cannot make go in as a timed
    access.
    """
    if spec.get("start", "sm") != "sm":
        raise ValueError("an abort next to the start cycle needs an sm_start")
    model = model_spec(spec)
    result = lnl_tb_infield_cases.write_case(model, directory)
    out = pathlib.Path(directory)
    if spec.get("clear_status") or model["abort"] < 0:
        infield_lines = (out / "infield.txt").read_text().splitlines()
        lnl_tb_infield_cases.write_lines(out / "infield.txt", [line for line in infield_lines
                                                               if not line.startswith("abort ")])
        events = (out / "events.txt").read_text().splitlines()
        lnl_tb_infield_cases.write_lines(out / "events.txt", events[:1] + [ctrl_write(spec)] + events[1:])

    # The reads after an error leave out the fields that a golden compare may
    # have set. A session stopped before its first pulse has had no compare,
    # so these keep the clear of the start, as do armed and running after done.
    timing = result.timing
    if result.error_code and timing.last_shift is None and timing.last_capture is None:
        final = (out / "final.txt").read_text().splitlines()
        final += [f"read {infield.REG_STATUS:03x} {result.status:08x} {STATUS_FIELDS:08x}",
                  f"read {infield.REG_LBIST_MISR_LO:03x} 00000000 ffffffff",
                  f"read {infield.REG_LBIST_MISR_LO + 1:03x} 00000000 ffffffff"]
        lnl_tb_infield_cases.write_lines(out / "final.txt", final)
    return result


def generate(name, spec):
    if "abort_access" in spec:
        result = write_abort_case(spec, CASE_DIR / name)
    else:
        result = lnl_tb_infield_cases.write_case(spec, CASE_DIR / name)
    return name, dict(outcome=(result.error_code, result.passed, result.failed,
                               result.timing.error_cycle if result.error_code else None),
                      requests=result.requests)


cases, design = lnl_tb_infield_run.module_fixtures("top_infield_stop_outcome_cases", CASES, generate)


def run(design, name, **options):
    return lnl_tb_infield_run.run_case(design, CASE_DIR / name, **options)


def session_requests(output, number):
    """(first word, beats, rise cycle from S) of every request that session number logs."""
    text = output.split(f"session {number}:")[1].split(f"session {number + 1}:")[0]
    requests = []
    for line in text.splitlines():
        if line.startswith("request: word "):
            fields = line.replace(",", "").split()
            requests.append((int(fields[2]), int(fields[3]), int(fields[6].removeprefix("S+"))))
    return requests


def check_outcomes(cases):
    outcomes = {name: case["outcome"] for name, case in cases.items()}
    assert outcomes[PASS_CASE] == (0, True, False, None)
    assert outcomes[FAIL_CASE] == (0, False, True, None)
    assert outcomes[BEFORE_START] == outcomes[PASS_CASE]
    assert outcomes[IN_START] == outcomes[IN_START_WITH_CLEAR] == (ERROR_ABORT, False, False, 0)
    assert outcomes[AFTER_START] == (ERROR_ABORT, False, False, 1)
    assert outcomes[APB_START] == (ERROR_ABORT, False, False, 2)
    assert cases[IN_START]["requests"] is not None


# A session that ends with pass or fail, then an abort performed in the cycle
# of the next sm_start pulse, so that its error cycle is S: done with error 6
# and neither pass nor fail, at STATUS and at the sm_* ports, and a clean
# session after it. The burst decided in S is still raised, in S + 1, and no
# other.
@pytest.mark.parametrize("before", [PASS_CASE, FAIL_CASE], ids=["after_pass", "after_fail"])
def test_infield_abort_in_start_cycle_clears_outcome(design, cases, before):
    check_outcomes(cases)
    output = run(design, before, scenario="three_sessions", second=CASE_DIR / IN_START,
                 third=CASE_DIR / PASS_CASE, plusargs=["+log_requests"])
    assert session_requests(output, 2) == cases[IN_START]["requests"]
    assert "session 3 done" in output


# The same after CTRL.clear status, which clears done, pass, fail, the error
# code and the counters and leaves the signature-match bits
@pytest.mark.parametrize("before", [PASS_CASE, FAIL_CASE], ids=["after_pass", "after_fail"])
def test_infield_abort_in_start_cycle_after_clear_status(design, cases, before):
    check_outcomes(cases)
    output = run(design, before, scenario="clear_status_between", second=CASE_DIR / IN_START,
                 third=CASE_DIR / PASS_CASE)
    assert "session 3 done" in output


# One CTRL write of abort and clear status performed in the cycle of the
# sm_start pulse: the abort stops the session in S, and the clear takes effect
# at the end of S, while the core is armed and no session runs
@pytest.mark.parametrize("before", [PASS_CASE, FAIL_CASE], ids=["after_pass", "after_fail"])
def test_infield_abort_and_clear_status_in_start_cycle(design, cases, before):
    check_outcomes(cases)
    output = run(design, before, scenario="three_sessions", second=CASE_DIR / IN_START_WITH_CLEAR,
                 third=CASE_DIR / PASS_CASE)
    assert "session 3 done" in output


# An abort performed in the cycle before the sm_start pulse finds no session
# and has no effect, and one performed in S stops the session in S + 1
@pytest.mark.parametrize("name", [BEFORE_START, AFTER_START], ids=["before_start_cycle", "after_start_cycle"])
def test_infield_abort_next_to_start_cycle(design, cases, name):
    check_outcomes(cases)
    output = run(design, PASS_CASE, scenario="three_sessions", second=CASE_DIR / name, third=CASE_DIR / PASS_CASE)
    assert "session 3 done" in output


# After a CTRL.start the APB can perform the next write in S + 1 at the
# earliest, so the abort stops the running session in S + 2
def test_infield_first_abort_after_apb_start(design, cases):
    check_outcomes(cases)
    output = run(design, PASS_CASE, scenario="three_sessions", second=CASE_DIR / APB_START,
                 third=CASE_DIR / PASS_CASE)
    assert "session 2: apb start" in output and "session 3 done" in output
