"""Responses of a session that an error stops, against its clean run.

Only unload shifts that pulse by cycle e + 1 reach chan_out, the MISR and the
failure log. The expected values are taken from the clean session's chan_out
and from the expect words that each case flips, not from the model's compare.
"""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cubes, prpg  # noqa: E402
from lnl_model.cases import flip_expect_words, plant_error  # noqa: E402
from lnl_model.infield import FAIL_LOG_ENTRIES, IRQ_OVERFLOW, StreamSetup, run_infield  # noqa: E402
from lnl_model.session import SessionConfig, build_stream, run_session  # noqa: E402

STREAM_SEED, LBIST_SEED = cubes.seeds()
CHAINS, LENGTH = 64, 24
# stream patterns 1 and 3 carry expect sections
COMPARE = 1
LATER_COMPARE = 3


def encoded(flips=(), lbist=0, error_pattern=None):
    patterns = cubes.uniform_cubes(4, CHAINS, LENGTH, seed=3)
    for index, cube in enumerate(patterns):
        cube.compare = index in (COMPARE, LATER_COMPARE)
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=lbist,
                           setup=5, hold=6)
    encoding = build_stream(patterns, config)
    flips = list(flips)
    flipped = {}
    for index, shift in flips:
        word = encoding.expect[index][shift]
        flipped[(lbist + index, shift)] = next(1 << o for o in range(16) if word >> (16 + o) & 1)
    flip_expect_words(encoding, flips)
    if error_pattern is not None:
        plant_error(encoding, "header", error_pattern)
    return config, encoding, flipped


def clean_session(lbist=0):
    config, encoding, _ = encoded(lbist=lbist)
    result = run_session(config, encoding.bits, encoding.profiles)
    assert not result.expect_mismatches and not result.timing.error_code
    return result


def pulses_of(result, pattern):
    return [cycle - 1 for cycle, p, _, _, _ in result.chan_out if p == pattern]


def expected_after(clean, error_cycle, flipped):
    """chan_out, MISR and failure-log entries of the shifts that pulse by e + 1."""
    shown = [entry for entry in clean.chan_out if entry[0] - 1 <= error_cycle + 1]
    misr = 0
    for _, pattern, _, value, enable in shown:
        compare = clean.patterns[pattern].compare
        misr = prpg.misr_step(misr, value & enable if compare else value)
    log = [(p, j, flipped[(p, j)]) for _, p, j, _, _ in shown if (p, j) in flipped]
    return shown, misr, log


def stopped(config, encoding, kind, cycle, keep=True):
    if kind == "timeout":
        config.watchdog = cycle
        return run_session(config, encoding.bits, encoding.profiles, report_errors=True, keep=keep)
    return run_session(config, encoding.bits, encoding.profiles, report_errors=True, keep=keep, abort_cycle=cycle)


def check_stop(result, clean, flipped, code):
    timing = result.timing
    assert timing.error_code == code
    shown, misr, log = expected_after(clean, timing.error_cycle, flipped)
    assert result.chan_out == shown
    assert result.misr_final == misr
    assert result.expect_mismatches == log
    return log


# A mismatch in shift j, the shifts on either side of it, and the error cycle
# placed so that j pulses in e + 1, pulses in e, or is decided in e and never pulses
@pytest.mark.parametrize("kind,code", [("timeout", 5), ("abort", 6)])
@pytest.mark.parametrize("offset,logged", [(-1, [9, 10]), (0, [9, 10]), (-2, [9])],
                         ids=["last_pulse_in_e_plus_1", "last_pulse_in_e", "decided_in_e"])
def test_stop_inside_compare_unload(kind, code, offset, logged):
    clean = clean_session()
    shift = 10
    error = pulses_of(clean, COMPARE)[shift] + offset
    config, encoding, flipped = encoded([(COMPARE, 0), (COMPARE, shift - 1), (COMPARE, shift),
                                         (COMPARE, shift + 1), (LATER_COMPARE, 2)])
    result = stopped(config, encoding, kind, error)
    log = check_stop(result, clean, flipped, code)
    assert log == [(COMPARE, 0, flipped[(COMPARE, 0)])] + [(COMPARE, j, flipped[(COMPARE, j)]) for j in logged]
    last = max(p for p, _, _ in result.timing.shifts)
    assert last == {-1: error + 1, 0: error, -2: error - 2}[offset]


@pytest.mark.parametrize("kind,code", [("timeout", 5), ("abort", 6)])
def test_stop_before_compare_unload(kind, code):
    clean = clean_session()
    error = pulses_of(clean, COMPARE)[0] - 2
    config, encoding, flipped = encoded([(COMPARE, j) for j in range(LENGTH)])
    result = stopped(config, encoding, kind, error)
    assert check_stop(result, clean, flipped, code) == []
    assert all(p != COMPARE for _, p, _, _, _ in result.chan_out)


@pytest.mark.parametrize("kind,code", [("timeout", 5), ("abort", 6)])
def test_stop_after_compare_unload(kind, code):
    clean = clean_session()
    last = pulses_of(clean, COMPARE)[-1]
    error = (last + pulses_of(clean, COMPARE + 1)[0]) // 2
    config, encoding, flipped = encoded([(COMPARE, 0), (COMPARE, LENGTH - 1), (LATER_COMPARE, 0)])
    result = stopped(config, encoding, kind, error)
    log = check_stop(result, clean, flipped, code)
    assert [(p, j) for p, j, _ in log] == [(COMPARE, 0), (COMPARE, LENGTH - 1)]


def test_framing_error_inside_compare_unload():
    # the decoder reaches the next header only once the unload frees the expect queue
    clean = clean_session()
    config, encoding, flipped = encoded([(COMPARE, j) for j in range(LENGTH)], error_pattern=COMPARE + 1)
    result = run_session(config, encoding.bits, encoding.profiles, report_errors=True)
    log = check_stop(result, clean, flipped, 1)
    pulses = pulses_of(clean, COMPARE)
    assert pulses[0] <= result.timing.error_cycle + 1 < pulses[-1]
    assert 0 < len(log) < LENGTH


# Without kept shifts, long sessions still cut the MISR and the log at the stop
@pytest.mark.parametrize("offset", [-2, -1, 0])
def test_stop_without_kept_shifts(offset):
    clean = clean_session(lbist=1)
    error = pulses_of(clean, 1 + COMPARE)[7] + offset
    config, encoding, flipped = encoded([(COMPARE, j) for j in range(LENGTH)], lbist=1)
    kept = stopped(config, encoding, "timeout", error)
    light = stopped(config, encoding, "timeout", error, keep=False)
    check_stop(kept, clean, flipped, 5)
    assert (light.misr_final, light.misr_lbist, light.expect_mismatches) == \
        (kept.misr_final, kept.misr_lbist, kept.expect_mismatches)
    assert kept.misr_lbist == clean.misr_lbist != 0


def test_lbist_signature_not_reached_before_the_stop():
    clean = clean_session(lbist=1)
    error = pulses_of(clean, 0)[-1] - 2
    config, encoding, _ = encoded(lbist=1)
    result = stopped(config, encoding, "timeout", error)
    assert result.misr_lbist == 0
    assert result.misr_final == expected_after(clean, error, {})[1]


# More mismatches than the log holds: the oldest 16 stay, the rest are dropped and counted
@pytest.mark.parametrize("shift,entries", [(20, 21), (LENGTH - 1, LENGTH)])
def test_failure_log_overflow_after_a_stop(shift, entries):
    config, encoding, _ = encoded([(COMPARE, j) for j in range(LENGTH)] + [(LATER_COMPARE, 0)])
    words = -(-len(encoding.bits) // 64)
    setup = StreamSetup(words=words, period=4, delay=8)
    clean = run_infield(config, encoding.bits, encoding.profiles, setup)
    pulses = [p for p, _, unload in clean.timing.shifts if unload and unload[0] == COMPARE]
    config.watchdog = pulses[shift] - 1 if shift < LENGTH - 1 else pulses[shift] + 8
    result = run_infield(config, encoding.bits, encoding.profiles, setup)
    assert result.error_code == 5
    assert len(result.session.expect_mismatches) == entries
    status = result.registers["FAIL_LOG_STATUS"]
    assert status == FAIL_LOG_ENTRIES | 1 << 8 | (entries - FAIL_LOG_ENTRIES) << 16
    assert result.registers["FAIL_LOG0"] == 1 << 31 | 0 << 16 | result.session.expect_mismatches[0][2]
    assert result.irq_status & IRQ_OVERFLOW
