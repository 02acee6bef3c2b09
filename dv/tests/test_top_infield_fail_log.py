"""In-field build: FAIL_LOG0 and FAIL_LOG1 while the failure log holds no entry."""

import json
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402
from lnl_model import infield  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield_fail_log.json").read_text())
CASE_DIR = lnl_tb_infield_run.CASE_DIR
ENTRIES_CASE = "infield_c65_l8_fail_log_entries"
POPPED = ENTRIES_CASE + "_popped"


def write_popped(spec, directory):
    """The case with final checks that pop every entry, then read both entry
    words of the empty log, which must be zero."""
    config, _, _, _, _, result, _ = lnl_tb_infield_cases.predict_case(spec)
    lnl_tb_infield_cases.write_case(spec, directory)
    out = pathlib.Path(directory)
    final = lnl_tb_infield_cases.final_operations(result, config, pops=True)
    final += [f"read {address:03x} 00000000 ffffffff" for address in (infield.REG_FAIL_LOG0, infield.REG_FAIL_LOG1)]
    lnl_tb_infield_cases.write_lines(out / "final.txt", final)
    # with the log popped, IRQ_STATUS clears whole unless the overflow flag stays
    overflow = len(result.session.expect_mismatches) > infield.FAIL_LOG_ENTRIES
    with open(out / "infield.txt", "a") as settings:
        settings.write(f"irq_after_clear 0 {0xF if overflow else 0x1F:x}\n")
    return result


def generate(name, spec):
    kept = lnl_tb_infield_cases.write_case(spec, CASE_DIR / name)
    write_popped(spec, CASE_DIR / (name + "_popped"))
    return name, (kept.error_code, kept.failed, len(kept.session.expect_mismatches))


cases, design = lnl_tb_infield_run.module_fixtures("top_infield_fail_log_cases", CASES, generate)


# FAIL_LOG_STATUS, FAIL_LOG0 and FAIL_LOG1 read zero after the power-up reset
# from random initial state, a session then logs entries and its final checks
# pop them all and read both words as zero, and a second session leaves its
# entries in the log for a core reset, after which all three read zero
@pytest.mark.parametrize("seed", [1, 2])
def test_infield_empty_fail_log_reads_zero(design, cases, seed):
    error, failed, entries = cases[ENTRIES_CASE]
    assert not error and failed and 1 < entries <= infield.FAIL_LOG_ENTRIES
    output = lnl_tb_infield_run.run_case(design, CASE_DIR / POPPED, scenario="fail_log_empty", seed=seed,
                                         second=CASE_DIR / ENTRIES_CASE)
    assert "session 2 done" in output
