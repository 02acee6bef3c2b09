"""Test-point control: phase rule, header entries, stops, flush and reset against a reference."""

import json
import sys

import pytest

from dv import sim

ROOT = sim.ROOT
sys.path.insert(0, str(ROOT / "dv" / "unit" / "test_points"))

import tp_cases  # noqa: E402

SOURCES = [
    "rtl/lnl_pkg.sv",
    "rtl/lnl_session_if.sv",
    "rtl/lnl_tp_if.sv",
    "rtl/lnl_test_points.sv",
    "rtl/chk/lnl_test_points_chk.sv",
    "dv/unit/common/lnl_unit_clock.sv",
    "dv/unit/test_points/tb_test_points.sv",
]

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "test_points.json").read_text())
CASE_DIR = sim.BUILD_ROOT / "test_points_cases"


@pytest.fixture(scope="module")
def binary():
    return sim.build("test_points_unit", "tb_test_points", [str(ROOT / s) for s in SOURCES],
                     extra=["--timescale", "1ns/1ps"])


def build_script(case):
    script = tp_cases.Script(case["seed"])
    for spec in case.get("sessions", []):
        if spec.get("abort"):
            script.abort_idle()
        elif "reset_idle" in spec:
            script.reset_idle(spec["reset_idle"])
        elif "offsets" in spec.get("stop", {}):
            for offset in spec["stop"]["offsets"]:
                stop = {key: value for key, value in spec["stop"].items() if key != "offsets"}
                script.session({**spec, "stop": {**stop, "offset": offset}})
        else:
            script.session(spec)
    for _ in range(case.get("random_sessions", 0)):
        script.session(script.random_session())
    script.idle(8)
    return script


@pytest.mark.parametrize("name", sorted(CASES))
def test_test_points(binary, name):
    case = CASES[name]
    script = build_script(case)
    CASE_DIR.mkdir(parents=True, exist_ok=True)
    script_path = CASE_DIR / f"{name}.txt"
    log_path = CASE_DIR / f"{name}.log"
    script_path.write_text(script.text())
    sim.run(binary, [f"+script={script_path}", f"+log={log_path}"], seed=case["seed"])

    outcome = tp_cases.reference(script)
    errors = tp_cases.compare(outcome, log_path.read_text())
    assert not errors, "\n".join(errors[:20])

    # The case reaches what it is named for
    if "lbist_entries" in case:
        assert sorted(outcome.lbist_entries) == case["lbist_entries"]
    if "header_entries" in case:
        assert sorted(outcome.header_entries) == case["header_entries"]
    for kind in case.get("clears", []):
        assert outcome.clears[kind] > 0, f"no {kind} clears a vector"
    if case.get("stops") == "every":
        assert outcome.clears["stop"] > 0
    if "random_sessions" in case:
        assert sum(outcome.lbist_entries.values()) > 0
        assert sum(outcome.header_entries.values()) > 0
