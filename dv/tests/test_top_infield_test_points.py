"""In-field build: test-point group enables through LBIST phases and top-up patterns, against the model."""

import json
import pathlib
import sys
from types import SimpleNamespace

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield_test_points.json").read_text())
PLAIN_CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield.json").read_text())
CASE_DIR = lnl_tb_infield_run.CASE_DIR


def table_of(spec):
    table = [(0, 0)] * lnl_tb_infield_cases.TP_ENTRIES
    for index, item in enumerate(filter(None, spec.get("tp_table", "").split(","))):
        start, _, enables = item.partition(":")
        table[index] = (int(start), int(enables, 16))
    return table


def header_entries(spec):
    entries = [int(e) for e in filter(None, spec.get("tp_entries", "").split(","))] or [0]
    return [entries[i % len(entries)] for i in range(spec["patterns"])]


def lbist_entry(table, phases, pattern):
    """Entry of an LBIST pattern by the phase rule, written out here apart from the model."""
    phases = min(max(phases, 1), lnl_tb_infield_cases.TP_ENTRIES)
    return max(k for k in range(phases) if k == 0 or table[k][0] <= pattern)


def generate(name, spec):
    result = lnl_tb_infield_cases.write_case(spec, CASE_DIR / name)
    session = result.session
    return name, SimpleNamespace(error_code=result.error_code, passed=result.passed, failed=result.failed,
                                 cycles=result.cycles, tp_entries=list(session.tp_entries),
                                 tp_vectors=list(session.tp_vectors), tp_stream=list(session.tp_stream),
                                 tp_changes=list(session.tp_changes),
                                 first_loads=list(result.timing.first_loads),
                                 captures=sorted({cycle for _, cycle, _ in result.timing.captures}),
                                 last_unload=max(pulse for pulse, _, unload in result.timing.shifts if unload),
                                 lengths=[pattern.length for pattern in session.patterns],
                                 log=lnl_tb_infield_cases.fail_log_entries(session))


cases, design = lnl_tb_infield_run.module_fixtures("top_infield_test_point_cases", CASES, generate)


def run(design, name, **options):
    return lnl_tb_infield_run.run_case(design, CASE_DIR / name, **options)


def value_at(changes, cycle):
    value = 0
    for change, vector, _ in changes:
        if change <= cycle:
            value = vector
    return value


def check_entries(name, outcome):
    """The model's entries and change cycles against the rules of the specification."""
    spec = CASES[name]
    table = table_of(spec)
    lbist = spec.get("lbist", 0)
    expected = [lbist_entry(table, spec.get("tp_phases", 1), n) for n in range(lbist)]
    expected += header_entries(spec)
    assert outcome.tp_entries == expected, name
    vectors = [table[k][1] if n < lbist or k else 0 for n, k in enumerate(expected)]
    assert outcome.tp_vectors == vectors, name
    assert outcome.tp_stream == [n >= lbist for n in range(len(expected))], name
    # each pattern's vector from n + 1 of its first load decision, 0 from the end on
    for n, pattern in outcome.first_loads:
        assert value_at(outcome.tp_changes, n + 1) == vectors[pattern], (name, n, pattern)
        if n > 0:
            previous = vectors[pattern - 1] if pattern else 0
            assert value_at(outcome.tp_changes, n) == previous, (name, n, pattern)
    # 0 from k + 1, k being the last flush pulse
    assert outcome.tp_changes[-1][:2] == (outcome.last_unload + 1, 0), name


# Key-on sessions by sm_start and by CTRL.start: LBIST phases with their own
# vectors and starts, then top-up patterns that name table entries in their
# headers. The testbench compares tp_enable in every cycle, TP_STATUS at timed
# reads, and the MISR, golden compares and cycle count with the model's.
@pytest.mark.parametrize("name", ["infield_c130_l10_tp_key_on_five_phases",
                                  "infield_c200_l8_tp_apb_start_unordered"])
def test_infield_tp_key_on_session(design, cases, name):
    outcome = cases[name]
    check_entries(name, outcome)
    assert outcome.passed and not outcome.error_code
    lbist = CASES[name]["lbist"]
    assert len(set(outcome.tp_entries[:lbist])) >= 4
    assert len({v for v in outcome.tp_vectors[:lbist]}) >= 4
    run(design, name)


# Unordered starts leave entry 1 unused, and entries 4 and 7 start past N,
# yet the top-up headers reach all three
def test_infield_tp_unused_entries_reached_by_headers(cases):
    name = "infield_c200_l8_tp_apb_start_unordered"
    outcome = cases[name]
    lbist = CASES[name]["lbist"]
    assert not {1, 4, 7} & set(outcome.tp_entries[:lbist])
    assert {1, 4, 7} <= set(outcome.tp_entries[lbist:])


# A release 1.2 stream (header bits 20:18 zero) after an LBIST phase whose
# entry 0 enables groups, with TP_CTRL written 0 (P = 1)
def test_infield_tp_release_1_2_stream_after_lbist(design, cases):
    name = "infield_c96_l12_tp_release_1_2_stream"
    outcome = cases[name]
    check_entries(name, outcome)
    lbist = CASES[name]["lbist"]
    assert set(outcome.tp_vectors[:lbist]) == {0xA5A5}
    assert set(outcome.tp_vectors[lbist:]) == {0}
    run(design, name)


# A core reset falling in the first pulse cycle of a capture burst while
# tp_enable is not 0. tp_enable must be 0 from the first cycle that begins in
# reset, and an APB access has its setup phase in the last reset cycle.
RESET_CASE = "infield_c130_l10_tp_reset"


@pytest.mark.parametrize("access", ["tp_status", "version", "tp_ctrl_write"])
def test_infield_tp_reset_mid_capture(design, cases, access):
    outcome = cases[RESET_CASE]
    check_entries(RESET_CASE, outcome)
    bursts = [cycle for cycle in outcome.captures if cycle - 1 not in outcome.captures]
    lit = [cycle for cycle in bursts if value_at(outcome.tp_changes, cycle)]
    assert lit, "no capture burst with tp_enable set"
    run(design, RESET_CASE, scenario="reset_capture", event_offset=lit[len(lit) // 2],
        plusargs=[f"+first_access={access}"])




# Sessions with and without test points back to back: each case writes the
# whole table, so nothing carries over from the session before
def test_infield_tp_sessions_back_to_back(design, cases):
    plain = "infield_c130_l24_stream_between_tp"
    generate(plain, PLAIN_CASES["infield_c130_l24_stream"])
    run(design, "infield_c130_l10_tp_key_on_five_phases", scenario="three_sessions", second=CASE_DIR / plain,
        third=CASE_DIR / "infield_c96_l12_tp_release_1_2_stream")


# A start in the previous session's scan-enable hold, by sm_start and by
# CTRL.start: tp_enable is 0 from the end of the first session to the first
# load of the second
@pytest.mark.parametrize("scenario", ["restart_sm", "restart_apb"])
def test_infield_tp_restart_in_scan_enable_hold(design, cases, scenario):
    name = "infield_c130_l10_tp_hold64_restart"
    check_entries(name, cases[name])
    run(design, name, scenario=scenario)


# TP_TABLE and TP_CTRL refuse writes in a session with groups on, and keep
# their values. The case has no timed reads, which would hold the APB.
def test_infield_tp_registers_locked_in_session(design, cases):
    run(design, RESET_CASE, scenario="register_rules", event_offset=cases[RESET_CASE].first_loads[2][0])


# Inverting links across the chain-length change at the swap, with a
# diagnosis pattern on each side of it. CHAIN_POLARITY keeps the parity of the
# first length, so the short diagnosis pattern fails, and it alone.
def test_infield_tp_links_across_chain_length_change(design, cases):
    name = "infield_c64_l12_tp_links_length_change"
    outcome = cases[name]
    check_entries(name, outcome)
    lbist = CASES[name]["lbist"]
    stream = outcome.lengths[lbist:]
    assert len(set(stream)) == 2 and stream[0] != stream[-1], outcome.lengths
    assert outcome.failed and not outcome.error_code
    assert {entry.pattern for entry in outcome.log} == {lbist + 3}
    run(design, name)
