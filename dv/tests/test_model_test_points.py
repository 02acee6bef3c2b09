"""Test-point table: phase rule, header entries, capture vectors and tp_enable cycles."""

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cubes
from lnl_model.capture import standin_capture
from lnl_model.profile import DEFAULT_DESCRIPTOR, Descriptor, Header
from lnl_model.session import SessionConfig, build_stream, run_session
from lnl_model.test_points import (change_events, full_table, lbist_entry, parse_table, pattern_points,
                                   status_word, stream_vector, table_words, tp_phases)

STREAM_SEED, LBIST_SEED = cubes.seeds()
DESCRIPTORS = [DEFAULT_DESCRIPTOR, Descriptor(los=True).word()] + [DEFAULT_DESCRIPTOR] * 14
ONE_HOT = [(entry, 1 << entry) for entry in range(8)]


def entries_of(table, phases, patterns):
    return [lbist_entry(table, phases, n) for n in range(patterns)]


# Phase rule

def test_all_eight_entries_in_start_order():
    assert entries_of(ONE_HOT, 8, 12) == [0, 1, 2, 3, 4, 5, 6, 7, 7, 7, 7, 7]


def test_entry_zero_starts_at_zero_whatever_its_start_field():
    table = [(500, 0x0001), (3, 0x0002)]
    assert entries_of(table, 2, 5) == [0, 0, 0, 1, 1]


def test_unordered_starts_leave_an_entry_unused():
    # entry 2 starts before entry 1, so it wins as soon as entry 1 starts
    table = [(0, 0x0001), (10, 0x0002), (5, 0x0004), (12, 0x0008)]
    assert entries_of(table, 4, 16) == [0] * 5 + [2] * 7 + [3] * 4
    assert 1 not in entries_of(table, 4, 400)


def test_a_start_past_n_is_never_reached():
    table = [(0, 0x0001), (4, 0x0002), (9, 0x0004)]
    assert entries_of(table, 3, 9) == [0] * 4 + [1] * 5


def test_p_smaller_than_the_entries_in_use():
    assert entries_of(ONE_HOT, 2, 10) == [0] + [1] * 9
    assert entries_of(ONE_HOT, 1, 10) == [0] * 10
    assert set(entries_of(ONE_HOT, 5, 100)) == {0, 1, 2, 3, 4}


def test_specification_example():
    table = [(0, 0x0000), (1024, 0x0030), (3000, 0x0C00)]
    points = pattern_points(table, 3, 4096, [1, 0])
    vectors = [vector for _, vector, _ in points]
    assert vectors[:1024] == [0] * 1024
    assert vectors[1024:3000] == [0x0030] * 1976
    assert vectors[3000:4096] == [0x0C00] * 1096
    assert points[4096:] == [(1, 0x0030, True), (0, 0, True)]
    earlier = [(0, 0x0000), (1024, 0x0030), (500, 0x0C00)]
    assert entries_of(earlier, 3, 4096)[500:1024] == [2] * 524
    assert 1 not in entries_of(earlier, 3, 4096)
    assert 2 not in entries_of(earlier, 2, 4096)


# Header entries

def test_header_entry_zero_turns_every_group_off():
    table = [(0, 0x00FF), (1, 0xFF00)]
    assert stream_vector(table, 0) == 0
    assert stream_vector(table, 1) == 0xFF00
    assert pattern_points(table, 2, 2, [0, 1, 0]) == [(0, 0x00FF, False), (1, 0xFF00, False), (0, 0, True),
                                                      (1, 0xFF00, True), (0, 0, True)]


def test_header_entry_takes_its_entry_whatever_p():
    assert [stream_vector(ONE_HOT, h) for h in range(8)] == [0] + [1 << h for h in range(1, 8)]
    assert pattern_points(ONE_HOT, 1, 0, [7, 3]) == [(7, 0x80, True), (3, 0x08, True)]


def test_header_word_carries_the_entry_in_bits_20_to_18():
    for entry in range(8):
        word = Header(seq=5, capture_code=2, compare=True, tp_entry=entry).word()
        assert (word >> 18) & 7 == entry
        header, valid = Header.parse(word)
        assert valid and header.tp_entry == entry
    plain = Header(seq=5, capture_code=2, compare=True)
    assert plain.word() == Header(seq=5, capture_code=2, compare=True, tp_entry=0).word()
    assert (plain.word() >> 18) & 0x3FF == 0


@pytest.mark.parametrize("bit", range(21, 28))
def test_reserved_bits_are_27_to_21(bit):
    body = Header(seq=0).word() & 0x0FFFFFFF | 1 << bit
    check = 0xA
    for nibble in range(7):
        check ^= (body >> (4 * nibble)) & 0xF
    _, valid = Header.parse(body | check << 28)
    assert not valid


# Registers

@pytest.mark.parametrize("written, used", [(0, 1), (1, 1), (3, 3), (8, 8), (9, 8), (12, 8), (15, 8), (0x13, 3)])
def test_tp_ctrl_write_sets_p(written, used):
    assert tp_phases(written) == used


def test_table_words_and_status():
    table = parse_table("0:00ff,0x40:ff00")
    assert table == full_table([(0, 0x00FF), (64, 0xFF00)])
    assert table_words(table)[:3] == [0x000000FF, 0x0040FF00, 0]
    assert status_word(0xFF00, 1, True) == 0x0009FF00
    assert status_word(0x00FF, 0, False) == 0x000000FF


def test_change_events_keep_only_changes():
    changes = [(6, 0, 0), (40, 0x10, 1), (80, 0x10, 2), (120, 0, 3), (200, 0, 0)]
    assert change_events(changes) == [(40, 0x10), (120, 0)]


# Sessions

class RecordingCapture:
    """Stand-in capture that notes the vector of every call."""

    def __init__(self):
        self.vectors = []

    def __call__(self, values, unknown, enables=0):
        self.vectors.append(enables)
        return standin_capture(values, unknown)


def session(lbist=0, patterns=3, chains=64, length=8, table=(), phases=1, entries=(), los=False, capture=None,
            **options):
    stream = cubes.uniform_cubes(patterns, chains, length, 11)
    for i, cube in enumerate(stream):
        cube.capture_code = 1 if los else 0
        cube.tp_entry = entries[i % len(entries)] if entries else 0
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=lbist,
                           lbist_capture=1 if los else 0, descriptors=DESCRIPTORS, tp_table=tuple(full_table(table)),
                           tp_phases=phases)
    capture = capture or standin_capture
    encoding = build_stream(stream, config, capture=capture)
    return run_session(config, encoding.bits, encoding.profiles, capture=capture, report_errors=True,
                       **options), encoding


def first_load_decisions(result):
    return {pattern: pulse - 2 for pulse, load, _ in result.timing.shifts if load and load[1] == 0
            for pattern in [load[0]]}


def test_zero_table_leaves_the_stream_and_the_port_alone():
    plain, plain_encoding = session(lbist=2)
    entries, entry_encoding = session(lbist=2, entries=(0,))
    assert np.array_equal(plain_encoding.bits, entry_encoding.bits)
    assert change_events(plain.tp_changes) == []
    assert plain.tp_vectors == [0] * 5


def test_every_pattern_shows_its_vector_from_the_cycle_after_its_first_load_decision():
    result, _ = session(lbist=9, patterns=3, table=ONE_HOT, phases=8, entries=(3, 0, 5))
    decided = first_load_decisions(result)
    assert result.tp_entries == [0, 1, 2, 3, 4, 5, 6, 7, 7, 3, 0, 5]
    assert result.tp_stream == [False] * 9 + [True] * 3
    assert [cycle for cycle, _, _ in result.tp_changes[:-1]] == [decided[p] + 1 for p in range(12)]
    assert [vector for _, vector, _ in result.tp_changes[:-1]] == result.tp_vectors
    assert result.tp_changes[-1] == (result.timing.final_cycle - 1, 0, 0)
    assert result.tp_changes[9][2] == 0x000B0008
    assert result.tp_changes[7][2] == 0x00070080


def test_the_next_vector_shows_during_the_overlapped_unload():
    result, _ = session(lbist=3, patterns=1, table=ONE_HOT, phases=8)
    decided = first_load_decisions(result)
    unloads = {pulse for pulse, _, unload in result.timing.shifts if unload and unload[0] == 0}
    assert decided[1] + 2 in unloads


def test_capture_gets_the_vector_of_its_pattern():
    capture = RecordingCapture()
    result, _ = session(lbist=3, patterns=2, table=[(0, 0x0003), (1, 0x0300), (2, 0xC000)], phases=3,
                        entries=(2, 1), capture=capture)
    # one call per capture cycle, four for the default descriptor
    session_calls = capture.vectors[-4 * len(result.patterns)::4]
    assert session_calls == [0x0003, 0x0300, 0xC000, 0xC000, 0x0300]


def test_los_at_chain_length_one_changes_every_pattern():
    result, _ = session(patterns=4, length=1, table=ONE_HOT, phases=8, entries=(1, 2, 1, 3), los=True)
    decided = first_load_decisions(result)
    assert [cycle for cycle, _, _ in result.tp_changes[:-1]] == [decided[p] + 1 for p in range(4)]
    assert [vector for _, vector in change_events(result.tp_changes)] == [2, 4, 2, 8, 0]


def test_stop_clears_the_port_and_drops_a_first_load_decided_in_the_error_cycle():
    clean, _ = session(lbist=4, patterns=1, table=ONE_HOT, phases=8)
    decided = first_load_decisions(clean)
    for error in (decided[2] - 1, decided[2], decided[2] + 1):
        stopped, _ = session(lbist=4, patterns=1, table=ONE_HOT, phases=8, abort_cycle=error)
        assert stopped.timing.error_cycle == error
        cycles = [cycle for cycle, _, _ in stopped.tp_changes[:-1]]
        assert stopped.tp_changes[-1] == (error + 1, 0, 0)
        assert (decided[2] + 1 in cycles) == (decided[2] < error)


def test_diagnosis_pattern_keeps_its_vector_through_every_pass():
    stream = cubes.uniform_cubes(2, 40, 4, 3)
    stream[0].diagnose = True
    for cube, entry in zip(stream, (4, 6)):
        cube.tp_entry = entry
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, descriptors=DESCRIPTORS,
                           tp_table=tuple(full_table(ONE_HOT)))
    encoding = build_stream(stream, config)
    result = run_session(config, encoding.bits, encoding.profiles)
    assert result.patterns[0].passes == 3
    unloads = [pulse for pulse, _, unload in result.timing.shifts if unload and unload[0] == 0]
    decided = first_load_decisions(result)
    assert decided[1] + 2 > unloads[-1]
    assert change_events(result.tp_changes) == [(decided[0] + 1, 0x10), (decided[1] + 1, 0x40),
                                                (result.timing.final_cycle - 1, 0)]
