"""Diagnosis unload of the tester build against reference-model cases."""

import json
import os
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases, lnl_tb_run  # noqa: E402

SPEC = json.loads((ROOT / "dv" / "tests" / "cases" / "top_diagnosis.json").read_text())
CASES = SPEC["cases"]
CASE_DIR = sim.BUILD_ROOT / "top" / "diagnosis"
FULL = os.environ.get("LNL_TOP_FULL") == "1"

VALUE_FLAGS = ("lbist", "setup", "hold", "pipe", "watchdog", "abort_cycle", "probe", "flip_words",
               "capture_codes", "swap_geometry", "diagnose", "invert", "polarity", "defect")
SWITCHES = ("swap", "compare")

OUTPUTS = 16
ERROR_TIMEOUT = 5
ERROR_ABORT = 6

# The testbench needs about 200 cycles from S to shift in a timed register request
EARLIEST_TIMED_ACCESS = 240


def write_case(spec, out):
    """Write one case with the reference model's case tool; return its directory."""
    return lnl_tb_cases.write_model_case(spec, out, VALUE_FLAGS, SWITCHES)


def case(name, suffix="", **changes):
    """A named case, or a variant of it with changed options, written once per run."""
    label = f"{name}_{suffix}" if suffix else name
    return sim.shared(f"top_diagnosis_{label}", lambda: write_case({**CASES[name], **changes}, CASE_DIR / label))


@pytest.fixture(scope="module")
def design():
    return lnl_tb_run.build_design()


def status_of(case_dir):
    return json.loads((case_dir / "status.json").read_text())


# Fields of an event line given in hex, counted from the cycle as field 1
HEX_FIELDS = {"out": (3, 4), "capture": (2,)}


def event_lines(case_dir, kind):
    lines = (case_dir / "events.txt").read_text().splitlines()
    hex_fields = HEX_FIELDS.get(kind, ())
    return [[int(field, 16 if n in hex_fields else 10) for n, field in enumerate(line.split()[1:], start=1)]
            for line in lines if line.startswith(kind + " ")]


def groups(chain_count):
    return -(-chain_count // OUTPUTS)


def geometry(spec, number):
    """Chain count and length of pattern number (LBIST patterns first)."""
    stream = number - spec.get("lbist", 0)
    if spec.get("swap_geometry") and stream >= spec["patterns"] // 2:
        count, length = (int(v) for v in spec["swap_geometry"].split(":"))
        return count, length
    return spec["chains"], spec["length"]


def diagnosed(spec):
    """Pattern numbers of the stream patterns with the diagnose bit."""
    lbist = spec.get("lbist", 0)
    text = spec.get("diagnose", "")
    picks = range(spec["patterns"]) if text == "all" else [int(v) for v in text.split(",") if v]
    return [lbist + index for index in picks]


def stream_patterns(spec):
    """The stream patterns as the case tool builds them, for their header fields."""
    from lnl_model import cases
    args = [str(v) for v in ("top", "--seed", spec["seed"], "--chains", spec["chains"], "--length",
                             spec["length"], "--patterns", spec["patterns"], "--out", "unused")]
    for flag in VALUE_FLAGS:
        if spec.get(flag) is not None:
            args += ["--" + flag.replace("_", "-"), str(spec[flag])]
    args += ["--" + flag for flag in SWITCHES if spec.get(flag)]
    return cases.make_session(cases.case_parser().parse_args(args))[0]


def unload_pulses(status, pattern):
    return [pulse for pulse, number, _ in status["unloads"] if number == pattern]


def entry(fields):
    """pattern, shift, mismatch, pass and diagnose of a failure-log entry in status.json."""
    return tuple(fields) + (0, 0) if len(fields) == 3 else tuple(fields)


def check_schedule(name, case_dir):
    """The model's diagnosis unload against the specification's counts: G x L
    unload shifts for each diagnosis pattern and a rotate event after every
    pass but the last."""
    spec = CASES[name]
    status = status_of(case_dir)
    numbers = diagnosed(spec)
    assert status["diagnose_patterns"] == len(numbers), status
    assert status["x_violations"] == 0, status
    assert status["diagnose_passes"] == sum(groups(geometry(spec, n)[0]) for n in numbers), status
    rotations = event_lines(case_dir, "rotate")
    for number in numbers:
        count, length = geometry(spec, number)
        assert len(unload_pulses(status, number)) == groups(count) * length, (name, number)
        passes = sorted(rotation for _, pattern, rotation in rotations if pattern == number)
        assert passes == list(range(groups(count) - 1)), (name, number, passes)
    return status


@pytest.mark.parametrize("name", [
    pytest.param(name, marks=pytest.mark.skipif(spec.get("full") and not FULL,
                                                reason="full size needs LNL_TOP_FULL=1"))
    for name, spec in CASES.items() if name != "diag_c64_l16_stop_base"
])
def test_top_diagnosis_case(design, name):
    case_dir = case(name)
    status = check_schedule(name, case_dir)
    assert not status["error_code"], status
    lnl_tb_run.run_case(design, case_dir, timeout=7200)


# The full-size case between ordinary patterns has a diagnosis compare
# pattern (stream pattern 1) with 16 x 1,024 = 16,384 expect words, and a
# diagnosis pattern without compare (stream pattern 2). Its last expect word
# is flipped, and must come back as the one entry, of pass 15 and shift
# 1,023, so every word arrived and was taken in order.
def test_top_diagnosis_full_size_expect_words():
    name = "diag_c256_l1024_between_ordinary"
    status = status_of(case(name))
    entries = [entry(e) for e in status["fail_log"]]
    assert [(e[0], e[1], e[3], e[4]) for e in entries] == [(1, 1023, 15, 1)], entries


# Pass 12 of 200 chains shows chains 192 to 199 on outputs 0 to 7, and the
# upper outputs read zero. Pattern 2 has no compare bit, so every output is
# enabled and checked on chan_out.
def test_top_diagnosis_last_pass_upper_outputs_zero():
    name = "diag_c200_l16_thirteen_passes"
    case_dir = case(name)
    status = status_of(case_dir)
    length = CASES[name]["length"]
    last_pass = unload_pulses(status, 2)[12 * length:]
    outs = {line[0]: line for line in event_lines(case_dir, "out")}
    assert len(last_pass) == length
    for pulse in last_pass:
        _, _, value, enable = outs[pulse + 1]
        assert value >> 8 == 0 and enable == 0xFFFF, (pulse, hex(value), hex(enable))


# The planted defect comes back as exactly its chain and cell, and the same
# case without it passes with an empty failure log
def test_top_diagnosis_defect_names_chain_and_cell():
    spec = CASES["diag_c200_l128_defect"]
    pattern, chain, cell = (int(v) for v in spec["defect"].split(":"))
    status = status_of(case("diag_c200_l128_defect"))
    entries = [entry(e) for e in status["fail_log"]]
    expected = (pattern, spec["length"] - 1 - cell, 1 << chain % OUTPUTS, chain // OUTPUTS, 1)
    assert entries == [expected], entries
    assert status["diagnose_mismatches"] == 1 and status["fail"], status
    clean = status_of(case("diag_c200_l128_no_defect"))
    assert clean["fail_log"] == [] and clean["pass"] and clean["diagnose_mismatches"] == 0, clean


# Chains with an odd number of inverting links read in odd passes (17 and 20
# in pass 1, 50 and 60 in pass 3), chains with two links (5 and 33), and a
# CHAIN_POLARITY that leaves chain 20 out. Chain 20 then reads complemented
# in pass 1 of the compare pattern, with one entry per shift on output 4,
# 16 in all, which fills the log.
def test_top_diagnosis_polarity_cases_differ_as_expected():
    matching = status_of(case("diag_c64_l16_inverted_links"))
    assert matching["fail_log"] == [] and matching["pass"], matching
    wrong = status_of(case("diag_c64_l16_wrong_polarity"))
    entries = [entry(e) for e in wrong["fail_log"]]
    length = CASES["diag_c64_l16_wrong_polarity"]["length"]
    assert entries and all(e[0] == 1 and e[2] == 1 << 4 and e[3] == 1 and e[4] == 1 for e in entries), entries
    assert [e[1] for e in entries] == list(range(length)), entries
    partition = (case("diag_c64_l16_wrong_polarity") / "partition.txt").read_text().split("\n")
    assert "invert 20 16" in partition


# Defects in chains with an odd number of inverting links, read in odd
# passes: with the right polarity each comes back as exactly its chain and
# cell. With chain 20's bit left out, its 16 false entries fill the log in
# pass 1 and the real defect of pass 3 is dropped.
def test_top_diagnosis_defects_behind_inverting_links():
    spec = CASES["diag_c64_l16_inverted_links_defects"]
    length = spec["length"]
    expected = []
    for item in spec["defect"].split(","):
        pattern, chain, cell = (int(v) for v in item.split(":"))
        expected.append((pattern, length - 1 - cell, 1 << chain % OUTPUTS, chain // OUTPUTS, 1))
    status = status_of(case("diag_c64_l16_inverted_links_defects"))
    assert [entry(e) for e in status["fail_log"]] == expected, status["fail_log"]

    wrong = status_of(case("diag_c64_l16_wrong_polarity_defect"))
    entries = [entry(e) for e in wrong["fail_log"]]
    assert [e[3] for e in entries] == [1] * length + [3], entries
    assert entries[-1] == expected[-1], entries
    final = (case("diag_c64_l16_wrong_polarity_defect") / "final.txt").read_text()
    assert "read 032 00010110 ffffffff" in final, "one entry dropped from a full log"


# Stops and resets inside the compare diagnosis pattern of the stop base:
# in a shift run in the middle of pass 1, in the decision cycle of the first
# shift of pass 1, in the cycle before the last pulse of pass 0, which still
# pulses and completes the pass, and in a shift run in the middle of the last
# pass, which shifts zeros in.
def stop_cycles(case_dir):
    status = status_of(case_dir)
    pattern = SPEC["stop_pattern"]
    length = CASES["diag_c64_l16_stop_base"]["length"]
    pulses = unload_pulses(status, pattern)
    cycles = {
        "pass_middle": pulses[length + length // 2] + 1,
        "pass_start": pulses[length] - 2,
        "pass_end": pulses[length - 1] - 1,
        "last_pass": pulses[-length // 2] + 1,
    }
    assert min(cycles.values()) > EARLIEST_TIMED_ACCESS, cycles
    return cycles


STOPS = ["pass_middle", "pass_start", "pass_end", "last_pass"]


@pytest.mark.parametrize("where", STOPS)
def test_top_diagnosis_abort_then_clean_session(design, where):
    base = case("diag_c64_l16_stop_base")
    cycle = stop_cycles(base)[where]
    variant = case("diag_c64_l16_stop_base", f"abort_{where}", abort_cycle=cycle)
    status = status_of(variant)
    assert status["error_code"] == ERROR_ABORT and status["error_cycle"] == cycle, status
    lnl_tb_run.run_case(design, variant, scenario="abort_and_restart", next_case=base)


@pytest.mark.parametrize("where", STOPS)
def test_top_diagnosis_watchdog_stop(design, where):
    base = case("diag_c64_l16_stop_base")
    cycle = stop_cycles(base)[where]
    variant = case("diag_c64_l16_stop_base", f"watchdog_{where}", watchdog=cycle, probe=2)
    status = status_of(variant)
    assert status["error_code"] == ERROR_TIMEOUT and status["error_cycle"] == cycle, status
    # pass 0 is complete at every one of these stops, and pass 1 only in the last pass
    rotations = [r for _, p, r in event_lines(variant, "rotate") if p == SPEC["stop_pattern"]]
    passes = groups(CASES["diag_c64_l16_stop_base"]["chains"])
    assert rotations == (list(range(passes - 1)) if where == "last_pass" else [0]), rotations
    lnl_tb_run.run_case(design, variant)


# The core reset falls in the middle of the cycle after the offset, here a
# pulse in the middle of pass 1 of the first diagnosis pattern. The scenario
# checks every output until the next session, refuses a request whose
# Update-DR meets the first tck cycle after the release, reads the reset
# values (CHAIN_POLARITY too, which the case with inverting links wrote) and
# runs the clean case again.
@pytest.mark.parametrize("name", ["diag_c64_l16_stop_base", "diag_c64_l16_inverted_links"])
def test_top_diagnosis_core_reset_in_pass(design, name):
    base = case(name)
    status = status_of(base)
    length = CASES[name]["length"]
    pulse = unload_pulses(status, diagnosed(CASES[name])[0])[length + length // 2]
    lnl_tb_run.run_case(design, base, scenario="core_reset", event_offset=pulse - 1)


def test_top_diagnosis_stop_base(design):
    case_dir = case("diag_c64_l16_stop_base")
    check_schedule("diag_c64_l16_stop_base", case_dir)
    lnl_tb_run.run_case(design, case_dir)


# Inverting links and defects on ordinary patterns: pattern 1 has no expect
# section, so its defect reaches the MISR only, and pattern 2 compares, so
# its two defects give entries with pass 0 and diagnose 0
def test_top_diagnosis_defects_on_ordinary_patterns():
    status = status_of(case("diag_c64_l16_links_and_defect_ordinary"))
    entries = [entry(e) for e in status["fail_log"]]
    assert entries and all(e[0] == 2 and e[3:] == (0, 0) for e in entries), entries
    assert status["diagnose_mismatches"] == 0 and status["fail"], status


# The case tool gives stream pattern i mask mode i mod 4 when no chain can
# capture an X, so every mode meets a diagnosis pattern
def test_top_diagnosis_mask_modes_present():
    patterns = stream_patterns(CASES["diag_c64_l16_mask_modes"])
    assert {p.mask_mode for p in patterns if p.diagnose} == {0, 1, 2, 3}


# Every pattern of the LOS cases launches on its last load shift, with the
# capture pulse in the next cycle, the diagnosis patterns included
@pytest.mark.parametrize("name", ["diag_c64_l16_los_q0", "diag_c64_l16_los_q4"])
def test_top_diagnosis_los_around_diagnosis(name):
    spec = CASES[name]
    case_dir = case(name)
    shifts = {line[0] for line in event_lines(case_dir, "shift")}
    captures = sorted({line[0] for line in event_lines(case_dir, "capture")})
    launches = [c for c in captures if c - 1 in shifts]
    assert len(launches) == spec["patterns"] + spec.get("lbist", 0), launches
    assert status_of(case_dir)["pipe"] == spec["pipe"]
    assert all(p.capture_code in (1, 3) for p in stream_patterns(spec))


# X chains of 256 chains left to the compare enables in the compare
# diagnosis patterns and masked in the others must never reach chan_out or
# the MISR, whatever values the planted X sources take
@pytest.mark.parametrize("seed", [4, 5])
def test_top_diagnosis_hidden_x(design, seed):
    name = "diag_c256_l16_x_chains"
    case_dir = case(name)
    assert status_of(case_dir)["x_chains"], "the case needs X chains"
    lnl_tb_run.run_case(design, case_dir, seed=seed)


# Register rules from a diagnosis pass on: STATUS reads running, and writes
# of SE_TIMING and CHAIN_POLARITY (locked configuration), ID and an unmapped
# address are refused, so CHAIN_POLARITY keeps the case's value. Each access
# takes a few hundred cycles, so the case gets eight patterns to last past
# the third.
def test_top_diagnosis_register_rules_in_pass(design):
    name = "diag_c64_l16_inverted_links"
    longer = case(name, "eight_patterns", patterns=8)
    status = status_of(longer)
    length = CASES[name]["length"]
    pulse = unload_pulses(status, diagnosed(CASES[name])[0])[length // 2]
    assert status["cycles"] > pulse + 1200, status["cycles"]
    lnl_tb_run.run_case(design, longer, scenario="access_in_session", event_offset=pulse)
