import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cubes
from lnl_model.capture import XSourceCapture
from lnl_model.decoder import BLOCK_KINDS, HEADER
from lnl_model.ingress import STREAM_FIFO_WORDS, FillingIngress
from lnl_model.profile import DEFAULT_DESCRIPTOR, Descriptor
from lnl_model.session import SessionConfig, build_stream, run_session
from lnl_model.stall import stall_figure

STREAM_SEED, LBIST_SEED = cubes.seeds()
DESCRIPTORS = [DEFAULT_DESCRIPTOR,
               Descriptor(los=True, domain_en=0b1011, pulses=[2, 1, 3, 4]).word(),
               Descriptor(domain_en=0b0110, pulses=[1, 3, 2, 1], order=[2, 3, 0, 1], gap=3).word(),
               Descriptor(los=True).word()] + [DEFAULT_DESCRIPTOR] * 12


def phase2(cycle):
    return (cycle - 1) % 4 == 2


def first_phase2_at_or_after(cycle):
    while not phase2(cycle):
        cycle += 1
    return cycle


def session(name="uniform", patterns=4, chains=256, length=48, lbist=0, setup=4, hold=4,
            compare=(), second_length=None, capture=None):
    stream = cubes.cube_set(name, patterns, chains, length)
    if second_length:
        later = cubes.cube_set(name, patterns, chains, second_length)
        stream = stream[:patterns // 2] + later[patterns // 2:]
        stream[patterns // 2].swap = True
    for i, cube in enumerate(stream):
        cube.capture_code = i % 4
        cube.compare = i in compare
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=lbist,
                           lbist_cell=(63, 1), lbist_capture=1, setup=setup, hold=hold, descriptors=DESCRIPTORS)
    options = {"capture": capture} if capture else {}
    encoding = build_stream(stream, config, **options)
    return run_session(config, encoding.bits, encoding.profiles, **options), encoding


SESSIONS = {
    "stream": dict(),
    "lbist": dict(lbist=3, patterns=3, setup=9, hold=17),
    "compare": dict(name="cone", compare=(1, 3), chains=193, length=40),
    "swap": dict(patterns=4, second_length=24, chains=130, lbist=1, setup=64, hold=64),
    "full_size": dict(patterns=2, length=1024, compare=(0,)),
    "lbist_full_size": dict(patterns=1, length=1024, lbist=1),
}


@pytest.fixture(scope="module", params=sorted(SESSIONS))
def result(request):
    return session(**SESSIONS[request.param])[0]


def test_shifts_on_phase_two_and_whole_ticks(result):
    timing = result.timing
    pulses = [pulse for pulse, _, _ in timing.shifts]
    assert all(phase2(p) for p in pulses)
    assert len(set(pulses)) == len(pulses) == timing.shift_ticks
    assert pulses == sorted(pulses)


def test_stall_ticks_recount(result):
    timing = result.timing
    setup = result.config.setup
    hold = result.config.hold
    rises = {cycle for cycle, value in timing.scan_enable if value == 1}
    last_capture = {}
    for p, cycle, _ in timing.captures:
        last_capture[p] = max(cycle, last_capture.get(p, 0))
    eligible = first_phase2_at_or_after(1 + setup)
    stalls = 0
    previous_load = None
    for pulse, load, unload in timing.shifts:
        if previous_load is not None and previous_load[0] in last_capture and \
                previous_load[1] == result.patterns[previous_load[0]].length - 1:
            rise = last_capture[previous_load[0]] + hold
            assert rise in rises
            eligible = first_phase2_at_or_after(rise + setup)
        assert pulse >= eligible
        stalls += (pulse - eligible) // 4
        eligible = pulse + 4
        previous_load = load
    assert stalls == timing.stall_ticks


def test_no_tick_taken_when_fifo_full(result):
    timing = result.timing
    pushes = np.array([cycle for _, cycle in timing.taken_ticks])
    takes = np.array(timing.word_cycles)
    assert np.all(takes > pushes[:len(takes)])

    def count_at(cycle, pushed):
        # words in the FIFO at the start of a cycle, from the pushes and takes before it
        return pushed - np.searchsorted(takes[:pushed], cycle)

    for k, push in enumerate(pushes):
        assert count_at(push, k) < STREAM_FIFO_WORDS
        if k:
            # every tick skipped since the last taken one found the FIFO full
            for skipped in range(pushes[k - 1] + 4, push, 4):
                assert count_at(skipped, k) == STREAM_FIFO_WORDS
    ticks = [tick for tick, _ in timing.taken_ticks]
    assert ticks[0] == 1 and ticks == sorted(set(ticks))


def test_scan_enable_setup_and_hold(result):
    timing = result.timing
    setup, hold = result.config.setup, result.config.hold
    edges = timing.scan_enable
    assert edges[0] == (1, 1)
    assert [v for _, v in edges] == [1, 0] * (len(edges) // 2)
    assert all(a[0] < b[0] for a, b in zip(edges, edges[1:]))
    loads = {}
    for pulse, load, _ in timing.shifts:
        if load:
            loads[load[0]] = pulse
    by_pattern = {}
    for p, cycle, domain in timing.captures:
        by_pattern.setdefault(p, []).append((cycle, domain))
    falls = [c for c, v in edges if v == 0]
    for p, pulses in by_pattern.items():
        last_shift = loads[p]
        descriptor = result.patterns[p].descriptor
        first, last = min(pulses)[0], max(pulses)[0]
        if descriptor.los:
            assert last_shift in falls
            assert first == last_shift + 1
            assert {d for c, d in pulses if c == first} == {d for d in range(4) if descriptor.domain_en >> d & 1}
        else:
            assert last_shift + hold in falls
            assert first == last_shift + hold + setup
        assert (last + hold, 1) in edges
        next_shifts = [pulse for pulse, _, _ in timing.shifts if pulse > last]
        if next_shifts:
            assert next_shifts[0] >= last + hold + setup
        for d in range(4):
            count = sum(1 for _, dd in pulses if dd == d)
            assert count == (descriptor.pulses[d] if descriptor.domain_en >> d & 1 else 0)
    shift_cycles = {pulse for pulse, _, _ in timing.shifts}
    assert not shift_cycles & {c for _, c, _ in timing.captures}


def test_loc_pulses_consecutive_per_domain(result):
    for p, pattern in enumerate(result.patterns):
        cycles = {}
        for q, cycle, domain in result.timing.captures:
            if q == p:
                cycles.setdefault(domain, []).append(cycle)
        for domain, pulses in cycles.items():
            assert pulses == list(range(pulses[0], pulses[0] + len(pulses)))


def test_records_arrive_before_first_load(result):
    headers = [c for c, a in zip(result.timing.action_cycles, result.decoded.actions) if a.kind == HEADER]
    lbist = result.config.lbist_patterns
    for pulse, load, _ in result.timing.shifts:
        if load and load[1] == 0 and load[0] >= lbist:
            assert pulse - 2 > headers[load[0] - lbist]


def test_paper_split_bounds_the_session(result):
    # download, serialization, group loading and failed-cluster loading
    timing = result.timing
    download = 4 * len(timing.taken_ticks)
    serialization = len(set(timing.action_cycles))
    clusters = sum(a.command for a in result.decoded.actions if a.command > 0)
    shift = 4 * timing.shift_ticks
    lbist = sum(p.length * p.per_slice for p in result.patterns if not p.stream)
    assert timing.final_cycle >= max(download, serialization, clusters + lbist, shift)
    overhead = sum(2 * (result.config.setup + result.config.hold) + 40 for _ in result.patterns)
    assert timing.final_cycle <= download + serialization + clusters + lbist + shift + overhead


def test_decoder_cycles_follow_the_row_rule(result):
    """Rebuild the window from the word and action cycles and check every cycle's take."""
    timing = result.timing
    actions = result.decoded.actions
    words = np.array(timing.word_cycles)
    consumed = {}
    by_cycle = {}
    for index, cycle in enumerate(timing.action_cycles):
        by_cycle.setdefault(cycle, []).append(index)
        consumed[cycle] = consumed.get(cycle, 0) + actions[index].bits
    cycles = sorted(by_cycle)
    used = np.cumsum([consumed[c] for c in cycles])
    checked = 0
    for n, cycle in enumerate(cycles):
        if cycle > words[-1]:
            break
        window = 16 * int(np.searchsorted(words, cycle)) - (int(used[n - 1]) if n else 0)
        taken = [actions[i] for i in by_cycle[cycle]]
        if not taken[0].codeword:
            assert len(taken) == 1 and taken[0].bits <= window
            continue
        view = min(64, window)
        assert all(a.codeword for a in taken)
        assert sum(a.bits for a in taken) <= view
        assert sum(a.kind in BLOCK_KINDS for a in taken) <= 4
        assert all(not a.completes for a in taken[:-1])
        following = actions[by_cycle[cycle][-1] + 1]
        blocks = sum(a.kind in BLOCK_KINDS for a in taken)
        if not taken[-1].completes and not following.needs_room and not (
                following.kind in BLOCK_KINDS and blocks == 4):
            # the row stopped only because the next codeword ends past V
            assert sum(a.bits for a in taken) + following.bits > view
            checked += 1
    assert checked or not timing.row_cycles


def test_chan_out_follows_unload_shifts(result):
    unloads = [(pulse, u) for pulse, _, u in result.timing.shifts if u]
    assert [(c - 1, (p, j)) for c, p, j, _, _ in result.chan_out] == unloads
    assert result.timing.final_cycle == unloads[-1][0] + 2
    for p, pattern in enumerate(result.patterns):
        assert [j for _, (q, j) in unloads if q == p] == list(range(pattern.length))


def test_lbist_directed_cycles():
    result, _ = session(patterns=1, chains=256, length=8, lbist=1)
    timing = result.timing
    descriptor = Descriptor.parse(DESCRIPTORS[1])
    assert descriptor.los
    assert [pulse for pulse, _, _ in timing.shifts[:8]] == [7 + 4 * j for j in range(8)]
    # LOS launch at the last load shift, capture on the next cycles
    assert sorted(c for p, c, _ in timing.captures if p == 0) == [36, 36, 36, 37, 37, 38, 39]
    assert (35, 0) in timing.scan_enable and (39 + 4, 1) in timing.scan_enable
    assert timing.shifts[8][0] == first_phase2_at_or_after(39 + 8)


def test_loc_directed_cycles():
    result, _ = session(patterns=2, chains=64, length=8, setup=5, hold=6)
    timing = result.timing
    last_shift = [pulse for pulse, load, _ in timing.shifts if load == (0, 7)][0]
    assert [c for p, c, _ in timing.captures if p == 0] == [last_shift + 11 + i for i in range(4)]
    assert (last_shift + 6, 0) in timing.scan_enable
    assert (last_shift + 14 + 6, 1) in timing.scan_enable


def test_compare_unload_stalls_on_expect_words():
    result, _ = session(patterns=3, chains=256, length=256, compare=(1,))
    unload = [pulse for pulse, _, u in result.timing.shifts if u and u[0] == 1]
    gaps = np.diff(unload) // 4
    # 32 expect bits per shift against 16 channel bits per tick, once the bank is spent
    assert np.all(gaps[-64:] == 2)
    assert result.timing.stall_ticks >= 100


def x_session(seed, mask):
    capture = XSourceCapture([201, 77], seed=seed)
    stream = cubes.cube_set("uniform", 4, 256, 32)
    for i, cube in enumerate(stream):
        cube.compare = i % 2 == 0
        cube.mask_mode = 0 if cube.compare else 1
        cube.mask = mask
    config = SessionConfig(stream_seed=STREAM_SEED)
    encoding = build_stream(stream, config, capture=capture)
    return run_session(config, encoding.bits, encoding.profiles, capture=capture)


def test_x_hidden_by_compare_enables_and_masks():
    # mask every chain that captured an X in a first run
    first = x_session(1, 0)
    unknown = np.any([np.any(x, axis=0) for _, x in first.captured], axis=0)
    mask = sum(1 << int(c) for c in np.flatnonzero(unknown))
    assert mask >> 201 & 1 and mask >> 77 & 1
    signatures = []
    for seed in (1, 2):
        result = x_session(seed, mask)
        assert not result.x_violations and result.passed
        assert any(e != 0xFFFF for e in result.compare_enables[0])
        signatures.append(result.misr_final)
    assert signatures[0] == signatures[1]


def test_unmasked_x_is_flagged():
    capture = XSourceCapture([5])
    stream = cubes.cube_set("uniform", 2, 64, 16)
    config = SessionConfig(stream_seed=STREAM_SEED)
    encoding = build_stream(stream, config, capture=capture)
    result = run_session(config, encoding.bits, encoding.profiles, capture=capture)
    assert result.x_violations


def test_chain_length_change_unloads_alone():
    result, _ = session(**SESSIONS["swap"])
    both = [(load, unload) for _, load, unload in result.timing.shifts if load and unload]
    lengths = [p.length for p in result.patterns]
    for load, unload in both:
        assert lengths[load[0]] == lengths[unload[0]]
    alone = [u for _, load, u in result.timing.shifts if u and not load]
    changed = [p for p in range(len(lengths) - 1) if lengths[p] != lengths[p + 1]]
    assert changed and all(any(u[0] == p for u in alone) for p in changed)


def test_lbist_phase_fills_the_stream_fifo():
    # the decoder stops on a full command FIFO while the LBIST pattern loads
    result, _ = session(**SESSIONS["lbist_full_size"])
    ticks = [tick for tick, _ in result.timing.taken_ticks]
    assert ticks[-1] > len(ticks) + 500


@pytest.mark.parametrize("chains", [256, 200, 64])
def test_lbist_runs_without_stalls(chains):
    stream = cubes.uniform_cubes(1, chains, 32, seed=3, care_fraction=0.0)
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=4, lbist_cell=(9, 0))
    encoding = build_stream(stream, config)
    result = run_session(config, encoding.bits, encoding.profiles)
    assert result.timing.stall_ticks == 0
    assert result.timing.shift_ticks == 32 * 6


def test_lean_session_matches_full_session():
    stream = cubes.cube_set("cone", 2, 193, 32)
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=5, lbist_cell=(12, 1),
                           descriptors=DESCRIPTORS, lbist_capture=2)
    encoding = build_stream(stream, config)
    full = run_session(config, encoding.bits, encoding.profiles)
    lean = run_session(config, encoding.bits, encoding.profiles, keep=False)
    assert (lean.misr_final, lean.misr_lbist) == (full.misr_final, full.misr_lbist)
    assert lean.timing.final_cycle == full.timing.final_cycle
    assert lean.timing.stall_ticks == full.timing.stall_ticks
    assert lean.timing.registers == full.timing.registers


@pytest.mark.parametrize("name", ["uniform", "cone"])
def test_stall_target_and_split(name):
    result, encoding = stall_figure(name, 4)
    timing = result.timing
    assert timing.stall_ticks <= 0.20 * timing.shift_ticks
    assert timing.stream_bound_ticks + timing.decoder_bound_ticks == timing.stall_ticks
    assert timing.row_cycles >= encoding.counts["group"] + encoding.counts["failed_cluster"]

    # With the window topped up in every cycle the decoder is starved only in
    # cycle 1. The budget puts both sets well inside the decoder's rows, so
    # only the start of the session may stall.
    config = result.config
    unlimited = run_session(config, encoding.bits, encoding.profiles, ingress=FillingIngress()).timing
    assert unlimited.starved_cycles == 1 and unlimited.stream_bound_ticks <= 1
    assert unlimited.stall_ticks <= 0.01 * unlimited.shift_ticks
