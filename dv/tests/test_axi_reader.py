"""In-field stream reader: bursts, prefetch, delivery points, bus errors, underrun and draining."""

import random
import sys

import pytest

from dv import sim

ROOT = sim.ROOT
sys.path.insert(0, str(ROOT / "dv" / "unit" / "axi_reader"))

import reader_cases as rc  # noqa: E402
from reader_cases import Scenario, Session  # noqa: E402

SOURCES = [
    "rtl/lnl_pkg.sv",
    "rtl/lnl_session_if.sv",
    "rtl/lnl_word_if.sv",
    "rtl/lnl_storage.sv",
    "rtl/lnl_fifo.sv",
    "rtl/lnl_axi_reader.sv",
    "rtl/chk/lnl_axi_reader_chk.sv",
    "dv/unit/axi_reader/tb_axi_reader.sv",
]

CASES = sim.BUILD_ROOT / "axi_reader_cases"

FAST = dict(latency_min=1, latency_max=4, gap_percent=0, ready_percent=100)
SLOW = dict(latency_min=20, latency_max=40, gap_percent=30, ready_percent=40)


@pytest.fixture(scope="module")
def binary():
    return sim.build("axi_reader_unit", "tb_axi_reader", [str(ROOT / s) for s in SOURCES],
                     extra=["--timescale", "1ns/1ps"])


def simulate(binary, scenario, name, seed=1):
    scn_path, desire_path = scenario.write(CASES, name)
    log = CASES / f"{name}.log"
    sim.run(binary, [f"+scenario={scn_path}", f"+desire={desire_path}", f"+log={log}"],
            seed=seed)
    model = rc.check(scenario, log)
    assert not model.errors, "\n".join(model.errors)
    return model


def steady_desire(cycles, every=4, amount=16):
    return [amount if i % every == 0 else 0 for i in range(cycles)]


def test_clean_stream_delivers_every_word(binary):
    desire = steady_desire(4000, every=2, amount=12)
    session = Session(start=10, finish=3000, base=0x12_3456_7000, words=150, burst_len=16,
                      outstanding=4, period=8, delay=80, **FAST)
    model = simulate(binary, Scenario([session], 3100, desire=desire), "clean")
    record = model.sessions[0]
    assert record["first_request"] == record["start"] + 1
    assert len(record["moves"]) == 150
    ideal = rc.ideal_moves(session, desire, 3000)
    assert [m - record["start"] for m in record["moves"]] == ideal[:150]
    # After the last word the decoder keeps asking, so the session ends in an underrun
    assert record["error"] is not None and record["error"][1] == rc.ERR_UNDERRUN
    assert record["error"][0] > record["moves"][-1]


@pytest.mark.parametrize("seed", [11, 12, 13, 14])
def test_random_configurations(binary, seed):
    rng = random.Random(seed)
    sessions = []
    start = 10
    for _ in range(3):
        words = rng.randint(1, 300)
        period = rng.randint(4, 20)
        session = Session(start=start, base=rng.randrange(0, 1 << 37) * 8, words=words,
                          burst_len=rng.randint(1, rc.BURST_MAX), outstanding=rng.randint(1, 8),
                          period=period, delay=rng.randint(60, 200),
                          drain=rng.randint(0, 200), latency_min=rng.randint(1, 6),
                          latency_max=rng.randint(6, 20), gap_percent=rng.randint(0, 20),
                          ready_percent=rng.randint(50, 100))
        session.finish = start + session.delay + words * period // 2 + rng.randint(0, 400)
        sessions.append(session)
        start = session.finish + rng.randint(2, 60)
    desire = rc.random_desire(rng, 6000, busy=0.3, top=40)
    model = simulate(binary, Scenario(sessions, start + 400, desire=desire), f"random{seed}",
                     seed=seed)
    assert sum(len(r["moves"]) for r in model.sessions) > 0


def test_page_split_and_high_address(binary):
    desire = steady_desire(3000, every=2, amount=20)
    session = Session(start=10, finish=2500, base=0xFF_FFFF_EF88, words=200, burst_len=12,
                      outstanding=8, period=6, delay=60, **FAST)
    model = simulate(binary, Scenario([session], 2600, desire=desire), "page_split")
    assert len(model.sessions[0]["moves"]) == 200
    assert model.sessions[0]["requests"] > 200 // 12 + 1


@pytest.mark.parametrize("burst_len,outstanding", [(1, 8), (16, 1), (5, 3), (16, 8), (8, 8)])
def test_outstanding_and_room_limits(binary, burst_len, outstanding):
    desire = steady_desire(3000, every=1, amount=64)
    session = Session(start=10, finish=2000, base=0x40_0000, words=400, burst_len=burst_len,
                      outstanding=outstanding, period=2, delay=200, latency_min=12,
                      latency_max=20, gap_percent=5, ready_percent=100)
    model = simulate(binary, Scenario([session], 2100, desire=desire),
                     f"limits_{burst_len}_{outstanding}")
    record = model.sessions[0]
    assert record["max_open"] == min(outstanding, rc.PREFETCH_DEPTH // burst_len)


def bus_error_case(binary, name, fault_word, kind, latency, seed=1, words=120):
    desire = steady_desire(3000, every=3, amount=24)
    session = Session(start=10, finish=2500, base=0x8000_0000, words=words, burst_len=8,
                      outstanding=4, period=10, delay=150, **latency)
    faults = [(session.base + 8 * fault_word, kind, 0)]
    model = simulate(binary, Scenario([session], 2600, faults=faults, desire=desire), name,
                     seed=seed)
    record = model.sessions[0]
    ideal = rc.ideal_moves(session, desire, 2500)
    return record, ideal, session


@pytest.mark.parametrize("kind", ["slverr", "decerr", "early", "missing"])
def test_bus_error_same_cycle_under_two_latencies(binary, kind):
    # Word 23 is the last beat of the third burst of eight, where rlast is due,
    # and word 20 sits inside that burst
    fault_word = 20 if kind == "early" else 23
    fast, ideal, session = bus_error_case(binary, f"bus_{kind}_fast", fault_word, kind, FAST)
    slow, _, _ = bus_error_case(binary, f"bus_{kind}_slow", fault_word, kind, SLOW, seed=2)
    # Detected at the bad word's delivery point, seen one cycle later
    assert fast["detected"] == (fast["start"] + ideal[fault_word], rc.ERR_BUS)
    assert fast["error"] == (fast["start"] + ideal[fault_word] + 1, rc.ERR_BUS)
    assert (fast["end"], fast["end_code"]) == fast["error"]
    assert slow["error"][1] == rc.ERR_BUS
    assert slow["error"][0] - slow["start"] == fast["error"][0] - fast["start"]
    assert fast["delivered"] == fault_word


def test_early_rlast_mid_burst(binary):
    record, ideal, _ = bus_error_case(binary, "early_mid", 13, "early", FAST)
    assert record["error"] == (record["start"] + ideal[13] + 1, rc.ERR_BUS)


def test_exokay_is_good(binary):
    record, ideal, session = bus_error_case(binary, "exokay", 7, "exokay", FAST, words=40)
    assert len(record["moves"]) == 40
    assert record["error"][1] == rc.ERR_UNDERRUN


def bus_error_seen(model):
    """BUS_ERROR in the last cycle of the run."""
    return model.ev["STATUS"][-1][2]


# At P = 1 with a window that takes 64 bits every cycle, the cycle after a
# stream error holds a needed delivery point, with the bad word still at the
# head, the stalled word just arrived, or the decoder starved again
STREAM_ERROR_WORD = 60


@pytest.mark.parametrize("kind", ["bus", "underrun_point", "underrun_end"])
def test_stream_error_seen_one_cycle_later(binary, kind):
    desire = [64] * 3000
    words = STREAM_ERROR_WORD if kind == "underrun_end" else 300
    session = Session(start=10, finish=1500, base=0x40_0000, words=words, burst_len=16,
                      outstanding=8, period=1, delay=100, drain=100, **FAST)
    bad_addr = session.base + 8 * STREAM_ERROR_WORD
    faults = {"bus": [(bad_addr, "slverr", 0)],
              "underrun_point": [(bad_addr, "stall", 12)],
              "underrun_end": []}[kind]
    model = simulate(binary, Scenario([session], 1600, faults=faults, desire=desire),
                     f"registered_{kind}")
    record = model.sessions[0]
    ideal = rc.ideal_moves(session, desire, 1500)
    code = rc.ERR_BUS if kind == "bus" else rc.ERR_UNDERRUN
    if kind == "underrun_end":
        # The last word's 64 bits feed the decoder for one more cycle
        detected = record["start"] + ideal[words - 1] + 2
    else:
        detected = record["start"] + ideal[STREAM_ERROR_WORD]
    assert record["detected"] == (detected, code)
    assert record["error"] == (detected + 1, code)
    assert (record["end"], record["end_code"]) == (detected + 1, code)
    assert record["delivered"] == STREAM_ERROR_WORD
    assert record["moves"][-1] < detected
    if kind == "underrun_point":
        returned = [beat[0] for beat in model.ev["R"] if beat[4] == rc.word_data(bad_addr)]
        assert returned == [detected]
    assert bus_error_seen(model) == (bad_addr if kind == "bus" else 0)


# The first session ends in a bus error on its word 3, which sets BUS_ERROR.
# The second meets a decode error, an abort or its final compare around the
# delivery point of its word 20, where that word is bad, missing or good.
FIRST_BAD_WORD = 3
SECOND_WORD = 20
SECOND_START = 700


def second_session_case(binary, name, word, decode_lead=None, finish_lead=None, abort=0):
    desire = steady_desire(3000, every=3, amount=24)
    first = Session(start=10, finish=600, base=0x1_0000, words=100, burst_len=8,
                    outstanding=4, period=10, delay=60, **FAST)
    second = Session(start=SECOND_START, finish=1900, base=0x2_0000, words=100, burst_len=8,
                     outstanding=4, period=10, delay=60, **FAST)
    point = SECOND_START + rc.ideal_moves(second, desire, 1500)[SECOND_WORD]
    if decode_lead is not None:
        second.decode = point - decode_lead
    if finish_lead is not None:
        second.finish = point - finish_lead
        second.abort = abort
    faults = [(first.base + 8 * FIRST_BAD_WORD, "slverr", 0)]
    addr = second.base + 8 * SECOND_WORD
    if word == "bad":
        faults.append((addr, "slverr", 0))
    elif word == "missing":
        faults.append((addr, "stall", 100000))
    model = simulate(binary, Scenario([first, second], 2000, faults=faults, desire=desire),
                     name)
    first_record, record = model.sessions
    assert first_record["end_code"] == rc.ERR_BUS
    assert record["start"] == SECOND_START
    return model, record, point


@pytest.mark.parametrize("word", ["bad", "missing", "good"])
def test_decode_error_wins_in_its_detection_cycle(binary, word):
    # Both errors have the error cycle point + 1. The reader still raises its
    # own, and BUS_ERROR keeps the first session's address.
    model, record, point = second_session_case(binary, f"decode_same_{word}", word,
                                               decode_lead=0)
    assert (record["end"], record["end_code"]) == (point + 1, rc.ERR_FRAMING)
    stream = {"bad": (point + 1, rc.ERR_BUS), "missing": (point + 1, rc.ERR_UNDERRUN),
              "good": None}[word]
    assert record["error"] == stream
    assert record["delivered"] == SECOND_WORD + int(word == "good")
    assert bus_error_seen(model) == 0x1_0000 + 8 * FIRST_BAD_WORD


def test_decode_error_leaves_next_point_unneeded(binary):
    # A decode error detected one cycle before the point ends the session at
    # the point with the same status, whatever the word there
    outcomes = set()
    for word in ("bad", "missing", "good"):
        model, record, point = second_session_case(binary, f"decode_before_{word}", word,
                                                   decode_lead=1)
        assert record["error"] is None
        assert point not in record["moves"]
        outcomes.add((record["end"] - point, record["end_code"], record["delivered"],
                      bus_error_seen(model)))
    assert outcomes == {(0, rc.ERR_FRAMING, SECOND_WORD, 0x1_0000 + 8 * FIRST_BAD_WORD)}


@pytest.mark.parametrize("how,lead,abort,code", [
    ("abort_same_cycle", 0, 1, rc.ERR_ABORT),
    ("final_same_cycle", 0, 0, rc.ERR_NONE),
    ("abort_next_cycle", -1, 1, rc.ERR_BUS),
])
def test_bus_error_against_abort_and_final_compare(binary, how, lead, abort, code):
    # An abort or final compare in the detection cycle comes first and keeps
    # BUS_ERROR; an abort in the bus error's own error cycle loses to it
    model, record, point = second_session_case(binary, f"bus_{how}", "bad", finish_lead=lead,
                                               abort=abort)
    assert (record["end"], record["end_code"]) == (point - lead, code)
    assert record["error"] == (point + 1, rc.ERR_BUS)
    expected = 0x2_0000 + 8 * SECOND_WORD if code == rc.ERR_BUS else 0x1_0000 + 8 * FIRST_BAD_WORD
    assert bus_error_seen(model) == expected


def test_bad_word_never_needed(binary):
    desire = steady_desire(3000, every=3, amount=24)
    session = Session(start=10, finish=350, base=0x2000, words=200, burst_len=16,
                      outstanding=2, period=10, delay=100, **FAST)
    faults = [(session.base + 8 * 30, "slverr", 0)]
    model = simulate(binary, Scenario([session], 1200, faults=faults, desire=desire),
                     "never_needed")
    record = model.sessions[0]
    assert record["error"] is None
    assert 0 < len(record["moves"]) < 30


def test_partial_burst_then_nothing(binary):
    desire = steady_desire(3000, every=3, amount=24)
    session = Session(start=10, finish=2500, base=0x3000, words=100, burst_len=16,
                      outstanding=4, period=10, delay=100, drain=300, **FAST)
    faults = [(session.base + 8 * 37, "stall", 100000)]
    model = simulate(binary, Scenario([session], 2600, faults=faults, desire=desire),
                     "partial")
    record = model.sessions[0]
    ideal = rc.ideal_moves(session, desire, 2500)
    assert record["error"] == (record["start"] + ideal[37] + 1, rc.ERR_UNDERRUN)
    assert record["delivered"] == 37


def test_slow_memory_underrun_at_first_point(binary):
    desire = steady_desire(1000, every=3, amount=24)
    session = Session(start=10, finish=900, base=0x5000, words=50, burst_len=16,
                      outstanding=2, period=10, delay=5, latency_min=30, latency_max=30,
                      gap_percent=0, ready_percent=100)
    model = simulate(binary, Scenario([session], 1000, desire=desire), "slow_first")
    record = model.sessions[0]
    assert record["error"] == (record["start"] + 5 + 1, rc.ERR_UNDERRUN)


def test_underrun_after_last_word(binary):
    desire = steady_desire(2000, every=2, amount=30)
    session = Session(start=10, finish=1800, base=0x6000, words=10, burst_len=4,
                      outstanding=2, period=5, delay=40, **FAST)
    model = simulate(binary, Scenario([session], 1900, desire=desire), "end_underrun")
    record = model.sessions[0]
    assert len(record["moves"]) == 10
    assert record["error"][1] == rc.ERR_UNDERRUN
    assert record["error"][0] > record["moves"][-1]


def test_empty_stream(binary):
    desire = [0] * 30 + [8] * 100
    session = Session(start=10, finish=500, base=0x6000, words=0, **FAST)
    model = simulate(binary, Scenario([session], 600, desire=desire), "empty")
    record = model.sessions[0]
    assert record["requests"] == 0
    assert record["error"] == (record["start"] + 30 + 1, rc.ERR_UNDERRUN)


def test_lbist_only_requests_nothing(binary):
    lbist = Session(start=10, finish=400, base=0x7000, words=100, lbist_only=1, **FAST)
    stream = Session(start=420, finish=1500, base=0x7000, words=40, period=10, delay=60,
                     **FAST)
    model = simulate(binary, Scenario([lbist, stream], 1600,
                                      desire=[0] + [16] * 1999), "lbist_only")
    assert model.sessions[0]["requests"] == 0
    assert model.sessions[0]["error"] is None
    assert len(model.sessions[1]["moves"]) == 40


def test_drain_ends_by_return(binary):
    desire = steady_desire(2000, every=3, amount=24)
    first = Session(start=10, finish=100, abort=1, base=0x9000, words=200, burst_len=16,
                    outstanding=4, period=10, delay=300, drain=1000, latency_min=150,
                    latency_max=170, gap_percent=10, ready_percent=100)
    second = Session(start=130, finish=1500, base=0x9000, words=60, burst_len=16,
                     outstanding=4, period=10, delay=100, drain=1000, **FAST)
    model = simulate(binary, Scenario([first, second], 1600, desire=desire), "drain_return")
    drains = model.ev["DRAIN"]
    assert drains and drains[0][1] == 1
    # Every beat came back before the limit, so the retry holds all its words
    assert model.sessions[1]["start"] - model.sessions[0]["end"] < 1000
    assert len(model.sessions[1]["moves"]) == 60


def test_stale_beats_after_abort_and_retry(binary):
    desire = steady_desire(3000, every=3, amount=24)
    first = Session(start=10, finish=60, abort=1, base=0xA000, words=200, burst_len=16,
                    outstanding=4, period=10, delay=100, drain=20, latency_min=150,
                    latency_max=200, gap_percent=0, ready_percent=100)
    second = Session(start=70, finish=2000, base=0xA000, words=100, burst_len=8,
                     outstanding=4, period=12, delay=300, drain=100, latency_min=2,
                     latency_max=6, gap_percent=0, ready_percent=100)
    model = simulate(binary, Scenario([first, second], 2200, desire=desire), "stale")
    assert model.sessions[1]["stale"] > 0
    assert len(model.sessions[1]["moves"]) == 100


def test_reset_mid_traffic(binary):
    desire = steady_desire(3000, every=3, amount=24)
    first = Session(start=10, finish=2000, base=0xB000, words=300, burst_len=16,
                    outstanding=4, period=10, delay=60, latency_min=10, latency_max=30,
                    gap_percent=10, ready_percent=60)
    # The retry starts in the first cycle after reset ends
    second = Session(start=208, finish=2000, base=0xB000, words=80, burst_len=16,
                     outstanding=4, period=10, delay=60, **FAST)
    model = simulate(binary, Scenario([first, second], 2100, resets=[(200, 8)],
                                      desire=desire), "reset_mid")
    assert model.sessions[1]["start"] == 208
    assert len(model.sessions[1]["moves"]) == 80
    assert model.sessions[0]["end"] is None


@pytest.mark.parametrize("offset", [1, 2, 5, 9])
def test_no_request_decided_after_end(binary, offset):
    # Single-beat bursts go out back to back, so a request is decided in every
    # cycle from S to the end cycle, and the last one is raised after the end
    desire = steady_desire(2000, every=3, amount=24)
    first = Session(start=10, finish=10 + offset, abort=offset % 2, base=0xC000, words=100,
                    burst_len=1, outstanding=8, period=10, delay=100, drain=50,
                    latency_min=3, latency_max=3, gap_percent=0, ready_percent=100)
    second = Session(start=20, finish=1500, base=0xC000, words=40, burst_len=1,
                     outstanding=8, period=10, delay=100, **FAST)
    model = simulate(binary, Scenario([first, second], 1600, desire=desire),
                     f"after_end_{offset}")
    assert model.sessions[0]["requests"] == offset + 1
    assert model.sessions[0]["after_end"] == 1
    assert len(model.sessions[1]["moves"]) == 40


@pytest.mark.parametrize("offset", [3, 6])
def test_request_decided_at_end_is_drained(binary, offset):
    # One burst at a time with one cycle of latency: requests are decided in
    # cycles S, S + 3, S + 6, so the one of the end cycle is raised in the
    # cycle after and the reader drains its beat
    desire = steady_desire(2000, every=3, amount=24)
    first = Session(start=10, finish=10 + offset, abort=1, base=0xD000, words=100,
                    burst_len=1, outstanding=1, period=10, delay=100, drain=50,
                    latency_min=1, latency_max=1, gap_percent=0, ready_percent=100)
    second = Session(start=20, finish=1500, base=0xD000, words=20, burst_len=4,
                     outstanding=2, period=10, delay=100, **FAST)
    model = simulate(binary, Scenario([first, second], 1600, desire=desire),
                     f"end_load_{offset}")
    end = model.sessions[0]["end"]
    assert model.sessions[0]["requests"] == offset // 3 + 1
    assert model.sessions[0]["after_end"] == 1
    assert model.ev["DRAIN"][:2] == [(end + 1, 1), (end + 3, 0)]
    assert model.sessions[1]["start"] >= end + 4


# With arready held low for five cycles a request is loaded in S, S + 6,
# S + 12 and so on. The session ends in every cycle around those loads by an
# abort (stop and ended), by the final compare (ended only) or by an underrun
# at the first delivery point, whose error cycle is one later, and the checker
# asserts that the address channel stays a stable flop and that nothing is
# loaded after the end.
SLOW_READY = 5
LOAD_EVERY = SLOW_READY + 1
END_CASES = ([("abort", k) for k in range(1, 15)] + [("final", k) for k in range(1, 15)]
             + [("error", k) for k in range(1, 9)])


@pytest.mark.parametrize("how,offset", END_CASES, ids=[f"{h}{k}" for h, k in END_CASES])
def test_end_around_request_load_with_slow_arready(binary, how, offset):
    desire = steady_desire(2000, every=3, amount=24)
    delay = offset if how == "error" else 100
    finish = 10 + 200 if how == "error" else 10 + offset
    first = Session(start=10, finish=finish, abort=int(how == "abort"), base=0xE000,
                    words=100, burst_len=2, outstanding=8, period=10, delay=delay, drain=60,
                    latency_min=3, latency_max=3, gap_percent=0, ready_percent=100)
    second = Session(start=20, finish=1200, base=0xE000, words=20, burst_len=2,
                     outstanding=8, period=12, delay=160, drain=60, latency_min=3,
                     latency_max=3, gap_percent=0, ready_percent=100)
    model = simulate(binary, Scenario([first, second], 1300, desire=desire,
                                      ready_after=SLOW_READY), f"end_{how}_{offset}")
    record = model.sessions[0]
    end = record["end"] - record["start"]
    assert end == offset + int(how == "error")
    if how == "error":
        assert record["error"] == (record["start"] + offset + 1, rc.ERR_UNDERRUN)
    loads = end // LOAD_EVERY + 1
    assert record["requests"] == loads
    assert record["after_end"] == int(end % LOAD_EVERY == 0)
    # Every request is owed, so the reader drains from the cycle after the end
    assert model.ev["DRAIN"][0] == (record["end"] + 1, 1)
    assert len(model.sessions[1]["moves"]) == 20


def test_longest_burst_at_shortest_period_without_underrun(binary):
    # Bursts of half the prefetch FIFO at P = 1 and the longest latency of the
    # slow memory: the next burst is requested while the one before is still
    # being delivered, so the FIFO never runs dry
    desire = steady_desire(3000, every=2, amount=24)
    session = Session(start=10, finish=1800, base=0x7_0000, words=600,
                      burst_len=rc.BURST_MAX, outstanding=8, period=1,
                      delay=SLOW["latency_max"] + 20, latency_min=SLOW["latency_max"],
                      latency_max=SLOW["latency_max"], gap_percent=0, ready_percent=100)
    model = simulate(binary, Scenario([session], 1900, desire=desire), "longest_burst")
    record = model.sessions[0]
    ideal = rc.ideal_moves(session, desire, 1800)
    assert record["error"] is None
    assert [m - record["start"] for m in record["moves"]] == ideal[:len(record["moves"])]
    assert len(record["moves"]) > 300
    assert record["max_open"] == 2


def test_request_held_through_drain_limit(binary):
    # arready comes eight cycles after a request rises, so loads fall in S,
    # S + 9, S + 18. The session ends in S + 9 with a drain limit of two: the
    # drain is cut while the last request still waits for arready, the request
    # stays raised, the retry's first burst waits behind it, and the beats it
    # brings carry the old tag and are dropped
    desire = steady_desire(2000, every=3, amount=24)
    first = Session(start=10, finish=19, abort=1, base=0xF000, words=100, burst_len=4,
                    outstanding=8, period=10, delay=100, drain=2, latency_min=3,
                    latency_max=3, gap_percent=0, ready_percent=100)
    second = Session(start=20, finish=1500, base=0x1_F000, words=30, burst_len=4,
                     outstanding=8, period=12, delay=150, drain=60, latency_min=3,
                     latency_max=3, gap_percent=0, ready_percent=100)
    model = simulate(binary, Scenario([first, second], 1600, desire=desire, ready_after=8),
                     "held_through_drain")
    end = model.sessions[0]["end"]
    assert model.sessions[0]["after_end"] == 1
    assert model.ev["DRAIN"][:2] == [(end + 1, 1), (end + 3, 0)]
    retry = model.sessions[1]
    assert retry["start"] < end + 9
    assert retry["first_request"] > end + 9
    assert retry["stale"] >= 4
    assert len(retry["moves"]) == 30


@pytest.mark.parametrize("burst_len,period", [(16, 1), (16, 2), (12, 1), (8, 1)])
def test_latency_bound_with_every_point_needed(binary, burst_len, period):
    # The window takes 64 bits every cycle, so every delivery point is needed.
    # Beat i of a burst that starts at word w must be taken within
    # (33 - B + i) P - 1 cycles of the move of word w + B - 33, and the burst
    # is raised two cycles after that move, so with arready high the first
    # beat may come (33 - B) P - 3 cycles after arvalid rises and no later
    bound = (33 - burst_len) * period - 3
    outcome = {}
    for latency in (bound, bound + 1):
        session = Session(start=10, finish=1500, base=0x40_0000, words=300,
                          burst_len=burst_len, outstanding=8, period=period, delay=100,
                          drain=100, latency_min=latency, latency_max=latency, gap_percent=0,
                          ready_percent=100)
        model = simulate(binary, Scenario([session], 1600, desire=[64] * 3000),
                         f"bound_{burst_len}_{period}_{latency}")
        record = model.sessions[0]
        outcome[latency] = len(record["moves"]) == 300
    assert outcome == {bound: True, bound + 1: False}


# Session 0 ends with six beats of its only burst held back by the memory past
# its drain limit, so they are forgotten and charged to its tag. Fifteen short
# sessions follow and take every other tag. The sixteenth would take session
# 0's tag again, so it is held off while the beats are out, and it starts two
# cycles after the last of them returns and is dropped.
HELD_WORD = 10
HELD_FOR = 2300
SHORT_EVERY = 120


def test_tag_reuse_waits_for_forgotten_beats(binary):
    desire = steady_desire(4000, every=3, amount=24)
    first = Session(start=10, finish=70, abort=1, base=0x20_0000, words=16, burst_len=16,
                    outstanding=1, period=10, delay=200, drain=20, **FAST)
    short = [Session(start=100 + SHORT_EVERY * k, finish=180 + SHORT_EVERY * k,
                     base=0x40_0000 + 0x1000 * k, words=8, burst_len=8, outstanding=2,
                     period=4, delay=20, drain=50, **FAST) for k in range(15)]
    reuse = Session(start=100 + SHORT_EVERY * 15, finish=3700, base=0x30_0000, words=40,
                    burst_len=16, outstanding=2, period=10, delay=60, **FAST)
    faults = [(first.base + 8 * HELD_WORD, "hold", HELD_FOR)]
    model = simulate(binary, Scenario([first, *short, reuse], 3800, faults=faults,
                                      desire=desire), "tag_reuse")
    records = model.sessions
    assert len(records) == 17
    assert records[0]["end"] < short[0].start

    # Session 0's tag comes back on the read channel only after the fifteen
    tags = {arid for _, arid, _, _ in model.ev["ARV"]}
    first_tag = model.ev["ARV"][0][1]
    assert len(tags) == 16
    held = [beat for beat in model.ev["R"] if beat[1] == first_tag
            and records[0]["end"] + first.drain < beat[0] < records[16]["start"]]
    assert len(held) == first.words - HELD_WORD
    assert held[0][0] > records[15]["start"]

    # Held off while the beats are owed, started two cycles after the last
    last_return = held[-1][0]
    assert (records[15]["start"] + 1, 1) in model.ev["DRAIN"]
    assert (last_return + 1, 0) in model.ev["DRAIN"]
    assert records[16]["start"] == last_return + 2
    assert records[16]["start"] > reuse.start
    assert records[15]["stale"] == len(held)

    # The reused tag delivers only its own words
    assert len(records[16]["moves"]) == reuse.words
    assert records[16]["stale"] == 0
