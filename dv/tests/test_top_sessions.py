"""Top-level sessions of the tester build against reference-model cases.

The full-size case runs only with LNL_TOP_FULL=1 in the environment.
"""

import concurrent.futures
import json
import os
import pathlib
import subprocess
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.top import lnl_tb_run  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_sessions.json").read_text())
CASE_DIR = ROOT / "build" / "top" / "cases"
FULL = os.environ.get("LNL_TOP_FULL") == "1"
DESCRIPTORS = [0x001C801E, 0x001C801F, 0x0043622A, 0x001C9C37]


def x_chains(chain_count):
    sys.path.insert(0, str(ROOT / "dv" / "cloud"))
    import lnl_cloud
    chains = set()
    for word in DESCRIPTORS:
        chains |= set(lnl_cloud.x_chains_after(lnl_cloud.capture_steps(word), chain_count))
    return sorted(chains)


def generate(name):
    """Write one case with the reference model's case tool; return its directory."""
    spec = CASES[name]
    out = CASE_DIR / name
    args = [sys.executable, "-m", "lnl_model.cases", "top", "--seed", str(spec["seed"]),
            "--chains", str(spec["chains"]), "--length", str(spec["length"]),
            "--patterns", str(spec["patterns"]), "--capture", "cloud", "--out", str(out)]
    for flag in ("lbist", "setup", "hold"):
        if flag in spec:
            args += [f"--{flag}", str(spec[flag])]
    for flag in ("swap", "compare", "fail_last"):
        if spec.get(flag):
            args.append("--" + flag.replace("_", "-"))
    if spec.get("x_chains") == "auto":
        chains = x_chains(spec["chains"])
        if chains:
            args += ["--x-chains", ",".join(map(str, chains))]
    res = subprocess.run(args, cwd=ROOT / "dv" / "model", capture_output=True, text=True)
    assert res.returncode == 0, res.stdout + res.stderr
    return out


def selected():
    return [name for name, spec in CASES.items() if FULL or not spec.get("full")]


@pytest.fixture(scope="module")
def cases():
    with concurrent.futures.ThreadPoolExecutor(max_workers=4) as pool:
        dirs = dict(zip(selected(), pool.map(generate, selected())))
    return dirs


@pytest.fixture(scope="module")
def design():
    return lnl_tb_run.build_design()


def event_cycles(case_dir, kind):
    lines = (case_dir / "events.txt").read_text().splitlines()
    return [int(line.split()[1]) for line in lines if line.startswith(kind + " ")]


@pytest.mark.parametrize("name", [
    pytest.param(name, marks=pytest.mark.skipif(spec.get("full") and not FULL,
                                                reason="full size needs LNL_TOP_FULL=1"))
    for name, spec in CASES.items()
])
def test_top_session(design, cases, name):
    lnl_tb_run.run_case(design, cases[name], timeout=3600)


# Resets in mid-traffic on the compare and LBIST case
RESET_CASE = "top_c193_l24_compare_lbist"


def test_top_core_reset_during_capture(design, cases):
    captures = event_cycles(cases[RESET_CASE], "capture")
    burst = captures[len(captures) // 2]
    lnl_tb_run.run_case(design, cases[RESET_CASE], scenario="core_reset", event_offset=burst)


def test_top_core_reset_during_shift(design, cases):
    shifts = event_cycles(cases[RESET_CASE], "shift")
    lnl_tb_run.run_case(design, cases[RESET_CASE], scenario="core_reset",
                        event_offset=shifts[len(shifts) // 3] - 1)


def test_top_tap_reset_by_trst(design, cases):
    shifts = event_cycles(cases[RESET_CASE], "shift")
    lnl_tb_run.run_case(design, cases[RESET_CASE], scenario="tap_reset_trst",
                        event_offset=shifts[len(shifts) // 4])


def test_top_tap_reset_by_tms(design, cases):
    captures = event_cycles(cases[RESET_CASE], "capture")
    lnl_tb_run.run_case(design, cases[RESET_CASE], scenario="tap_reset_tms",
                        event_offset=captures[0] - 2)


def test_top_access_after_core_reset(design, cases):
    lnl_tb_run.run_case(design, cases["top_c64_l16_capture_modes"], scenario="reset_access")


@pytest.mark.parametrize("seed", [1, 2])
def test_top_session_from_random_initial_state(design, cases, seed):
    lnl_tb_run.run_case(design, cases["top_c64_l16_capture_modes"], seed=seed)


# Stream patterns 1 and 3 of the compare case carry expect sections, pattern 2 does not.
# Shift -1 plants a fault at every unload shift and overflows the failure log.
@pytest.mark.parametrize("pattern,chain,shift,logged", [
    (3, 5, 7, 1),
    (3, 192, 0, 1),
    (4, 77, 23, 0),
    (5, 130, -1, 1),
])
def test_top_planted_response_fault(design, cases, pattern, chain, shift, logged):
    lnl_tb_run.run_case(design, cases[RESET_CASE], plusargs=[
        f"+fault_pattern={pattern}", f"+fault_chain={chain}", f"+fault_shift={shift}",
        f"+fault_logged={logged}"])


def test_top_register_rules_during_session(design, cases):
    shifts = event_cycles(cases[RESET_CASE], "shift")
    lnl_tb_run.run_case(design, cases[RESET_CASE], scenario="access_in_session",
                        event_offset=shifts[0])


def test_top_tap_reset_while_request_in_flight(design, cases):
    shifts = event_cycles(cases[RESET_CASE], "shift")
    lnl_tb_run.run_case(design, cases[RESET_CASE], scenario="tap_reset_in_request",
                        event_offset=shifts[2])


@pytest.mark.parametrize("which", [0, 1])
def test_top_watchdog_stop(design, cases, tmp_path, which):
    from dv.top import lnl_tb_cases
    source = cases["top_c200_l40_profile_swap"]
    shifts = event_cycles(source, "shift")
    runs = [s for s, t in zip(shifts, shifts[1:]) if t == s + 4]
    limit = runs[len(runs) // 3] + 1 if which == 0 else runs[2 * len(runs) // 3] + 1
    case = lnl_tb_cases.watchdog_case(source, tmp_path / "watchdog", limit)
    lnl_tb_run.run_case(design, case)


def test_top_core_reset_while_request_in_flight(design, cases):
    lnl_tb_run.run_case(design, cases["top_c64_l16_capture_modes"],
                        scenario="core_reset_in_request")


def test_top_abort_then_clean_session(design, cases):
    shifts = event_cycles(cases[RESET_CASE], "shift")
    lnl_tb_run.run_case(design, cases[RESET_CASE], scenario="abort_and_restart",
                        event_offset=shifts[len(shifts) // 2])


# X chains hidden only by the compare enables must never reach the MISR, whatever
# values the planted X sources take
@pytest.mark.parametrize("seed", [4, 5, 6])
def test_top_hidden_x_keeps_signature(design, cases, seed):
    lnl_tb_run.run_case(design, cases["top_c255_l48_mixed"], seed=seed)
