"""Decode rows, window edges, command room and the command pipeline, worked out by hand.

With FillingIngress the window is empty in cycle 1 and holds 128 bits from
cycle 2 on, so V is 64 in every later cycle.
"""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model.decoder import (BLOCK, CELL, CONTINUATION, FAIL_CELL, HEADER, LAST_BLOCK, LENGTH,
                               PATTERN_COMMAND, Action)
from lnl_model import ingress as ingresses
from lnl_model.ingress import FillingIngress, ScriptedIngress
from lnl_model.predictor import SessionPattern, predict
from lnl_model.profile import Descriptor

HEAD = Action(HEADER, 32, PATTERN_COMMAND, record=1)


def cell(bits):
    return Action(CELL, bits)


def length(bits, clusters):
    return Action(LENGTH, bits, clusters)


def fail(bits):
    return Action(FAIL_CELL, bits)


def block(bits):
    return Action(BLOCK, bits)


def last_block(bits):
    return Action(LAST_BLOCK, bits, 1)


def stream_pattern(chain_length, last=True):
    return SessionPattern(chain_length, 1, False, last, True, Descriptor())


def lbist_pattern(chain_length, last=False):
    return SessionPattern(chain_length, 1, False, last, False, Descriptor())


def run(actions, patterns, ingress=None, lbist=0, **options):
    return predict(actions, patterns, 4, 4, ingress=ingress or FillingIngress(), lbist_patterns=lbist, **options)


# Row shapes

def test_group_then_full_width_failed_cluster():
    actions = [HEAD, cell(5), length(7, 2),
               fail(6), block(4), block(4), block(4), block(4),
               block(4), block(4), block(4), last_block(4),
               cell(5), length(7, 1)]
    timing = run(actions, [stream_pattern(4)])
    assert timing.action_cycles == [2, 3, 3, 4, 4, 4, 4, 4, 5, 5, 5, 5, 6, 6]
    assert timing.row_cycles == 4
    assert timing.starved_cycles == 1


@pytest.mark.parametrize("width_blocks", [1, 3, 4])
def test_short_failed_cluster_in_one_row(width_blocks):
    actions = [HEAD, fail(6)] + [block(4)] * (width_blocks - 1) + [last_block(4), cell(5), length(7, 1)]
    timing = run(actions, [stream_pattern(2)])
    assert timing.action_cycles == [2] + [3] * (width_blocks + 1) + [4, 4]


def test_block_state_takes_four_blocks():
    actions = [HEAD, fail(60), block(4)] + [block(4)] * 6 + [last_block(4), cell(5), length(7, 1)]
    timing = run(actions, [stream_pattern(2)])
    assert timing.action_cycles == [2, 3, 3, 4, 4, 4, 4, 5, 5, 5, 6, 6]


def test_raw_blocks_end_at_the_view_edge():
    actions = [HEAD, fail(16)] + [block(24)] * 6 + [block(16), last_block(16), cell(5), length(7, 3)]
    timing = run(actions, [stream_pattern(4)])
    assert timing.action_cycles == [2, 3, 3, 3, 4, 4, 5, 5, 5, 6, 7, 7]


def test_continuation_takes_a_cycle_of_its_own():
    actions = [HEAD, cell(5), length(7, 2),
               Action(HEADER, 32, PATTERN_COMMAND, record=1), Action(CONTINUATION, 0, 2),
               cell(5), length(7, 2)]
    patterns = [stream_pattern(2, last=False), stream_pattern(4)]
    timing = run(actions, patterns)
    assert timing.action_cycles == [2, 3, 3, 4, 5, 6, 6]


# Window edge

def test_length_waits_for_its_last_bit():
    ingress = ScriptedIngress({1: 32, 3: 11, 5: 1})
    timing = run([HEAD, cell(5), length(7, 1)], [stream_pattern(1)], ingress=ingress)
    # cycle 4 sees 11 bits, cycle 5 the 6 left, cycle 6 exactly 7
    assert timing.action_cycles == [2, 4, 6]
    assert ingress.log["window_counts"][:6] == [0, 32, 0, 11, 6, 7]
    assert timing.starved_cycles == 3


def test_row_ending_exactly_at_the_window_count():
    ingress = ScriptedIngress({1: 32, 3: 12})
    timing = run([HEAD, cell(5), length(7, 1)], [stream_pattern(1)], ingress=ingress)
    assert timing.action_cycles == [2, 4, 4]


def test_raw_read_needs_all_its_bits():
    ingress = ScriptedIngress({1: 31, 2: 1, 3: 12})
    timing = run([HEAD, cell(5), length(7, 1)], [stream_pattern(1)], ingress=ingress)
    assert timing.action_cycles == [3, 4, 4]


@pytest.mark.parametrize("window,fifo,words", [
    (0, 10, 4), (64, 10, 4), (65, 10, 3), (80, 10, 3), (81, 10, 2), (96, 10, 2),
    (97, 10, 1), (112, 10, 1), (113, 10, 0), (128, 10, 0), (0, 2, 2), (0, 0, 0)])
def test_tester_window_refill(window, fifo, words):
    ingress = ingresses.TesterIngress(stream_words=100)
    ingress.fifo = fifo
    assert ingress.cycle(5, 0, window) == (words, None)
    assert ingress.fifo == fifo - words


@pytest.mark.parametrize("fifo,taken", [(0, True), (127, True), (128, False)])
def test_tester_tick_taken_below_128_words(fifo, taken):
    ingress = ingresses.TesterIngress(stream_words=100)
    ingress.fifo = fifo
    moved, _ = ingress.cycle(7, 2, 128)
    assert moved == 0
    assert ingress.fifo == fifo + taken
    assert ingress.log["taken_ticks"] == ([(2, 7)] if taken else [])


def test_tester_first_word():
    ingress = ingresses.TesterIngress(stream_words=1)
    window = 0
    for cycle in range(1, 6):
        moved, _ = ingress.cycle(cycle, (cycle - 1) % 4, window)
        window += 16 * moved
    # sampled in tick 1, written in cycle 3, in the window from cycle 5
    assert ingress.log == {"taken_ticks": [(1, 3)], "word_cycles": [4]}
    assert window == 16


# Command room and the command pipeline

def test_first_cluster_waits_for_the_command_pipeline():
    timing = run([HEAD, cell(5), length(7, 1)], [stream_pattern(1)])
    # pattern command in the FIFO from cycle 4, group command from cycle 5,
    # slot full from cycle 6, so the tick decided in cycle 5 stalls
    assert timing.action_cycles == [2, 3, 3]
    assert [pulse for pulse, _, _ in timing.shifts] == [11, 31]
    assert [c for _, c, _ in timing.captures] == [19, 20, 21, 22]
    assert timing.scan_enable == [(1, 1), (15, 0), (26, 1), (35, 0)]
    assert (timing.stall_ticks, timing.shift_ticks) == (1, 2)
    assert (timing.final_cycle, timing.done_cycle, timing.gates_open) == (33, 34, 36)
    assert timing.registers == dict(STALLS=1, SHIFTS=2, PATTERNS=1, CYCLES=33)


def room_actions(groups):
    actions = [HEAD]
    for _ in range(groups):
        actions += [cell(5), length(7, 1)]
    return actions


def test_room_stops_the_row_between_cell_and_length():
    # One LBIST pattern of 32 slices keeps the assembler off the command FIFO
    # until its pattern command is popped at the end of cycle 126.
    actions = room_actions(70)
    timing = run(actions, [lbist_pattern(32), stream_pattern(70)], lbist=1)
    cycles = timing.action_cycles
    cell_cycles = cycles[1::2]
    length_cycles = cycles[2::2]
    assert cycles[0] == 2
    assert cell_cycles[:63] == list(range(3, 66))
    assert length_cycles[:63] == list(range(3, 66))
    # group 64: FIFO 63 plus one in flight in cycle 66
    assert (cell_cycles[63], length_cycles[63]) == (66, 127)
    assert (cell_cycles[64], length_cycles[64]) == (128, 128)
    assert (cell_cycles[65], length_cycles[65]) == (129, 131)
    assert cell_cycles[66] == 132
    assert timing.starved_cycles == 1


def test_invalid_length_waits_for_room():
    actions = room_actions(63) + [cell(5), Action(LENGTH, 3, error=1, invalid=True)]
    patterns = [lbist_pattern(32), stream_pattern(70)]
    timing = run(actions, patterns, lbist=1)
    assert timing.action_cycles[-1] == 66
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (1, 127, 128)


# Invalid codewords

def invalid(kind, bits=3):
    return Action(kind, bits, error=1, invalid=True)


@pytest.mark.parametrize("before,kind,cycles,detect", [
    ([], CELL, [2], 3),
    ([cell(5)], LENGTH, [2, 3], 3),
    ([fail(6)], BLOCK, [2, 3], 3),
    ([fail(6), block(4)], BLOCK, [2, 3, 3], 3),
    ([fail(6), block(4), block(4)], BLOCK, [2, 3, 3, 3], 3),
    ([fail(6), block(4), block(4), block(4)], BLOCK, [2, 3, 3, 3, 3], 3),
    ([fail(6), block(4), block(4), block(4), block(4)], BLOCK, [2, 3, 3, 3, 3, 3], 4),
    ([cell(5), length(7, 1)], CELL, [2, 3, 3], 4),
])
def test_invalid_codeword_slot(before, kind, cycles, detect):
    timing = run([HEAD] + before + [invalid(kind)], [stream_pattern(8)])
    assert timing.action_cycles == cycles
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (1, detect, detect + 1)
    assert timing.done_cycle == detect + 3
    assert timing.registers["CYCLES"] == detect + 1
    assert timing.registers["SHIFTS"] == 0


def test_invalid_codeword_seen_once_enough_bits_arrive():
    ingress = ScriptedIngress({1: 32, 3: 6, 6: 2})
    timing = run([HEAD, cell(5), invalid(LENGTH)], [stream_pattern(8)], ingress=ingress)
    # one bit after the Cell in cycle 4, one in cycle 5 and 6, three in cycle 7
    assert timing.action_cycles == [2, 4]
    assert (timing.error_code, timing.detect_cycle, timing.error_cycle) == (1, 7, 8)
    assert timing.starved_cycles == 4
