"""An abort whose error cycle is S, and an abort before S while the core is armed."""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cubes  # noqa: E402
from lnl_model.bits import to_words  # noqa: E402
from lnl_model.decoder import CELL, HEADER, LENGTH, PATTERN_COMMAND, Action  # noqa: E402
from lnl_model.infield import (IRQ_DONE, IRQ_ERROR, STATUS_DONE, WORD_BITS, InfieldIngress, StreamSetup,  # noqa: E402
                               run_infield)
from lnl_model.ingress import FillingIngress  # noqa: E402
from lnl_model.predictor import (ERROR_ABORT, ERROR_TIMEOUT, ERROR_UNDERRUN, SessionPattern, predict,  # noqa: E402
                                 tp_changes)
from lnl_model.profile import Descriptor  # noqa: E402
from lnl_model.session import (STATUS_FIELDS, STATUS_FINAL_MATCH, STATUS_LBIST_MATCH, ArmedAbort,  # noqa: E402
                               SessionConfig, armed_abort, build_stream, run_session)

STREAM_SEED, LBIST_SEED = cubes.seeds()
GROUP = [Action(HEADER, 32, PATTERN_COMMAND, record=1), Action(CELL, 5), Action(LENGTH, 7, 1)]
ONE = [SessionPattern(1, 1, False, True, True, Descriptor())]
ABORTED = STATUS_DONE | ERROR_ABORT << 8
STREAM = dict(base=0x1000, burst=4, outstanding=2, period=8, delay=24)


def session(lbist=2, only=False, pipe=0):
    stream = cubes.uniform_cubes(2, 64, 8, seed=61)
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=lbist, lbist_only=only,
                           pipe=pipe)
    encoding = build_stream(stream, config)
    setup = StreamSetup(words=len(to_words(encoding.bits, WORD_BITS)), **STREAM)
    return config, encoding, setup


# Abort in S: no decoder, assembler or sequencer action, and only the start
# rise of scan enable, on the port in S + 1, at the flops in S + 1 + Q. The
# port is high in e + 1 = S + 1, so it is low from e + 2 and the flops from
# a = e + 2 + Q. domain_clk follows clk from m + 1 = max(a, e + 2) + 1.
@pytest.mark.parametrize("pipe", range(5))
def test_abort_in_start_cycle_timing(pipe):
    timing = predict(GROUP, ONE, 4, 4, ingress=FillingIngress(), abort_cycle=0, pipe=pipe)
    assert (timing.error_code, timing.error_cycle, timing.detect_cycle, timing.done_cycle) == (6, 0, 0, 2)
    assert timing.registers == dict(STALLS=0, SHIFTS=0, PATTERNS=0, CYCLES=0)
    assert (timing.action_cycles, timing.shifts, timing.captures, timing.first_loads) == ([], [], [], [])
    assert (timing.last_shift, timing.last_capture, timing.final_cycle) == (None, None, 0)
    assert timing.scan_enable_port == [(1, 1), (2, 0)]
    assert timing.scan_enable == [(1 + pipe, 1), (2 + pipe, 0)]
    assert (timing.scan_enable_low, timing.gates_open) == (2 + pipe, 3 + pipe)
    assert tp_changes(timing) == [(1, None)]


def test_abort_in_start_cycle_beats_the_earliest_timeout():
    timing = predict(GROUP, ONE, 4, 4, ingress=FillingIngress(), watchdog=1, abort_cycle=0)
    assert (timing.error_code, timing.error_cycle) == (ERROR_ABORT, 0)


# No other stop has its error cycle in S: a watchdog of 0 is off, so the
# earliest timeout is in S + 1, and a decode or stream error is detected in
# S + 1 at the earliest, when the decoder first reads, so its error cycle is
# S + 2 or later. An empty stream is starved with every word delivered in S + 1.
def test_no_other_stop_in_start_cycle():
    timing = predict(GROUP, ONE, 4, 4, ingress=FillingIngress(), watchdog=1)
    assert (timing.error_code, timing.error_cycle, timing.done_cycle) == (ERROR_TIMEOUT, 1, 3)
    timing = predict(GROUP, ONE, 4, 4, ingress=InfieldIngress(StreamSetup(words=0, period=1, delay=1)))
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (ERROR_UNDERRUN, 1, 2)


def test_abort_before_start_is_not_a_session_stop():
    with pytest.raises(ValueError):
        predict(GROUP, ONE, 4, 4, ingress=FillingIngress(), abort_cycle=-1)
    with pytest.raises(ValueError):
        ArmedAbort(0)


# In-field: CTRL.abort performed in the cycle of an accepted sm_start. Done
# and error 6 from S + 2 with neither pass nor fail, CYCLES 0, no pulse, no
# word delivered, and the burst decided in S raised in S + 1 and no other.
# Without the abort, memory timing decides when the requests rise.
@pytest.mark.parametrize("pipe", [0, 4])
def test_infield_abort_in_start_cycle(pipe):
    config, encoding, setup = session(pipe=pipe)
    clean = run_infield(config, encoding.bits, encoding.profiles, setup)
    assert clean.passed and clean.requests is None
    result = run_infield(config, encoding.bits, encoding.profiles, setup, abort_cycle=0)
    assert (result.error_code, result.error_cycle, result.done_cycle, result.cycles) == (6, 0, 2, 0)
    assert (result.passed, result.failed) == (False, False)
    assert (result.status, result.irq_status) == (ABORTED, IRQ_DONE | IRQ_ERROR)
    assert result.registers == dict(STALLS=0, SHIFTS=0, PATTERNS=0, CYCLES=0, FAIL_LOG_STATUS=0)
    assert (result.delivered, result.ingress_log["word_cycles"], result.ingress_log["needed_points"]) == (0, [], 0)
    # min(burst length 4, the 3 words of the stream, 512 words to the 4 KB boundary)
    assert setup.words == 3 and result.requests == [(0, 3, 1)]
    timing = result.timing
    assert timing.scan_enable == [(1 + pipe, 1), (2 + pipe, 0)] and timing.gates_open == 3 + pipe
    assert (timing.shift_ticks, timing.captures) == (0, [])
    outcome = result.session
    assert (outcome.misr_final, outcome.chan_out, outcome.expect_mismatches) == (0, [], [])
    assert outcome.tp_changes == [(1, 0, 0)]


def test_infield_abort_before_start_cycle_has_no_effect():
    config, encoding, setup = session()
    clean = run_infield(config, encoding.bits, encoding.profiles, setup)
    result = run_infield(config, encoding.bits, encoding.profiles, setup, abort_cycle=-1)
    assert (result.error_code, result.passed, result.cycles, result.done_cycle, result.status) == \
        (0, True, clean.cycles, clean.done_cycle, clean.status)


def test_infield_lbist_only_requests_nothing():
    config, encoding, setup = session(only=True)
    assert run_infield(config, encoding.bits, encoding.profiles, setup).requests == []
    result = run_infield(config, encoding.bits, encoding.profiles, setup, abort_cycle=0)
    assert (result.error_code, result.cycles, result.requests) == (6, 0, [])


# Tester: CTRL.abort performed in the cycle before the sync word's start pulse
def test_tester_abort_in_start_cycle():
    config, encoding, _ = session()
    result = run_session(config, encoding.bits, encoding.profiles, report_errors=True, abort_cycle=0)
    timing = result.timing
    assert (timing.error_code, timing.error_cycle, timing.done_cycle) == (6, 0, 2)
    assert timing.registers == dict(STALLS=0, SHIFTS=0, PATTERNS=0, CYCLES=0)
    assert (timing.taken_ticks, timing.word_cycles, result.chan_out) == ([], [], [])
    assert timing.scan_enable == [(1, 1), (2, 0)] and timing.gates_open == 3


# Tester: CTRL.abort with its error cycle before S, while armed after an
# ended session. Running in e + 1 only, done with error 6 from e + 2, neither
# pass nor fail, and the match bits of the session before.
def ended(lbist=1, wrong_final=False):
    config, encoding, _ = session(lbist=lbist)
    result = run_session(config, encoding.bits, encoding.profiles)
    if wrong_final:
        result.golden_final ^= 1
    return result


@pytest.mark.parametrize("lbist,wrong_final,status,mask", [
    (1, False, ABORTED | STATUS_LBIST_MATCH | STATUS_FINAL_MATCH, STATUS_FIELDS),
    (1, True, ABORTED | STATUS_LBIST_MATCH, STATUS_FIELDS),
    (0, False, ABORTED | STATUS_FINAL_MATCH, STATUS_FIELDS & ~STATUS_LBIST_MATCH),
], ids=["after_pass", "after_fail", "after_pass_without_lbist"])
def test_armed_abort_keeps_the_match_bits(lbist, wrong_final, status, mask):
    outcome = armed_abort(-20, ended(lbist, wrong_final))
    assert (outcome.error_code, outcome.running_cycle, outcome.done_cycle) == (6, -19, -18)
    assert (outcome.status, outcome.status_mask) == (status, mask)


def test_armed_abort_after_reset_and_after_an_error():
    assert (armed_abort(-5).status, armed_abort(-5).status_mask) == (ABORTED, STATUS_FIELDS)
    config, encoding, _ = session()
    stopped = run_session(config, encoding.bits, encoding.profiles, report_errors=True, abort_cycle=40)
    outcome = armed_abort(-5, stopped)
    assert (outcome.status, outcome.status_mask) == (ABORTED, STATUS_FIELDS & ~STATUS_LBIST_MATCH
                                                     & ~STATUS_FINAL_MATCH)
