"""Stops around a first load decision with test points on, and inverting links across a chain-length change."""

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
from lnl_model.cases import EARLIEST_TIMED_ACCESS  # noqa: E402

STOPS = json.loads((ROOT / "dv" / "tests" / "cases" / "top_tp_stops.json").read_text())
TESTER_DIR = sim.BUILD_ROOT / "top" / "tp_stop_cases"
INFIELD_DIR = sim.BUILD_ROOT / "top_infield" / "tp_stop_cases"
VALUE_FLAGS = ("lbist", "setup", "hold", "watchdog", "abort_cycle", "error", "error_pattern", "tp_table", "tp_phases",
               "tp_entries", "invert", "polarity", "diagnose", "swap_geometry")
SWITCHES = ("swap", "compare")
CODES = {"timeout": 5, "abort": 6, "error": 1}
OFFSETS = (-1, 0, 1)

# Cases that fail against the present RTL, each with the failure it shows
KNOWN_FAILURES = {}


def label(offset):
    return {-1: "n_minus_1", 0: "n", 1: "n_plus_1"}[offset]


def stopped_tp(clean, error):
    """tp_enable edges after a stop in cycle error, by the rule of the
    specification: the clean session's edges up to error, then 0 from
    error + 1. An edge in error + 1 comes from a first load decided in the
    error cycle, which is ignored."""
    edges = [(cycle, value) for cycle, value in clean if cycle <= error]
    if edges and edges[-1][1]:
        edges.append((error + 1, 0))
    return edges


# Tester build: cases written by the model's case tool

def write_tester_case(name, spec):
    return sim.shared(f"top_tp_stop_{name}",
                      lambda: lnl_tb_cases.write_model_case(spec, TESTER_DIR / name, VALUE_FLAGS, SWITCHES))


def status_of(case_dir):
    return json.loads((case_dir / "status.json").read_text())


@pytest.fixture(scope="module")
def tester_design():
    return lnl_tb_run.build_design()


# In-field build: cases written by the in-field case writer

def infield_case(name, spec):
    def write():
        result = lnl_tb_infield_cases.write_case(spec, INFIELD_DIR / name)
        return dict(error_code=result.error_code, error_cycle=result.timing.error_cycle,
                    tp_changes=[list(change) for change in result.session.tp_changes])
    lnl_tb_infield_run.cloud_table()
    return INFIELD_DIR / name, sim.shared(f"top_infield_tp_stop_{name}", write)


@pytest.fixture(scope="module")
def infield_design():
    return lnl_tb_infield_run.build_design()


def first_load(changes, pattern):
    """Decision cycle n of a pattern's first load shift, from the cycle its vector shows."""
    return changes[pattern][0] - 1


def stop_spec(build, phase, kind, offset):
    """Spec of one stop, its target pattern and the case that gives n."""
    stops = STOPS[build]
    if kind == "error":
        plant = stops["decode"][phase][str(offset)]
        spec = {k: v for k, v in plant.items() if k not in ("pattern", "delay_from_n")}
        clean = {k: v for k, v in spec.items() if k not in ("error", "error_pattern")}
        return spec, clean, plant["pattern"], plant
    return dict(stops["base"]), dict(stops["base"]), stops["targets"][phase], None


STOP_IDS = [(phase, kind, offset) for phase in ("lbist", "stream") for kind in CODES for offset in OFFSETS]


def known(build, phase, kind, offset):
    reason = KNOWN_FAILURES.get(f"{build}_{phase}_{kind}_{label(offset)}")
    return [pytest.mark.xfail(reason=reason, strict=False)] if reason else []


def stop_params(build):
    return [pytest.param(phase, kind, offset, marks=known(build, phase, kind, offset),
                         id=f"{phase}_{kind}_{label(offset)}") for phase, kind, offset in STOP_IDS]


def check_stop(name, clean_tp, case_tp, error, pattern, changes, lbist):
    """The stop lands where the case is named, and tp_enable follows the rule."""
    assert (pattern < lbist) == ("lbist" in name), (name, pattern, lbist)
    vectors = [value for _, value, _ in changes]
    # the vector of the target pattern differs from the one before, so an
    # ignored first load shows
    assert vectors[pattern] != (vectors[pattern - 1] if pattern else 0), name
    assert case_tp == stopped_tp(clean_tp, error), (name, case_tp[-3:], error)


# Timeouts, aborts and decode errors in e = n - 1, n and n + 1 around the
# first load decision n of an LBIST pattern and of a stream pattern. tp_enable
# is compared in every cycle, so it must read 0 from e + 1, and the vector of
# the pattern whose first load is decided in e never shows.
@pytest.mark.parametrize("phase,kind,offset", stop_params("tester"))
def test_tester_tp_stop(tester_design, phase, kind, offset):
    spec, clean_spec, pattern, plant = stop_spec("tester", phase, kind, offset)
    name = f"tp_stop_{phase}_{kind}_{label(offset)}"
    clean_dir = write_tester_case(f"{name}_clean", clean_spec)
    clean = status_of(clean_dir)
    n = first_load(clean["tp_changes"], pattern)
    error = n + offset
    if kind == "timeout":
        spec["watchdog"] = error
    elif kind == "abort":
        assert error >= EARLIEST_TIMED_ACCESS, "the TAP needs longer to shift in the abort"
        spec["abort_cycle"] = error
    case_dir = write_tester_case(name, spec)
    status = status_of(case_dir)
    assert status["error_code"] == CODES[kind] and status["error_cycle"] == error, (status["error_code"],
                                                                                   status["error_cycle"], error)
    check_stop(name, lnl_tb_cases.tp_lines(clean_dir), lnl_tb_cases.tp_lines(case_dir), error, pattern,
               clean["tp_changes"], spec["lbist"])
    lnl_tb_run.run_case(tester_design, case_dir)


@pytest.mark.parametrize("phase,kind,offset", stop_params("infield"))
def test_infield_tp_stop(infield_design, phase, kind, offset):
    spec, clean_spec, pattern, plant = stop_spec("infield", phase, kind, offset)
    name = f"infield_tp_stop_{phase}_{kind}_{label(offset)}"
    if plant and "delay_from_n" in plant:
        # a bad first header read in the LBIST phase: its error cycle follows the stream's start delay
        _, base = infield_case(f"{name}_base", clean_spec)
        n = first_load(base["tp_changes"], pattern)
        stream = {**spec.get("stream", {}), "delay": n + offset + plant["delay_from_n"]}
        spec["stream"] = stream
        clean_spec = {**clean_spec, "stream": stream}
    clean_dir, clean = infield_case(f"{name}_clean", clean_spec)
    n = first_load(clean["tp_changes"], pattern)
    error = n + offset
    if kind == "timeout":
        spec["watchdog"] = error
    elif kind == "abort":
        spec["abort"] = error
    case_dir, outcome = infield_case(name, spec)
    assert outcome["error_code"] == CODES[kind] and outcome["error_cycle"] == error, (outcome, error)
    check_stop(name, lnl_tb_cases.tp_lines(clean_dir), lnl_tb_cases.tp_lines(case_dir), error, pattern,
               clean["tp_changes"], spec["lbist"])
    lnl_tb_infield_run.run_case(infield_design, case_dir)


# Inverting links in a session whose stream patterns change chain length at
# the swap, with test points on and a diagnosis pattern on each side of it.
# A link above the shorter length is off the path after the swap, so some
# chains change their parity there while CHAIN_POLARITY keeps the parity of
# the first length. Those chains come back complemented from every pass of
# the short diagnosis pattern, which fails it and it alone.
def test_tester_links_across_chain_length_change(tester_design):
    spec = STOPS["links"]
    case_dir = write_tester_case("tp_links_length_change", spec)
    status = status_of(case_dir)
    lengths = [int(line.split()[4]) for line in (case_dir / "events.txt").read_text().splitlines()
               if line.startswith("load ")]
    stream = lengths[spec["lbist"]:]
    assert len(set(stream)) == 2 and stream[0] != stream[-1], lengths
    assert status["diagnose_patterns"] == len(spec["diagnose"].split(","))
    short_diagnosis = spec["lbist"] + max(int(p) for p in spec["diagnose"].split(","))
    assert lengths[short_diagnosis] == min(stream)
    assert not status["error_code"] and status["fail"], status
    assert {entry[0] for entry in status["fail_log"]} == {short_diagnosis}, status["fail_log"]
    assert status["rotations"], "no recirculating pass checked"
    assert len({value for _, value, _ in status["tp_changes"]}) >= 3
    short = min(stream)
    links = [tuple(int(v) for v in pair.split(":")) for pair in spec["invert"].split(",")]
    assert any(link > short for _, link in links), "no link drops off the path after the swap"
    lnl_tb_run.run_case(tester_design, case_dir)
