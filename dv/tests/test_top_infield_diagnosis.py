"""In-field build: diagnosis unload of top-up patterns, at zero deviation against the model."""

import json
import pathlib
import sys
from types import SimpleNamespace

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield_diagnosis.json").read_text())
CASE_DIR = lnl_tb_infield_run.CASE_DIR
PASS_CHAINS = 16


def generate(name, spec):
    """Write one case; return what the tests assert on."""
    result = lnl_tb_infield_cases.write_case(spec, CASE_DIR / name)
    session = result.session
    return name, SimpleNamespace(error_code=result.error_code, passed=result.passed, failed=result.failed,
                                 cycles=result.cycles, status=result.status, registers=result.registers,
                                 log=lnl_tb_infield_cases.fail_log_entries(session),
                                 lengths=[pattern.length for pattern in session.patterns],
                                 diagnosis=lnl_tb_infield_cases.diagnosis_counts(session),
                                 unloads=[(pulse, *unload) for pulse, _, unload in result.timing.shifts
                                          if unload is not None],
                                 error_cycle=result.timing.error_cycle)


cases, design = lnl_tb_infield_run.module_fixtures("top_infield_diagnosis_cases", CASES, generate)


def run(design, name, **options):
    return lnl_tb_infield_run.run_case(design, CASE_DIR / name, **options)


def event_lines(name, kind):
    lines = (CASE_DIR / name / "events.txt").read_text().splitlines()
    return [[int(field) for field in line.split()[1:]] for line in lines if line.startswith(kind + " ")]


def passes(spec):
    return -(-spec["chains"] // PASS_CHAINS)


def planted_defect(spec):
    pattern, chain, cell = (int(field) for field in spec["defect"].split(":"))
    return pattern, chain, cell


def located(entry, length):
    """Chain and cell that a diagnosis entry names, one per set mismatch bit."""
    return [(PASS_CHAINS * entry.pass_number + output, length - 1 - entry.shift)
            for output in range(PASS_CHAINS) if entry.mismatch >> output & 1]


def odd_inversions(spec):
    counts = {}
    for pair in filter(None, spec.get("invert", "").split(",")):
        chain = int(pair.split(":")[0])
        counts[chain] = counts.get(chain, 0) + 1
    return {chain for chain, count in counts.items() if count % 2}


# Clean sessions: a top-up diagnosis pattern with compare after LBIST
# patterns, inverting chains with CHAIN_POLARITY written to match, every
# stream pattern diagnosed into the MISR alone, and one pass at 9 chains
@pytest.mark.parametrize("name", ["infield_c200_l24_lbist_topup_diagnose",
                                  "infield_c193_l20_diagnose_inverted",
                                  "infield_c256_l16_lbist_topup_diagnose_misr_only",
                                  "infield_c9_l12_diagnose_one_pass"])
def test_infield_diagnosis_session(design, cases, name):
    spec = CASES[name]
    outcome = cases[name]
    assert outcome.passed and not outcome.error_code and not outcome.log
    assert outcome.diagnosis.passes == outcome.diagnosis.patterns * passes(spec)
    rotations = event_lines(name, "rotate")
    assert len(rotations) == outcome.diagnosis.patterns * (passes(spec) - 1)
    run(design, name)


# Planted expect mismatches in passes 0, 1, 3, 8 and 12 of a diagnosis pattern
# after three LBIST patterns, popped one by one over APB with their pass and
# diagnose fields
def test_infield_diagnosis_failure_log_read_and_popped(design, cases):
    name = "infield_c200_l24_lbist_topup_diagnose_log"
    spec = CASES[name]
    outcome = cases[name]
    length = spec["length"]
    flipped = [int(pick.split(":")[1]) for pick in spec["flip_words"].split(",")]
    assert outcome.failed and not outcome.error_code
    assert [(entry.pass_number, entry.shift) for entry in outcome.log] == \
        [(shift // length, shift % length) for shift in flipped]
    assert all(entry.diagnose and entry.pattern == spec["lbist"] + 1 for entry in outcome.log)
    run(design, name)


# A captured bit flipped in the partition comes back as its chain and cell,
# also in an odd pass of a chain with three inverting links
@pytest.mark.parametrize("name", ["infield_c130_l24_diagnose_defect",
                                  "infield_c193_l20_diagnose_inverted_defect"])
def test_infield_diagnosis_defect_names_chain_and_cell(design, cases, name):
    spec = CASES[name]
    outcome = cases[name]
    pattern, chain, cell = planted_defect(spec)
    assert outcome.failed and not outcome.error_code
    assert len(outcome.log) == 1, outcome.log
    entry = outcome.log[0]
    assert entry.diagnose and entry.pattern == pattern
    assert located(entry, outcome.lengths[pattern]) == [(chain, cell)]
    run(design, name)


# CHAIN_POLARITY left at zero: chains with odd inversions read complemented
# in odd passes, the log fills and drops the rest
def test_infield_diagnosis_wrong_polarity_fills_the_log(design, cases):
    name = "infield_c193_l20_diagnose_inverted_polarity_zero"
    spec = CASES[name]
    outcome = cases[name]
    assert outcome.failed and not outcome.error_code
    assert len(outcome.log) > lnl_tb_infield_cases.FAIL_LOG_ENTRIES
    odd_in_odd_pass = {chain for chain in odd_inversions(spec) if chain // PASS_CHAINS % 2}
    seen = {chain for entry in outcome.log for chain, _ in located(entry, spec["length"])}
    assert seen == odd_in_odd_pass, (seen, odd_in_odd_pass)
    run(design, name)


# Without compare the defect shows only in the final signature
def test_infield_diagnosis_defect_in_misr_only(design, cases):
    name = "infield_c256_l16_lbist_topup_diagnose_misr_only_defect"
    outcome = cases[name]
    clean = cases["infield_c256_l16_lbist_topup_diagnose_misr_only"]
    assert outcome.failed and not outcome.error_code and not outcome.log
    assert outcome.cycles == clean.cycles
    run(design, name)


def derived_case(label, spec):
    """Write a case placed from another case's events, once for every worker."""
    return sim.shared(f"top_infield_diagnosis_{label}", lambda: generate(label, spec)[1])


def mid_pass_cycle(name, pass_number):
    """A cycle halfway through pass 1 or later of the first diagnosis pattern."""
    spec = CASES[name]
    rotations = [cycle for cycle, _, number in event_lines(name, "rotate")]
    shifts = [cycle for cycle, in event_lines(name, "shift")]
    inside = [cycle for cycle in shifts if cycle > rotations[pass_number - 1]][:spec["length"]]
    return inside[len(inside) // 2] + 1


# An abort and a watchdog timeout in mid-pass follow the ordinary stop rules,
# with the MISR, counters and failure log of the shifts that still pulse. The
# chains are left part-way through a rotation, and the same case run again
# unloads from pass 0. Pass 12 is the last of 193 chains and shifts zeros in.
MID_PASS_BASE = "infield_c193_l20_diagnose_inverted_defect"
MID_PASS_KINDS = ["abort", "watchdog"]
MID_PASS_NUMBERS = [2, 12]


def mid_pass_stops():
    """The stopped cases and the second sessions after them, written together
    so that the model runs of their shared session are made once."""
    outcomes = {}
    for kind in MID_PASS_KINDS:
        for pass_number in MID_PASS_NUMBERS:
            label = f"{MID_PASS_BASE}_{kind}_mid_pass_{pass_number}"
            spec = {**CASES[MID_PASS_BASE], kind: mid_pass_cycle(MID_PASS_BASE, pass_number)}
            outcomes[label] = generate(label, spec)[1]
        # the second session writes WATCHDOG back to zero
        again = f"{MID_PASS_BASE}_after_{kind}"
        outcomes[again] = generate(again, {**CASES[MID_PASS_BASE], "watchdog": 0})[1]
    return outcomes


@pytest.mark.parametrize("pass_number", MID_PASS_NUMBERS)
@pytest.mark.parametrize("kind", MID_PASS_KINDS)
def test_infield_diagnosis_stop_in_mid_pass(design, cases, kind, pass_number):
    assert pass_number < passes(CASES[MID_PASS_BASE])
    error = mid_pass_cycle(MID_PASS_BASE, pass_number)
    label = f"{MID_PASS_BASE}_{kind}_mid_pass_{pass_number}"
    outcome = sim.shared("top_infield_diagnosis_mid_pass_stops", mid_pass_stops)[label]
    assert outcome.error_code == (6 if kind == "abort" else 5) and outcome.error_cycle == error
    run(design, label, scenario="two_sessions", second=CASE_DIR / f"{MID_PASS_BASE}_after_{kind}")


# A core reset in mid-pass leaves the chains part-way through a rotation. An
# APB read and a refused sm_start follow in the first cycle out of reset, and
# the case then runs again at zero deviation.
def test_infield_diagnosis_reset_in_mid_pass(design, cases):
    name = "infield_c193_l20_diagnose_inverted"
    run(design, name, scenario="reset_capture", event_offset=mid_pass_cycle(name, 1))


# A scan-enable pipeline of four stages changes nothing in the passes
def test_infield_diagnosis_pipelined_scan_enable(design, cases):
    base = "infield_c193_l20_diagnose_inverted_defect"
    label = f"{base}_q4"
    outcome = derived_case(label, {**CASES[base], "pipe": 4})
    assert outcome.failed and len(outcome.log) == 1
    se = [cycle for cycle, _ in event_lines(label, "se")]
    rotations = event_lines(label, "rotate")
    for pattern in {pattern for _, pattern, _ in rotations}:
        cycles = [cycle for cycle, number, _ in rotations if number == pattern]
        assert not [cycle for cycle in se if cycles[0] <= cycle <= cycles[-1]], pattern
    run(design, label)


# Full size: 16 passes of 1,024 shifts and 16,384 expect words from memory.
# The defect in chain 241 (three inverting links, read in pass 15) and the
# flipped last expect word must come back as the last two entries' fields,
# so every word arrived and was taken in order.
def test_infield_diagnosis_full_size(design, cases):
    name = "infield_c256_l1024_lbist_topup_diagnose_full"
    spec = CASES[name]
    outcome = cases[name]
    pattern, chain, cell = planted_defect(spec)
    length = spec["length"]
    assert outcome.failed and not outcome.error_code
    assert [(entry.pattern, entry.pass_number, entry.shift, entry.diagnose) for entry in outcome.log] == \
        [(pattern, chain // PASS_CHAINS, length - 1 - cell, 1), (pattern, passes(spec) - 1, length - 1, 1)]
    assert located(outcome.log[0], length) == [(chain, cell)]
    run(design, name)


# At the default period of 16 the stream brings 4 bits a cycle, and a
# diagnosis shift with compare needs a 32-bit expect word every tick, so the
# passes stall for their expect words. The defect in chain 129, in the short
# last pass of 130 chains, must still come back as its chain and cell.
def test_infield_diagnosis_expect_stalls(design, cases):
    name = "infield_c130_l24_diagnose_expect_stalls"
    spec = CASES[name]
    outcome = cases[name]
    pattern, chain, cell = planted_defect(spec)
    diagnosed = {pattern for _, pattern, shift in outcome.unloads if shift >= spec["length"]}
    stalled = [(pattern, shift) for (first, pattern, shift), (second, same, _) in zip(outcome.unloads, outcome.unloads[1:])
               if pattern in diagnosed and same == pattern and second - first > 4]
    assert outcome.registers["STALLS"] > 0 and stalled, outcome.registers
    assert [located(entry, spec["length"]) for entry in outcome.log] == [[(chain, cell)]], outcome.log
    run(design, name)
