"""Test-point control of the tester build against reference-model cases."""

import concurrent.futures
import json
import pathlib
import shutil
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases, lnl_tb_run  # noqa: E402
from lnl_model.test_points import lbist_entry, parse_table, tp_phases  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_test_points.json").read_text())
CASE_DIR = sim.BUILD_ROOT / "top" / "test_point_cases"
VALUE_FLAGS = ("lbist", "setup", "hold", "pipe", "capture_codes", "diagnose", "tp_table", "tp_phases",
               "tp_entries", "tp_status_reads")
SWITCHES = ("compare",)
TP_OFF = ("tp_table", "tp_phases", "tp_entries", "tp_status_reads")

# Cases that fail against the present RTL, each with the failure it shows
KNOWN_FAILURES = {}

# TP_CTRL writes with bits above 3:0 set, and the P that they leave. Bits that
# no field holds ignore writes, so only bits 3:0 are clamped.
TP_CTRL_WRITES = [(0x13, 3), (0x10, 1), (0x19, 8), (0x107, 7), (0xFFFFFFF5, 5)]


def write_case(spec, out):
    return lnl_tb_cases.write_model_case(spec, out, VALUE_FLAGS, SWITCHES)


def generate(name):
    return write_case(CASES[name], CASE_DIR / name)


def generate_all():
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        return dict(zip(CASES, pool.map(generate, CASES)))


@pytest.fixture(scope="module")
def cases():
    return sim.shared("top_test_point_cases", generate_all)


@pytest.fixture(scope="module")
def design():
    return lnl_tb_run.build_design()


def status_of(case_dir):
    return json.loads((case_dir / "status.json").read_text())


def events(case_dir, kind):
    lines = (case_dir / "events.txt").read_text().splitlines()
    return [line.split()[1:] for line in lines if line.startswith(kind + " ")]


def known(name):
    reason = KNOWN_FAILURES.get(name)
    return [pytest.mark.xfail(reason=reason, strict=False)] if reason else []


# What each case is named after must hold in the model before the RTL runs it

def test_cases_reach_their_corners(cases):
    eight = status_of(cases["tp_lbist_all_eight_entries"])
    assert eight["tp_entries"][:12] == [0, 1, 2, 3, 4, 5, 6, 6, 7, 7, 7, 7]

    unordered = status_of(cases["tp_lbist_unordered_starts"])
    assert 1 not in unordered["tp_entries"] and {0, 2, 3} <= set(unordered["tp_entries"])

    past = status_of(cases["tp_lbist_start_past_n"])
    assert past["tp_entries"][:8] == [0] * 4 + [1] * 4

    topup = status_of(cases["tp_topup_own_entries"])
    assert topup["tp_entries"] == [0, 0, 1, 1, 3, 5, 7, 1]
    assert topup["tp_stream"] == [False] * 4 + [True] * 4

    los = status_of(cases["tp_los_length_one_entry_changes"])
    assert los["tp_vectors"] == [0x000F, 0x00F0, 0x000F, 0x0F00, 0, 0xF000, 0xFFFF, 0xF000]
    tp_cycles = [int(cycle) for cycle, _ in events(cases["tp_los_length_one_entry_changes"], "tp")]
    assert len(tp_cycles) == 9
    # back to back: each vector shows from the cycle after the first load decision of its pattern
    shifts = [int(cycle) for cycle, in events(cases["tp_los_length_one_entry_changes"], "shift")]
    assert all(cycle + 1 in shifts for cycle in tp_cycles[:-1])

    lbist_los = status_of(cases["tp_lbist_los_length_one_phase_changes"])
    assert lbist_los["tp_vectors"][:10] == [1 << n for n in range(8)] + [0x80, 0x80]
    assert (cases["tp_lbist_los_length_one_phase_changes"] / "config.txt").read_text().count("write 008 01")

    diagnosis = status_of(cases["tp_diagnosis_with_entry"])
    assert diagnosis["diagnose_patterns"] == 1 and diagnosis["tp_vectors"] == [0x000C, 0x00C0, 0x0C00]

    for name in CASES:
        assert status_of(cases[name])["pass"], name


def test_phase_rule_of_the_cases_matches_the_table(cases):
    for name, spec in CASES.items():
        table = parse_table(spec.get("tp_table", ""))
        phases = tp_phases(spec.get("tp_phases", 1))
        expected = [lbist_entry(table, phases, n) for n in range(spec.get("lbist", 0))]
        assert status_of(cases[name])["tp_entries"][:len(expected)] == expected, name


@pytest.mark.parametrize("name", [pytest.param(name, marks=known(name)) for name in CASES])
def test_top_test_points(design, cases, name):
    lnl_tb_run.run_case(design, cases[name], timeout=3600)


# TP_TABLE and TP_CTRL writes in mid-session are refused, and tp_enable keeps
# the case's schedule through them
@pytest.mark.parametrize("name", [pytest.param("tp_table_write_refused_in_session",
                                               marks=known("table_write_refused_scenario"))])
def test_top_table_write_refused_in_session(design, cases, name):
    first_shift = int(events(cases[name], "shift")[0][0])
    end = int(events(cases[name], "done")[0][0])
    assert end - first_shift > 12_000, "the session must outlast the register accesses"
    lnl_tb_run.run_case(design, cases[name], scenario="access_in_session", event_offset=first_shift)


def stream_unloads(case_dir):
    """chan_out value and enables of every stream pattern's unload shift, in order."""
    status = status_of(case_dir)
    outs = events(case_dir, "out")
    return [tuple(out[2:]) for (_, pattern, _), out in zip(status["unloads"], outs)
            if pattern >= status["lbist_patterns"]]


# A case with a table, and the same case without test points
TABLE_CASE = "tp_release_1_2_topup_after_lbist"


def plain_case():
    return sim.shared("top_test_point_plain", lambda: write_case(
        {k: v for k, v in CASES[TABLE_CASE].items() if k not in TP_OFF}, CASE_DIR / f"{TABLE_CASE}_plain"))


def test_release_1_2_stream_after_lbist_phase_with_groups_on(cases):
    """The stream of a case with a table and zero header entries is the
    release 1.2 stream, and its responses and golden are those of the same
    case without the table."""
    name = TABLE_CASE
    plain = plain_case()
    with_table = cases[name]
    assert (plain / "stream.txt").read_text() == (with_table / "stream.txt").read_text()
    assert stream_unloads(plain) == stream_unloads(with_table)
    status = status_of(with_table)
    assert status["tp_vectors"][:6] == [0x00FF] * 3 + [0xFF00] * 3
    assert status["tp_vectors"][6:] == [0] * 4 and status["tp_stream"][6:] == [True] * 4
    assert status["pass"] and status_of(plain)["pass"]


# Each case writes the whole table, so the second and third sessions take
# their own vectors, and tp_enable is 0 between sessions
def test_top_three_sessions_with_their_own_tables(design, cases):
    lnl_tb_run.run_case(design, cases["tp_lbist_start_past_n"], scenario="three_sessions",
                        next_case=cases["tp_topup_own_entries"], third_case=cases["tp_lbist_all_eight_entries"])


# The case without test points writes no test-point register itself. Run
# right after the table case in one simulation, it must still see the reset
# table and P = 1, so its LBIST responses, golden and tp_enable are the model's.
def test_top_zero_table_case_after_table_case(design, cases):
    plain = plain_case()
    config = (plain / "config.txt").read_text()
    assert "write 068" not in config and "write 070" not in config
    status = status_of(plain)
    assert status["lbist_patterns"] > 0 and not any(status["tp_vectors"])
    assert any(status_of(cases[TABLE_CASE])["tp_vectors"][:status["lbist_patterns"]])
    lnl_tb_run.run_case(design, cases[TABLE_CASE], scenario="two_sessions", next_case=plain)


# The next session starts in the hold of the first, whose tp_enable is
# checked by its own events up to the new start
def test_top_restart_in_scan_enable_hold_with_groups_on(design, cases):
    lnl_tb_run.run_case(design, cases["tp_lbist_start_past_n"], scenario="restart_after_done")


# A core reset in mid-burst while groups are on: tp_enable is 0 from the first
# edge in reset, and the test-point registers read their reset values after it
def test_top_core_reset_with_groups_on(design, cases):
    case = cases["tp_lbist_all_eight_entries"]
    on = [int(cycle) for cycle, value in events(case, "tp") if int(value, 16)]
    captures = [int(cycle) for cycle, _ in events(case, "capture")]
    burst = next(cycle for cycle in captures if cycle > on[4])
    lnl_tb_run.run_case(design, case, scenario="core_reset", event_offset=burst)


@pytest.mark.parametrize("name", [pytest.param("tp_ctrl_bits_above_the_field",
                                               marks=known("tp_ctrl_bits_above_the_field"))])
def test_top_tp_ctrl_bits_above_the_field(design, cases, name):
    source = cases["tp_lbist_start_past_n"]
    target = CASE_DIR / name
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(source, target)
    checks = "".join(f"write 070 {written:08x}\nread 070 {used:08x} ffffffff\n" for written, used in TP_CTRL_WRITES)
    config = (target / "config.txt").read_text()
    assert config.count("write 070 0000000c\n") == 1
    # The case's own P is written again after the checks, so its session is unchanged
    restore = "write 070 0000000c\n"
    (target / "config.txt").write_text(config.replace(restore, restore + checks + restore))
    lnl_tb_run.run_case(design, target)
