"""Pipelined scan enable in the model: the start, the LOS launch commit and the stops."""

import pathlib
import sys
from collections import deque

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cases, cubes, launches
from lnl_model.decoder import CELL, HEADER, LENGTH, PATTERN_COMMAND, Action
from lnl_model.ingress import ScriptedIngress
from lnl_model.predictor import SessionPattern, fill_cycles, port_edges, predict
from lnl_model.profile import DEFAULT_DESCRIPTOR, Descriptor
from lnl_model.session import SessionConfig, build_stream, run_session

STREAM_SEED, LBIST_SEED = cubes.seeds()
LOS = Descriptor(los=True)
LOS_UNEVEN = Descriptor(los=True, domain_en=0b1011, pulses=[2, 1, 3, 4])
LOC = Descriptor()
DESCRIPTORS = [DEFAULT_DESCRIPTOR, LOS_UNEVEN.word(),
               Descriptor(domain_en=0b0110, pulses=[1, 3, 2, 1], order=[2, 3, 0, 1], gap=3).word(),
               LOS.word()] + [DEFAULT_DESCRIPTOR] * 12


def first_phase2(cycle):
    return cycle + (3 - cycle) % 4


def level_at(edges, cycle):
    value = 0
    for edge, level in edges:
        if edge <= cycle:
            value = level
    return value


def launch_pulses(timing, patterns):
    return {load[0]: pulse for pulse, load, _ in timing.shifts
            if load and patterns[load[0]].descriptor.los and load[1] == patterns[load[0]].length - 1}


def check_schedule(timing, patterns):
    """Rules that hold in every session at every pipe."""
    pipe = timing.pipe
    edges = timing.scan_enable
    assert edges[0] == (1 + pipe, 1)
    assert [v for _, v in edges] == [1, 0] * (len(edges) // 2)
    assert all(a[0] < b[0] for a, b in zip(edges, edges[1:]))
    assert timing.scan_enable_port == port_edges(edges, pipe)
    assert timing.scan_enable_port[0] == (1, 1)
    launched = launch_pulses(timing, patterns)
    assert all(level_at(edges, pulse) == (pulse not in launched.values()) for pulse, _, _ in timing.shifts)
    assert all(level_at(edges, cycle) == 0 for _, cycle, _ in timing.captures)
    if not pipe:
        assert not timing.forecasts
        return

    # a launch shifts exactly when committed in L - pipe - 1, unless a stop takes it
    limit = timing.error_cycle + 1 if timing.error_code else timing.final_cycle
    committed = {f.launch: f for f in timing.forecasts if f.committed and f.launch <= limit}
    assert sorted(launched.values()) == sorted(committed)
    for pattern, pulse in launched.items():
        forecast = committed[pulse]
        assert (forecast.pattern, forecast.commit_cycle) == (pattern, pulse - pipe - 1)
        assert (pulse, 0) in edges
    stalls = set(timing.stall_decisions)
    for forecast in timing.forecasts:
        assert forecast.committed == (forecast.records and forecast.fill is not None and forecast.fill <= pipe - 1)
        if not forecast.committed and forecast.launch - 2 < limit:
            assert forecast.launch - 2 in stalls


def stream_session(pipe, setup=4, hold=4, name="uniform", patterns=6, chains=256, length=24, lbist=0,
                   compare=(), abort_cycle=None):
    stream = cubes.cube_set(name, patterns, chains, length)
    for i, cube in enumerate(stream):
        cube.capture_code = i % 4
        cube.compare = i in compare
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=lbist,
                           lbist_cell=(63, 1), lbist_capture=3, setup=setup, hold=hold, pipe=pipe,
                           descriptors=DESCRIPTORS)
    encoding = build_stream(stream, config)
    return run_session(config, encoding.bits, encoding.profiles, abort_cycle=abort_cycle)


SESSIONS = {
    "uniform": dict(),
    "cone_compare": dict(name="cone", compare=(1, 2), chains=193, length=20),
    "lbist_topup": dict(lbist=2, patterns=3, setup=9, hold=17),
    "short_chains": dict(chains=70, length=16, setup=64, hold=5),
}


@pytest.mark.parametrize("pipe", [1, 2, 3, 4])
@pytest.mark.parametrize("name", sorted(SESSIONS))
def test_schedule_rules_at_every_pipe(name, pipe):
    result = stream_session(pipe, **SESSIONS[name])
    timing = result.timing
    check_schedule(timing, result.patterns)
    earliest = first_phase2(1 + pipe + result.config.setup)
    assert min(pulse for pulse, _, _ in timing.shifts) >= earliest
    assert min(timing.stall_decisions, default=earliest) >= earliest - 2
    assert timing.registers["STALLS"] == timing.stall_ticks
    assert timing.stream_bound_ticks + timing.decoder_bound_ticks == timing.stall_ticks


@pytest.mark.parametrize("name", sorted(SESSIONS))
def test_pipe_zero_has_no_forecast(name):
    result = stream_session(0, **SESSIONS[name])
    check_schedule(result.timing, result.patterns)
    assert result.timing.scan_enable_port == result.timing.scan_enable


# With Q = 1 the commit is the phase-0 decision itself and F = 0 asks for a
# full slot, so shifts and stalls are those of Q = 0 whenever S + 1 + U and
# S + 2 + U lead to the same first tick (U of 4, 9 and 64 here).
@pytest.mark.parametrize("name", sorted(SESSIONS))
def test_pipe_one_keeps_the_schedule_of_pipe_zero(name):
    zero = stream_session(0, **SESSIONS[name]).timing
    one = stream_session(1, **SESSIONS[name]).timing
    assert one.shifts == zero.shifts
    assert (one.stall_ticks, one.stall_decisions, one.stream_bound_ticks) == \
        (zero.stall_ticks, zero.stall_decisions, zero.stream_bound_ticks)
    assert one.captures == zero.captures
    assert (one.final_cycle, one.registers) == (zero.final_cycle, zero.registers)
    assert one.scan_enable[1:] == zero.scan_enable[1:]
    assert one.scan_enable_port[1:] == [(c - 1, v) for c, v in zero.scan_enable[1:]]


# Edges with H = U = 4 and one capture pulse per domain

LBIST_LOC_LOS = [SessionPattern(4, 1, False, False, False, LOC), SessionPattern(4, 1, False, True, False, LOS)]


@pytest.mark.parametrize("pipe,rise,first,loc_fall,los_fall,decided,capture_rise", [
    (0, 1, 7, 4, 0, -2, 4),
    (1, 2, 7, 3, -1, -2, 3),
    (2, 3, 7, 2, -2, -3, 2),
    (3, 4, 11, 1, -3, -4, 1),
    (4, 5, 11, 0, -4, -5, 0),
])
def test_edge_table(pipe, rise, first, loc_fall, los_fall, decided, capture_rise):
    timing = predict([], LBIST_LOC_LOS, 4, 4, lbist_patterns=2, pipe=pipe)
    check_schedule(timing, LBIST_LOC_LOS)
    port = timing.scan_enable_port
    assert timing.scan_enable[0] == (rise, 1) and port[0] == (1, 1)
    assert timing.shifts[0][0] == first
    k = [pulse for pulse, load, _ in timing.shifts if load == (0, 3)][0]
    launch = [pulse for pulse, load, _ in timing.shifts if load == (1, 3)][0]
    assert (k + loc_fall, 0) in port
    assert (launch + los_fall, 0) in port
    for pattern in (0, 1):
        c = max(cycle for p, cycle, _ in timing.captures if p == pattern)
        assert (c + capture_rise, 1) in port
    if pipe:
        assert [f.commit_cycle - launch for f in timing.forecasts] == [decided]
    assert timing.stall_ticks == 0


def lbist_los(pipe, patterns=3, length=8, setup=4, hold=4, per_slice=4, descriptor=LOS):
    session = [SessionPattern(length, per_slice, False, n == patterns - 1, False, descriptor) for n in range(patterns)]
    return predict([], session, setup, hold, lbist_patterns=patterns, pipe=pipe), session


def test_lbist_example_at_pipe_four():
    timing, session = lbist_los(4)
    check_schedule(timing, session)
    assert timing.scan_enable[0] == (5, 1) and timing.shifts[0][0] == 11
    takes = [(load, pulse - 2) for pulse, load, _ in timing.shifts if load]
    # inside a pattern the slice taken in n is placed in n - 7 to n - 4
    for (load, n), ready in zip(takes, timing.ready_cycles):
        if load[1] >= 2:
            assert ready == n - 3
    launched = launch_pulses(timing, session)
    for pattern, launch in launched.items():
        forecast = next(f for f in timing.forecasts if f.launch == launch)
        assert (forecast.commit_cycle, forecast.missing, forecast.fill) == (launch - 5, 0, 0)
        assert (launch - 4, 0) in timing.scan_enable_port
        assert [c for p, c, _ in timing.captures if p == pattern] == [launch + 1] * 4
        assert (launch + 1, 1) in timing.scan_enable_port and (launch + 5, 1) in timing.scan_enable
        if pattern + 1 < len(session):
            following = min(pulse for pulse, load, _ in timing.shifts if load and load[0] == pattern + 1)
            assert following == launch + 12


@pytest.mark.parametrize("pipe,missing", [(0, None), (1, 0), (2, 1)])
def test_first_pattern_just_in_time(pipe, missing):
    # with Q of 2 or less the first LBIST pattern's last slice is placed in L - 6 to L - 3
    timing, session = lbist_los(pipe)
    launch = launch_pulses(timing, session)[0]
    last_slice = session[0].length - 1
    assert timing.ready_cycles[last_slice] == launch - 2
    if missing is not None:
        forecast = timing.forecasts[0]
        assert (forecast.launch, forecast.missing, forecast.fill, forecast.committed) == (launch, missing, missing, True)


# LBIST LOS at 256 chains never stalls, and its schedule moves only with the first shift

@pytest.mark.parametrize("setup,hold", [(4, 4), (9, 17), (4, 64)])
@pytest.mark.parametrize("pipe", [0, 1, 2, 3, 4])
def test_lbist_los_never_stalls(pipe, setup, hold):
    timing, session = lbist_los(pipe, patterns=4, length=32, setup=setup, hold=hold, descriptor=LOS_UNEVEN)
    check_schedule(timing, session)
    assert timing.stall_ticks == 0
    assert all(f.committed for f in timing.forecasts)
    zero, _ = lbist_los(0, patterns=4, length=32, setup=setup, hold=hold, descriptor=LOS_UNEVEN)
    moved = first_phase2(1 + pipe + setup) - first_phase2(1 + setup)
    assert timing.final_cycle == zero.final_cycle + moved


def test_lbist_los_just_in_time_at_pipe_two():
    timing, session = lbist_los(2, patterns=4, length=32)
    first = timing.forecasts[0]
    assert (first.missing, first.fill, first.committed) == (1, 1, True)
    assert all(f.missing == 0 for f in timing.forecasts[1:])
    four, _ = lbist_los(4, patterns=4, length=32)
    assert all(f.missing == 0 for f in four.forecasts)


def test_lbist_los_session_with_topup():
    for pipe in range(5):
        stream = cubes.uniform_cubes(1, 256, 32, seed=3, care_fraction=0.0)
        config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=4, lbist_cell=(9, 0),
                               lbist_capture=3, descriptors=DESCRIPTORS, pipe=pipe)
        encoding = build_stream(stream, config)
        result = run_session(config, encoding.bits, encoding.profiles)
        check_schedule(result.timing, result.patterns)
        assert not [s for s in result.timing.stall_decisions if s < result.timing.shifts[32 * 4][0]]


# The fill count

def test_fill_cycles():
    assert fill_cycles(0, False, deque(), 0) == 0
    assert fill_cycles(3, True, deque(), 0) == 3
    assert fill_cycles(2, False, deque([4]), 3) is None
    assert fill_cycles(2, False, deque([4, 1]), 3) == 2
    assert fill_cycles(1, False, deque([PATTERN_COMMAND]), 0) is None
    assert fill_cycles(1, False, deque([PATTERN_COMMAND, 1]), 0) == 2


def test_pattern_command_heads_the_fifo_at_c():
    """A chain-length-1 LOS pattern whose header is taken in C - 2. Its pattern
    command heads the FIFO in C and its cluster's command comes a cycle later,
    so the entries give no cluster, and the launch waits a tick."""
    head = Action(HEADER, 32, PATTERN_COMMAND, record=1)
    actions = [head, Action(CELL, 5), Action(LENGTH, 7, 1)]
    session = [SessionPattern(1, 1, False, True, True, LOS)]
    timing = predict(actions, session, 4, 4, ingress=ScriptedIngress({4: 32, 5: 12}), pipe=3)
    check_schedule(timing, session)
    assert timing.action_cycles == [5, 6, 6]
    first, second = timing.forecasts
    assert (first.commit_cycle, first.launch, first.missing, first.fill) == (7, 11, 1, None)
    assert first.head_pattern and first.records and not first.committed
    assert (second.commit_cycle, second.missing, second.committed) == (11, 0, True)
    assert timing.ready_cycles == [9]
    assert timing.stall_decisions == [9] and timing.shifts[0][0] == 15


# Named corners of the stream phase

NAMED = {**launches.named_corners(), **launches.named_pattern_heads()}


@pytest.mark.parametrize("name", sorted(NAMED))
def test_named_corner_is_reached(name):
    corner = NAMED[name]
    result = launches.case_result(corner["args"])
    timing = result.timing
    assert timing.pipe == corner["pipe"] and timing.error_code == 0
    assert result.passed and not result.x_violations
    check_schedule(timing, result.patterns)
    forecast = launches.find_forecast(result, corner)
    assert forecast is not None, f"{name} no longer reaches its corner"
    launch = launches.launch_pulse(result, corner["pattern"])
    if "row" in corner:
        late = launches.expected_late(corner["pipe"], corner["row"])
        assert launch == forecast.launch + late
        assert forecast.committed == (late == 0)
    else:
        # the pattern command heads the FIFO, and its cluster's command is not there yet
        assert result.patterns[corner["pattern"]].length == 1
        assert (forecast.missing, forecast.fill, forecast.records) == (result.patterns[0].per_slice, None, True)
        assert launch > forecast.launch and forecast.launch - 2 in timing.stall_decisions


def test_named_corner_case_files(tmp_path):
    cases.main(["named", "los_pipe4_ready_two_after_c", "--out", str(tmp_path)])
    events = [line.split() for line in (tmp_path / "events.txt").read_text().splitlines()]
    flops = [(int(e[1]), int(e[2])) for e in events if e[0] == "se"]
    port = [(int(e[1]), int(e[2])) for e in events if e[0] == "se_port"]
    assert port == port_edges(flops, 4) and flops[0] == (5, 1)
    config = [line.split() for line in (tmp_path / "config.txt").read_text().splitlines()]
    assert ["write", "009", f"{4 << 16 | 4 << 8 | 4:08x}"] in config


# Stops near an LOS launch, with an uneven LOS burst so that L + 2 has pulses

STOP_SESSION = [SessionPattern(4, 4, False, False, False, LOS_UNEVEN), SessionPattern(4, 4, False, True, False, LOC)]


def stopped(pipe, hold, error_cycle):
    return predict([], STOP_SESSION, 4, hold, lbist_patterns=2, pipe=pipe, abort_cycle=error_cycle)


@pytest.mark.parametrize("hold", [4, 7])
@pytest.mark.parametrize("pipe", [0, 1, 2, 3, 4])
def test_stop_near_the_launch(pipe, hold):
    clean = stopped(pipe, hold, None)
    launch = launch_pulses(clean, STOP_SESSION)[0]
    k0 = launch - 4
    for error in range(launch - max(pipe + 1, 1), launch + 2):
        timing = stopped(pipe, hold, error)
        check_schedule(timing, STOP_SESSION)
        assert timing.error_cycle == error
        pulses = sorted({p for p, _, _ in timing.shifts} | {c for _, c, _ in timing.captures})
        after = [p for p in pulses if p > k0]
        if error <= launch - 2:
            assert after == []
            gates = max(launch, error + 2, k0 + hold) + 1
        elif error == launch - 1:
            assert after == [launch]
            gates = launch + hold + 1
        elif error == launch:
            assert after == [launch, launch + 1]
            gates = launch + hold + 2
        else:
            assert after == [launch, launch + 1, launch + 2]
            gates = launch + 2 + hold + 1
        assert timing.scan_enable[-1] == (launch, 0)
        assert timing.gates_open == gates
        assert timing.registers["SHIFTS"] == (3 if error <= launch - 2 else 4)
        assert timing.registers["STALLS"] == 0


@pytest.mark.parametrize("hold", [4, 9])
@pytest.mark.parametrize("pipe", [0, 1, 2, 3, 4])
def test_stop_in_a_shift_run(pipe, hold):
    # case A: scan_enable high in e + 1, falls at max(e + 2, k + H - Q)
    clean = stopped(pipe, hold, None)
    k = clean.shifts[1][0]
    timing = stopped(pipe, hold, k + 1)
    check_schedule(timing, STOP_SESSION)
    assert timing.last_shift == k
    low = max(k + 3 + pipe, k + hold)
    assert timing.scan_enable == [(1 + pipe, 1), (low, 0)]
    assert timing.scan_enable_port[-1] == (max(k + 3, k + hold - pipe), 0)
    assert timing.gates_open == low + 1


@pytest.mark.parametrize("pipe,tail", [(4, [(4, 1), (5, 0)]), (3, [(-7, 0)]), (0, [(-7, 0)])])
def test_stop_after_a_rise_on_the_port(pipe, tail):
    # H = Q = 4 puts the rise after the last capture pulse c on the port in c
    loc = [SessionPattern(4, 1, False, False, False, LOC), SessionPattern(4, 1, False, True, False, LOC)]
    clean = predict([], loc, 4, 4, lbist_patterns=2, pipe=pipe)
    c = max(cycle for p, cycle, _ in clean.captures if p == 0)
    timing = predict([], loc, 4, 4, lbist_patterns=2, pipe=pipe, abort_cycle=c - 1)
    assert timing.last_capture == c
    assert timing.scan_enable[-len(tail):] == [(c + offset, value) for offset, value in tail]
    assert timing.gates_open == max(timing.scan_enable[-1][0], c + 4) + 1


def test_stop_while_the_launch_is_not_committed():
    corner = launches.named_corners()["los_pipe4_ready_two_after_c"]
    clean = launches.case_result(corner["args"])
    forecast = launches.find_forecast(clean, corner)
    assert not forecast.committed
    args = cases.case_parser().parse_args(corner["args"] + ["--out", ""])
    _, config, encoding, capture = cases.make_session(args)
    for error in range(forecast.commit_cycle, forecast.commit_cycle + 4):
        result = run_session(config, encoding.bits, encoding.profiles, capture=capture, report_errors=True,
                             abort_cycle=error)
        timing = result.timing
        check_schedule(timing, result.patterns)
        k = max([p for p, _, _ in timing.shifts] + [c for _, c, _ in timing.captures])
        low = max(error + 2 + 4, k + config.hold)
        assert timing.scan_enable[-1] == (low, 0)
        assert timing.scan_enable_port[-1] == (low - 4, 0)
        assert timing.gates_open == max(low, error + 2, k + config.hold) + 1
