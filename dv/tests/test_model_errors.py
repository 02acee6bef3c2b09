"""Errors, abort, watchdog and LBIST-only sessions, with cycles worked out by hand.

A decode or stream error detected in cycle d has the error cycle e = d + 1, a
timeout or abort the cycle in which it is raised. Done follows in e + 2.
"""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cubes
from lnl_model.bits import BitWriter
from lnl_model.decoder import (CELL, HEADER, LENGTH, NO_COMMAND, PATTERN_COMMAND, Action, FramingError,
                               decode)
from lnl_model.infield import LOST, SLVERR, InfieldIngress, StreamSetup
from lnl_model import ingress as ingresses
from lnl_model.ingress import FillingIngress, ScriptedIngress
from lnl_model.predictor import SessionPattern, predict
from lnl_model.profile import Descriptor, Header, Profile
from lnl_model.session import SessionConfig, build_stream, run_session

STREAM_SEED, LBIST_SEED = cubes.seeds()
HEAD = Action(HEADER, 32, PATTERN_COMMAND, record=1)


def tiny_profile(chain_count=64, chain_length=2):
    # codewords 0 and 10, so 11 matches nothing
    len_count = [0, 1, 1] + [0] * 14
    return Profile(len_count=len_count, cells=[(3, 1), (0, 0)], fail_cluster=1, log2_len=[0, 0],
                   dictionary=[0x5A, 0], fail_block=1, chain_count=chain_count, chain_length=chain_length)


# Decoder actions

def test_actions_of_a_small_stream():
    writer = BitWriter()
    writer.raw(Header(seq=0, last=True).word(), 32)
    writer.codeword(0b0, 1)
    writer.codeword(0b0, 1)
    writer.codeword(0b10, 2)
    writer.codeword(0b0, 1)
    writer.codeword(0b10, 2)
    writer.raw(0xC3, 8)
    writer.codeword(0b0, 1)
    decoded = decode(writer.array(), [tiny_profile(chain_count=20)], STREAM_SEED)
    kinds = [(a.kind, a.bits, a.command, a.record) for a in decoded.actions]
    assert kinds == [(HEADER, 32, PATTERN_COMMAND, 1), (CELL, 1, NO_COMMAND, 0), (LENGTH, 1, 1, 0),
                     (5, 2, NO_COMMAND, 0), (7, 1, NO_COMMAND, 0), (7, 10, NO_COMMAND, 0), (8, 1, 1, 0)]
    assert decoded.slices[0][1, :20].tolist() == [(0x5A >> i) & 1 for i in range(8)] + \
        [(0xC3 >> i) & 1 for i in range(8)] + [(0x5A >> i) & 1 for i in range(4)]


def test_invalid_codeword_seen_with_padding():
    writer = BitWriter()
    writer.raw(Header(seq=0, last=True).word(), 32)
    writer.codeword(0b0, 1)
    writer.codeword(0b11, 2)
    writer.raw(0, 14)
    bits = writer.array()
    with pytest.raises(FramingError):
        decode(bits, [tiny_profile()], STREAM_SEED)
    decoded = decode(bits, [tiny_profile()], STREAM_SEED, report_errors=True)
    assert decoded.error[0] == 1 and decoded.error[2] == len(decoded.actions) - 1
    # one bit reads 10 with padding, two bits 11 match nothing
    assert decoded.actions[-1] == Action(LENGTH, 2, error=1, invalid=True)


def test_group_past_last_pattern():
    profile = tiny_profile()
    profile.log2_len = [2, 0]
    writer = BitWriter()
    writer.raw(Header(seq=0, last=True).word(), 32)
    writer.codeword(0b0, 1)
    writer.codeword(0b0, 1)
    decoded = decode(writer.array(), [profile], STREAM_SEED, report_errors=True)
    # the part that fits is still pushed
    assert decoded.error[0] == 1 and decoded.actions[-1] == Action(LENGTH, 1, 2, error=1)
    timing = predict(decoded.actions, [SessionPattern(2, 1, False, True, True, Descriptor())], 4, 4,
                     ingress=FillingIngress())
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (1, 3, 4)
    assert timing.action_cycles == [2, 3, 3]


def test_continuation_past_last_pattern():
    profile = tiny_profile()
    profile.log2_len = [3, 0]
    writer = BitWriter()
    writer.raw(Header(seq=0).word(), 32)
    writer.codeword(0b0, 1)
    writer.codeword(0b0, 1)
    writer.raw(Header(seq=1, last=True).word(), 32)
    decoded = decode(writer.array(), [profile], STREAM_SEED, report_errors=True)
    assert decoded.error[0] == 1 and decoded.actions[-1] == Action(3, 0, 2, error=1)
    assert len(decoded.records) == 1
    timing = predict(decoded.actions, [SessionPattern(2, 1, False, False, True, Descriptor())], 4, 4,
                     ingress=FillingIngress())
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (1, 5, 6)
    assert timing.action_cycles == [2, 3, 3, 4, 5]


@pytest.mark.parametrize("kind,code", [("header", 1), ("swap", 2)])
def test_bad_header_when_it_would_be_taken(kind, code):
    writer = BitWriter()
    writer.raw(Header(seq=0).word(), 32)
    for _ in range(2):
        writer.codeword(0b0, 1)
        writer.codeword(0b0, 1)
    header = Header(seq=1, last=True, swap=kind == "swap")
    word = header.word() ^ (1 << 20 if kind == "header" else 0)
    writer.raw(word, 32)
    decoded = decode(writer.array(), [tiny_profile()], STREAM_SEED, report_errors=True)
    assert decoded.error[0] == code
    patterns = [SessionPattern(2, 1, False, False, True, Descriptor())]
    timing = predict(decoded.actions, patterns, 4, 4, ingress=FillingIngress())
    # header in 2, groups in 3 and 4, the bad header in 5
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle, timing.done_cycle) == (code, 5, 6, 8)
    assert timing.action_cycles == [2, 3, 3, 4, 4, 5]
    assert timing.registers["CYCLES"] == 6


# Stream errors and their order

GROUP = [HEAD, Action(CELL, 5), Action(LENGTH, 7, 1)]
ONE = [SessionPattern(1, 1, False, True, True, Descriptor())]
INVALID = Action(CELL, 2, error=1, invalid=True)


def test_underrun_when_starved_after_the_last_word():
    ingress = ScriptedIngress({1: 32, 3: 5}, ends=True)
    timing = predict(GROUP, ONE, 4, 4, ingress=ingress)
    # Cell in cycle 4, then the Length needs 7 bits with none left to come
    assert timing.action_cycles == [2, 4]
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle, timing.done_cycle) == (4, 5, 6, 8)


def test_no_underrun_while_words_remain():
    ingress = ScriptedIngress({1: 32, 3: 5, 9: 7}, ends=True)
    timing = predict(GROUP, ONE, 4, 4, ingress=ingress)
    assert timing.action_cycles == [2, 4, 10]
    assert timing.error_code == 0


def test_bus_error_stops_the_session():
    ingress = ScriptedIngress({1: 32, 3: 5}, errors={4: 3})
    timing = predict(GROUP, ONE, 4, 4, ingress=ingress)
    assert timing.action_cycles == [2, 4]
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (3, 4, 5)
    assert timing.scan_enable == [(1, 1), (7, 0)]
    assert (timing.scan_enable_low, timing.gates_open) == (7, 8)
    assert timing.registers["CYCLES"] == 5


def test_decoder_acts_in_the_error_cycle_of_a_stream_error():
    actions = GROUP + [Action(CELL, 5), Action(LENGTH, 7, 1)]
    patterns = [SessionPattern(2, 1, False, True, True, Descriptor())]
    timing = predict(actions, patterns, 4, 4, ingress=ScriptedIngress({1: 128}, errors={3: 3}))
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (3, 3, 4)
    assert timing.action_cycles == [2, 3, 3, 4, 4]


def test_window_takes_nothing_while_a_decode_error_is_registered():
    # the invalid Cell is seen with the two bits left after the header, and
    # the 64 bits scripted for cycle 4 never arrive
    ingress = ScriptedIngress({1: 34, 4: 64}, errors={4: 3})
    timing = predict([HEAD, INVALID], ONE, 4, 4, ingress=ingress)
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (1, 3, 4)
    assert ingress.log["window_counts"] == [0, 34, 2, 2]


def test_tester_window_closed_while_ticks_go_on():
    ingress = ingresses.TesterIngress(stream_words=100)
    ingress.fifo = 3
    assert ingress.cycle(7, 2, 0, closed=True) == (0, None)
    assert ingress.fifo == 4 and ingress.log["word_cycles"] == []
    assert FillingIngress().cycle(7, 2, 0, closed=True) == (0, None)


# Same error cycle: decode, stream, timeout, abort. A later error cycle loses.
@pytest.mark.parametrize("decode,errors,watchdog,abort,code,detect,error", [
    pytest.param(True, {}, 3, None, 5, 3, 3, id="timeout_in_d_beats_decode_detected_in_d"),
    pytest.param(True, {}, 4, None, 1, 3, 4, id="decode_detected_in_d_beats_timeout_in_d_plus_1"),
    pytest.param(True, {}, 0, 3, 6, 3, 3, id="abort_in_d_beats_decode_detected_in_d"),
    pytest.param(True, {}, 0, 4, 1, 3, 4, id="decode_detected_in_d_beats_abort_in_d_plus_1"),
    pytest.param(True, {3: 3}, 0, None, 1, 3, 4, id="decode_beats_bus_detected_in_the_same_cycle"),
    pytest.param(True, {3: 4}, 0, None, 1, 3, 4, id="decode_beats_underrun_detected_in_the_same_cycle"),
    pytest.param(True, {2: 3}, 0, None, 3, 2, 3, id="bus_detected_first_beats_decode"),
    pytest.param(True, {4: 3}, 0, None, 1, 3, 4, id="no_stream_error_in_the_cycle_after_a_decode_error"),
    pytest.param(False, {3: 3}, 4, None, 3, 3, 4, id="bus_detected_in_d_beats_timeout_in_d_plus_1"),
    pytest.param(False, {3: 4}, 3, None, 5, 3, 3, id="timeout_in_d_beats_underrun_detected_in_d"),
    pytest.param(False, {3: 4}, 0, 4, 4, 3, 4, id="underrun_detected_in_d_beats_abort_in_d_plus_1"),
    pytest.param(False, {3: 3, 4: 4}, 0, None, 3, 3, 4, id="second_stream_error_ignored"),
    pytest.param(False, {}, 4, 4, 5, 4, 4, id="timeout_beats_abort_in_one_cycle"),
])
def test_error_priority(decode, errors, watchdog, abort, code, detect, error):
    # with the window filled in cycle 1, the header is taken in 2 and the
    # invalid Cell seen in 3
    actions = [HEAD, INVALID] if decode else GROUP
    ingress = ScriptedIngress({1: 128}, errors=errors)
    timing = predict(actions, ONE, 4, 4, ingress=ingress, watchdog=watchdog, abort_cycle=abort)
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (code, detect, error)
    assert (timing.done_cycle, timing.registers["CYCLES"]) == (error + 2, error)


def test_decode_error_after_a_stream_error_is_ignored():
    actions = GROUP + [INVALID]
    timing = predict(actions, ONE, 4, 4, ingress=ScriptedIngress({1: 128}, errors={3: 3}))
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (3, 3, 4)


# In-field: a framing error in cycle 4 with the next delivery point in cycle 5
# (D = 2, P = 3) or in cycle 4 itself (D = 2, P = 2). Word 0 arrives in cycle
# 2, the header is taken in 3 and leaves 32 bits, so either point would be needed.
@pytest.mark.parametrize("fault", [None, SLVERR, LOST], ids=["good", "slverr", "empty"])
@pytest.mark.parametrize("period", [3, 2], ids=["point_after", "point_same_cycle"])
def test_infield_framing_error_hides_the_next_point(period, fault):
    ingress = InfieldIngress(StreamSetup(base=0x1000, words=4, period=period, delay=2),
                             {1: fault} if fault else {})
    timing = predict([HEAD, INVALID], ONE, 4, 4, ingress=ingress)
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle, timing.done_cycle) == (1, 4, 5, 7)
    log = ingress.log
    if period == 3:
        assert log["closed_points"] == [(5, 32)]
        assert (log["word_cycles"], log["stream_error"], log["bus_error_address"]) == ([2], None, None)
    else:
        assert log["closed_points"] == []
        delivered = [2] if fault else [2, 4]
        stream_error = {None: None, SLVERR: (3, 4), LOST: (4, 4)}[fault]
        assert (log["word_cycles"], log["stream_error"]) == (delivered, stream_error)


def test_infield_no_point_after_a_stream_error():
    # word 1 is lost at the point in cycle 3, so the point in cycle 4, with 32
    # bits left after the header, is not needed
    ingress = InfieldIngress(StreamSetup(words=4, period=1, delay=2), {1: LOST})
    timing = predict(GROUP, ONE, 4, 4, ingress=ingress)
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (4, 3, 4)
    assert timing.action_cycles == [3, 4, 4]
    assert ingress.log["word_cycles"] == [2]
    assert ingress.log["closed_points"] == [(4, 32)]


# Abort and watchdog in a stream session: one pattern of one slice

@pytest.mark.parametrize("abort,stalls,shifts,last_shift,low,se", [
    (2, 0, 0, None, 4, [(1, 1), (4, 0)]),
    (5, 1, 0, None, 7, [(1, 1), (7, 0)]),
    (9, 1, 0, None, 11, [(1, 1), (11, 0)]),
    (10, 1, 1, 11, 15, [(1, 1), (15, 0)]),
])
def test_abort_counts_decisions_up_to_the_error(abort, stalls, shifts, last_shift, low, se):
    timing = predict(GROUP, ONE, 4, 4, ingress=FillingIngress(), abort_cycle=abort)
    assert (timing.error_code, timing.error_cycle, timing.done_cycle) == (6, abort, abort + 2)
    assert timing.registers == dict(STALLS=stalls, SHIFTS=shifts, PATTERNS=0, CYCLES=abort)
    assert (timing.last_shift, timing.last_capture) == (last_shift, None)
    assert timing.scan_enable == se
    assert (timing.scan_enable_low, timing.gates_open) == (low, low + 1)
    assert timing.final_cycle == 0


# LBIST-only session of two patterns of four slices at 64 chains, LOC on all
# four domains, setup and hold 4. Load shifts pulse in cycles 7, 11, 15 and 19,
# captures in 27 to 30, overlapped shifts in 39 to 51, captures in 59 to 62,
# flush shifts in 71 to 83 and the final compare in cycle 85.

LBIST_ONLY = [SessionPattern(4, 1, False, False, False, Descriptor()),
              SessionPattern(4, 1, False, True, False, Descriptor())]


def lbist_only(**options):
    return predict([], LBIST_ONLY, 4, 4, lbist_patterns=2, **options)


def test_lbist_only_schedule():
    timing = lbist_only()
    assert [pulse for pulse, _, _ in timing.shifts] == [7, 11, 15, 19, 39, 43, 47, 51, 71, 75, 79, 83]
    assert [c for _, c, _ in timing.captures] == [27, 28, 29, 30, 59, 60, 61, 62]
    assert timing.scan_enable == [(1, 1), (23, 0), (34, 1), (55, 0), (66, 1), (87, 0)]
    assert (timing.final_cycle, timing.done_cycle, timing.gates_open) == (85, 86, 88)
    assert timing.registers == dict(STALLS=0, SHIFTS=12, PATTERNS=2, CYCLES=85)
    assert timing.error_code == 0


@pytest.mark.parametrize("options,code,error,shifts,patterns,last_shift,last_capture,low,se_tail", [
    (dict(watchdog=40), 5, 40, 5, 0, 39, 30, 43, [(34, 1), (43, 0)]),
    (dict(abort_cycle=37), 6, 37, 4, 0, 19, 30, 39, [(34, 1), (39, 0)]),
    (dict(watchdog=25), 5, 25, 4, 0, 19, None, 27, [(1, 1), (23, 0)]),
    (dict(watchdog=52), 5, 52, 8, 1, 51, 30, 55, [(34, 1), (55, 0)]),
    (dict(watchdog=60, abort_cycle=60), 5, 60, 8, 1, 51, 61, 65, [(34, 1), (55, 0)]),
    (dict(watchdog=85), 5, 85, 12, 2, 83, 62, 87, [(66, 1), (87, 0)]),
])
def test_lbist_only_stopped(options, code, error, shifts, patterns, last_shift, last_capture, low, se_tail):
    timing = lbist_only(**options)
    assert (timing.error_code, timing.error_cycle, timing.done_cycle) == (code, error, error + 2)
    assert timing.registers == dict(STALLS=0, SHIFTS=shifts, PATTERNS=patterns, CYCLES=error)
    assert (timing.last_shift, timing.last_capture) == (last_shift, last_capture)
    assert (timing.scan_enable_low, timing.gates_open) == (low, low + 1)
    assert timing.scan_enable[-2:] == se_tail
    assert all(pulse <= error + 1 for pulse, _, _ in timing.shifts)
    assert all(c <= error + 1 for _, c, _ in timing.captures)
    assert timing.final_cycle == 0


def test_late_watchdog_and_abort_are_ignored():
    timing = lbist_only(watchdog=86, abort_cycle=86)
    assert timing.error_code == 0 and timing.final_cycle == 85


def test_lbist_only_session_signatures():
    stream = cubes.uniform_cubes(1, 64, 4, seed=1)
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=2, lbist_only=True)
    encoding = build_stream(stream, config)
    result = run_session(config, None, encoding.profiles)
    assert result.timing.final_cycle == 85 and not result.decoded.actions
    assert result.misr_lbist == result.misr_final != 0
    with_stream = run_session(SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=2),
                              encoding.bits, encoding.profiles)
    assert with_stream.misr_lbist == result.misr_lbist


# Errors planted in encoded sessions

def error_session(kind, lbist=0):
    stream = cubes.cube_set("uniform", 4, 256, 32)
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_patterns=lbist, lbist_seed=5, hold=9, setup=5)
    encoding = build_stream(stream, config)
    header = encoding.headers[2]
    if kind == "swap":
        header.swap = True
        word = header.word()
    else:
        word = header.word() ^ 1 << 17
    position = encoding.header_positions[2]
    encoding.bits[position:position + 32] = [(word >> i) & 1 for i in range(32)]
    return run_session(config, encoding.bits, encoding.profiles, report_errors=True)


@pytest.mark.parametrize("kind,code", [("header", 1), ("swap", 2)])
@pytest.mark.parametrize("lbist", [0, 2])
def test_error_stops_the_session(kind, code, lbist):
    result = error_session(kind, lbist)
    timing = result.timing
    assert result.decoded.error[0] == code and timing.error_code == code
    assert len(result.decoded.records) == 2
    error = timing.error_cycle
    assert timing.action_cycles[-1] == timing.detect_cycle == error - 1
    assert timing.done_cycle == error + 2
    assert timing.registers["CYCLES"] == error
    pulses = [s[0] for s in timing.shifts] + [c[1] for c in timing.captures]
    assert max(pulses) <= error + 1
    low_from = max(error + 2, max(pulses) + result.config.hold)
    assert timing.scan_enable[-1] == (low_from, 0)
    assert timing.gates_open == low_from + 1
    assert timing.registers["SHIFTS"] == len(timing.shifts)
    assert all(p < lbist + 2 for _, p, _, _, _ in result.chan_out)
