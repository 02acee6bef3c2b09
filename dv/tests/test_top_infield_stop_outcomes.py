"""In-field build: the outcome that an abort in or next to the start cycle leaves after an ended session."""

import json
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402
from lnl_model import infield  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield_stop_outcomes.json").read_text())
CASE_DIR = lnl_tb_infield_run.CASE_DIR

PASS_CASE = "infield_c64_l8_outcome_pass"
FAIL_CASE = "infield_c64_l8_outcome_fail"
BEFORE_START = "infield_c64_l8_abort_before_start_cycle"
IN_START = "infield_c64_l8_abort_in_start_cycle"
IN_START_WITH_CLEAR = "infield_c64_l8_abort_and_clear_in_start_cycle"
AFTER_START = "infield_c64_l8_abort_after_start_cycle"
APB_START = "infield_c64_l8_apb_start_first_abort"

ERROR_ABORT = 6
REG_CTRL = 0x001
CTRL_ABORT = 0x2
CTRL_CLEAR_STATUS = 0x4
# STATUS fields armed, running, done, pass, fail, error code and both signature-match bits
STATUS_FIELDS = 0x3F1F
# infield.txt lines that hold the stream settings rather than the outcome
SETTING_KEYS = ("start", "base", "words", "burst", "timing", "drain", "lbist_only", "activate_late", "light")
# Registers that the start clears at the end of S and that no cycle of this
# session changes again: CYCLES, PATTERNS, STALLS, SHIFTS, MISR, LBIST_MISR,
# FAIL_LOG_STATUS, STREAM_STATUS, TP_STATUS, and BUS_ERROR, which only a bus error sets
CLEARED = (infield.REG_CYCLES_LO, infield.REG_CYCLES_HI, infield.REG_PATTERNS, infield.REG_STALLS,
           infield.REG_SHIFTS, infield.REG_MISR_LO, infield.REG_MISR_LO + 1, infield.REG_LBIST_MISR_LO,
           infield.REG_LBIST_MISR_LO + 1, infield.REG_FAIL_LOG_STATUS, infield.REG_STREAM_STATUS,
           lnl_tb_infield_cases.REG_TP_STATUS, infield.REG_BUS_ERROR_LO, infield.REG_BUS_ERROR_HI)
FAIL_LOG_VALID = 1 << 31


def ctrl_write(spec):
    """The timed CTRL write of a case whose abort is placed by its access phase."""
    data = CTRL_ABORT | (CTRL_CLEAR_STATUS if spec.get("clear_status") else 0)
    return f"access {spec['abort_access']} write {REG_CTRL:03x} {data:08x} 00000000"


def model_spec(spec):
    return {k: v for k, v in spec.items() if k not in ("abort_access", "clear_status")}


def write_abort_in_start_cycle(spec, directory):
    """The case of spec stopped by a CTRL.abort performed in the cycle of its
    sm_start pulse, so that its error cycle e is S.

    The model steps a session from cycle S + 1 on, so the outcome is written
    from the specification here. The session starts in S, which clears the
    status, the counters, both MISRs and the failure log at its end. Scan
    enable rises in S + 1 and, being high in e + 1, is low from e + 2 with no
    pulse, and domain_clk follows clk from e + 3. Done and error 6 are seen
    from e + 2, with neither pass nor fail and a cycle count of e - S = 0.
    With clear_status the same write clears the status at the end of S, while
    the core is armed, which changes nothing that the start does not clear.
    """
    if spec.get("pipe", 0) or spec.get("start", "sm") != "sm":
        raise ValueError("the abort in the start cycle is written for an sm_start at Q = 0")
    lnl_tb_infield_cases.write_case(model_spec(spec), directory)
    out = pathlib.Path(directory)

    clean_events = (out / "events.txt").read_text().splitlines()
    if any(line.startswith("tp ") for line in clean_events):
        raise ValueError("the case must keep tp_enable at zero")
    error = 0
    done = error + 2
    scan_low = error + 2
    free = max(scan_low, done) + 1
    events = [clean_events[0], ctrl_write(spec), "se 1 1", f"se {scan_low} 0",
              f"end {max(error, free, done) + 4}", f"free {free}"]
    lnl_tb_infield_cases.write_lines(out / "events.txt", events)
    lnl_tb_infield_cases.write_lines(out / "toggles.txt", [])
    for load in out.glob("load_*.txt"):
        load.unlink()

    settings = [line for line in (out / "infield.txt").read_text().splitlines() if line.split()[0] in SETTING_KEYS]
    enable = spec.get("irq_enable", lnl_tb_infield_cases.DEFAULT_IRQ_ENABLE)
    irq = infield.IRQ_DONE | infield.IRQ_ERROR
    settings += [f"done {done}", f"end_of_session {error}", f"error {ERROR_ABORT}", "pass 0", "fail 0",
                 f"cycles {error}", "pulses 0", f"irq {enable:x} {irq:x}", "irq_after_clear 0 1f"]
    lnl_tb_infield_cases.write_lines(out / "infield.txt", settings)

    # TP_TABLE and TP_CTRL read back as configured, as in the clean case
    test_points = [line for line in (out / "final.txt").read_text().splitlines()
                   if line.startswith("read ") and lnl_tb_infield_cases.REG_TP_TABLE <= int(line.split()[1], 16)
                   <= lnl_tb_infield_cases.REG_TP_CTRL]
    status = infield.STATUS_DONE | ERROR_ABORT << 8
    final = [f"poll {infield.REG_STATUS:03x} {infield.STATUS_DONE:08x} {infield.STATUS_DONE:08x}",
             f"read {infield.REG_STATUS:03x} {status:08x} {STATUS_FIELDS:08x}"]
    final += [f"read {address:03x} 00000000 ffffffff" for address in CLEARED]
    final.append(f"read {infield.REG_FAIL_LOG0:03x} 00000000 {FAIL_LOG_VALID:08x}")
    final += test_points
    final.append(f"read {infield.REG_IRQ_STATUS:03x} {irq:08x} ffffffff")
    lnl_tb_infield_cases.write_lines(out / "final.txt", final)


def write_abort_before_start_cycle(spec, directory):
    """The case of spec with a CTRL.abort performed in the cycle before its
    sm_start pulse. It acts in the pulse cycle, where no session is armed or
    running, so it has no effect and the session runs as the model gives it."""
    result = lnl_tb_infield_cases.write_case(model_spec(spec), directory)
    events = pathlib.Path(directory) / "events.txt"
    events.write_text(events.read_text() + ctrl_write(spec) + "\n")
    return result


def generate(name, spec):
    access = spec.get("abort_access")
    if access == -1:
        write_abort_in_start_cycle(spec, CASE_DIR / name)
        return name, (ERROR_ABORT, False, False, 0)
    if access == -2:
        result = write_abort_before_start_cycle(spec, CASE_DIR / name)
    elif access is None:
        result = lnl_tb_infield_cases.write_case(spec, CASE_DIR / name)
    else:
        raise ValueError(f"{name}: no writer for an abort with its access phase in S{access:+d}")
    return name, (result.error_code, result.passed, result.failed,
                  result.timing.error_cycle if result.error_code else None)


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


def first_burst(name):
    lines = (CASE_DIR / name / "infield.txt").read_text().splitlines()
    settings = {line.split()[0]: line.split()[1:] for line in lines}
    setup = infield.StreamSetup(base=int(settings["base"][0], 16), words=int(settings["words"][0]),
                                burst=int(settings["burst"][0]))
    return infield.bursts(setup)[0]


def check_outcomes(cases):
    assert cases[PASS_CASE] == (0, True, False, None)
    assert cases[FAIL_CASE] == (0, False, True, None)
    assert cases[BEFORE_START] == cases[PASS_CASE]
    assert cases[IN_START] == cases[IN_START_WITH_CLEAR] == (ERROR_ABORT, False, False, 0)
    assert cases[AFTER_START] == (ERROR_ABORT, False, False, 1)
    assert cases[APB_START] == (ERROR_ABORT, False, False, 2)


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
    word, beats = first_burst(IN_START)
    assert session_requests(output, 2) == [(word, beats, 1)]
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
