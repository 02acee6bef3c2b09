"""In-field build through its ports against reference-model cases, at zero deviation."""

import json
import pathlib
import sys
from types import SimpleNamespace

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases  # noqa: E402
from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402
from lnl_model import cases as cases_tool  # noqa: E402
from lnl_model import infield  # noqa: E402
from lnl_model import profile  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield.json").read_text())
READER_CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield_reader.json").read_text())
CASES.update(READER_CASES)
CASE_DIR = lnl_tb_infield_run.CASE_DIR

FAST_MEMORY = ["+arready_percent=95", "+latency_min=1", "+latency_max=3", "+gap_percent=0"]
SLOW_MEMORY = ["+arready_percent=30", "+latency_min=40", "+latency_max=70", "+gap_percent=40"]
# arready held low for five cycles after every rise, fixed latency, no gaps:
# requests then fall in the same cycles in every run of a case
HELD_MEMORY = ["+arready_delay=5", "+latency_min=6", "+latency_max=6", "+gap_percent=0"]
# The memory model's longest first-beat latency on every burst, default arready and gaps
LONGEST_LATENCY_MEMORY = ["+latency_min=12", "+latency_max=12"]
# The specification's bound for B = 16 and P = 1: arready high, the first beat
# 14 cycles after arvalid rises (accepted in the rise cycle, ready 13 cycles
# later, on R the cycle after), then one beat a cycle
BOUND_MEMORY = ["+arready_delay=0", "+latency_min=13", "+latency_max=13", "+gap_percent=0"]


def generate(name, spec):
    """Write one case; return the outcome the tests assert on."""
    result = lnl_tb_infield_cases.write_case(spec, CASE_DIR / name)
    log = result.ingress_log
    return name, SimpleNamespace(error_code=result.error_code, passed=result.passed, failed=result.failed,
                                 cycles=result.cycles, error_cycle=result.timing.error_cycle,
                                 detect_cycle=result.timing.detect_cycle, done_cycle=result.done_cycle,
                                 status=result.status, bus_error=result.bus_error, irq_status=result.irq_status,
                                 word_cycles=log["word_cycles"], stream_error=log["stream_error"],
                                 closed_points=log["closed_points"])


cases, design = lnl_tb_infield_run.module_fixtures("top_infield_cases", CASES, generate, workers=sim.CORES)


def run(design, name, **options):
    return lnl_tb_infield_run.run_case(design, CASE_DIR / name, **options)


def event_cycles(name, kind):
    lines = (CASE_DIR / name / "events.txt").read_text().splitlines()
    return [int(line.split()[1]) for line in lines if line.startswith(kind + " ")]


def test_infield_ingress_rules():
    """Delivery points S + D + kP, needed only with W <= 64 and words left."""
    setup = infield.StreamSetup(base=0x10_0000_1000, words=4, period=4, delay=2)
    ingress = infield.InfieldIngress(setup, {2: infield.SLVERR, 3: infield.LOST})
    steps = [(1, 0, (0, None)), (2, 0, (1, None)), (3, 0, (0, None)), (6, 65, (0, None)),
             (10, 64, (1, None)), (14, 0, (0, infield.ERROR_BUS))]
    for cycle, window, expected in steps:
        assert ingress.cycle(cycle, (cycle - 1) % 4, window) == expected, cycle
    assert ingress.log["bus_error_address"] == 0x10_0000_1010
    assert not ingress.exhausted()

    lost = infield.InfieldIngress(setup, {0: infield.LOST})
    assert lost.cycle(2, 1, 0) == (0, infield.ERROR_UNDERRUN)
    done = infield.InfieldIngress(infield.StreamSetup(words=1, period=1, delay=1))
    assert done.cycle(1, 0, 0) == (1, None) and done.exhausted() and done.cycle(2, 1, 0) == (0, None)


def test_infield_stream_register_rules():
    """Locked in a session and in a drain, range checks, read masks."""
    registers = infield.StreamRegisters(infield.StreamSetup(base=0x12_3456_7F45, words=35))
    assert registers.read(infield.REG_STREAM_BASE_LO) == 0x3456_7F40
    for address in infield.STREAM_CONFIG:
        data = registers.other_value(address)
        assert not registers.write(address, data, running=True)
        assert not registers.write(address, data, draining=True)
        assert registers.write(address, data) and registers.read(address) == data & infield.READ_MASKS[address]
    assert not registers.write(infield.REG_STREAM_BURST, 17 | 1 << 8)
    assert registers.write(infield.REG_STREAM_BURST, 16 | 8 << 8)
    assert not registers.write(infield.REG_STREAM_BURST, 16 | 9 << 8)
    assert not registers.write(infield.REG_STREAM_TIMING, 0 | 1 << 16)
    assert not registers.write(infield.REG_STREAM_TIMING, 1)


def test_infield_bursts_stop_at_4k():
    setup = infield.StreamSetup(base=0xFC0, words=30, burst=16)
    assert infield.bursts(setup) == [(0, 8), (8, 16), (24, 6)]


@pytest.mark.parametrize("name", [
    "infield_c130_l24_stream",
    "infield_c256_l32_bursts",
    "infield_c200_l20_apb_start",
    "infield_c193_l24_lbist_only",
    "infield_random_c97_l37_seed201",
    "infield_random_c250_l30_seed202",
])
def test_infield_session(design, cases, name):
    run(design, name)


# Reduced form of the session-time target: every pulse checked, then only the
# counts that the full-size run (session_time.py) checks
@pytest.mark.parametrize("name", ["infield_c256_l16_lbist_topup", "infield_c256_l16_lbist_topup_counted"])
def test_infield_session_time_reduced(design, cases, name):
    assert cases[name].cycles == cases["infield_c256_l16_lbist_topup"].cycles
    run(design, name)


def test_infield_lbist_to_stream_handover(design, cases):
    assert cases["infield_c200_l24_handover"].passed
    run(design, "infield_c200_l24_handover")


def test_infield_expect_mismatch_fails_and_logs(design, cases):
    result = cases["infield_c65_l20_expect_fail"]
    assert result.failed and not result.error_code
    run(design, "infield_c65_l20_expect_fail")


def test_infield_lbist_refused_until_activate(design, cases):
    run(design, "infield_c64_l16_lbist_late_activate")


@pytest.mark.parametrize("name,code", [
    ("infield_c130_l24_slverr", 3),
    ("infield_c130_l24_decerr", 3),
    ("infield_c130_l24_early_rlast", 3),
    ("infield_c130_l24_missing_rlast", 3),
    ("infield_c130_l24_underrun_point", 4),
    ("infield_c130_l24_underrun_end", 4),
    ("infield_c130_l24_framing", 1),
    ("infield_c130_l24_framing_stall_in_error_cycle", 1),
    ("infield_c130_l24_watchdog", 5),
    ("infield_c130_l24_watchdog_at_stall_decision", 5),
    ("infield_c130_l24_abort", 6),
    ("infield_c130_l24_watchdog_last_unload_in_error_cycle", 5),
    ("infield_c130_l24_watchdog_last_unload_after_error_cycle", 5),
    ("infield_c130_l24_abort_last_unload_in_error_cycle", 6),
    ("infield_c130_l24_abort_last_unload_after_error_cycle", 6),
])
def test_infield_error(design, cases, name, code):
    assert cases[name].error_code == code
    run(design, name)


# A framing error detected in cycle d with the next delivery point in d + 1
# (D = 69) or in d itself (D = 64), each with a good word, a bad word and an
# empty prefetch FIFO there. The point in d + 1 is not needed, and a stream
# error detected in d loses to the framing error, so the three cases of each
# point end alike.
FRAMING_POINTS = [f"infield_c130_l24_framing_point_{where}_{kind}" for where in ("next_cycle", "same_cycle")
                  for kind in ("good_word", "bad_word", "empty_fifo")]


def test_infield_framing_point_cases_reach_their_corner(cases):
    outcomes = {"next_cycle": set(), "same_cycle": set()}
    for name in FRAMING_POINTS:
        result = cases[name]
        detect = result.detect_cycle
        if "next_cycle" in name:
            # the window had room, so the point would have been needed
            assert [w for c, w in result.closed_points if c == detect + 1 and w <= 64], name
            assert result.stream_error is None
        else:
            expected = {"good_word": None, "bad_word": (3, detect), "empty_fifo": (4, detect)}
            assert result.stream_error == expected[name.split("same_cycle_")[1]], name
            assert (detect in result.word_cycles) == name.endswith("good_word"), name
        where = "next_cycle" if "next_cycle" in name else "same_cycle"
        outcomes[where].add((result.error_code, result.error_cycle, result.done_cycle, result.cycles,
                             result.status, result.bus_error, result.irq_status))
    for where, seen in outcomes.items():
        assert len(seen) == 1 and next(iter(seen))[0] == 1, (where, seen)


@pytest.mark.parametrize("name", FRAMING_POINTS)
def test_infield_framing_error_whatever_the_next_point(design, cases, name):
    run(design, name)


# A stall tick decided in the error cycle e counts in STALLS, whether the
# error is registered from a detection in e - 1 or is a timeout in e
@pytest.mark.parametrize("name", ["infield_c130_l24_slverr_slow_memory",
                                  "infield_c130_l24_framing_stall_in_error_cycle",
                                  "infield_c130_l24_watchdog_at_stall_decision"])
def test_infield_stall_in_error_cycle_reaches_its_corner(name):
    config, encoding, setup, faults, _, result, _ = lnl_tb_infield_cases.predict_case(CASES[name])
    error = result.timing.error_cycle
    assert (error - 1) % 4 == 0 and error in result.timing.stall_decisions
    config.watchdog = error - 1
    earlier = infield.run_infield(config, encoding.bits, encoding.profiles, setup, faults=faults, keep=False)
    assert earlier.registers["STALLS"] + 1 == result.registers["STALLS"]


# The last unload shift of a pattern pulses in the error cycle e or in e + 1,
# and that pattern counts in PATTERNS
@pytest.mark.parametrize("name,offset", [
    (f"infield_c130_l24_{kind}_last_unload_{where}", offset) for kind in ("watchdog", "abort")
    for where, offset in (("in_error_cycle", 0), ("after_error_cycle", 1))
])
def test_infield_last_unload_cases_reach_their_corner(name, offset):
    _, _, _, _, clean, result, _ = lnl_tb_infield_cases.predict_case(CASES[name])
    ends = [pulse for pulse, _, unload in clean.timing.shifts
            if unload and unload[1] == clean.session.patterns[unload[0]].length - 1]
    error = result.timing.error_cycle
    assert error + offset in ends, (name, error, ends)
    assert result.registers["PATTERNS"] == ends.index(error + offset) + 1, (name, result.registers)


def test_infield_exokay_is_taken_as_okay(design, cases):
    assert not cases["infield_c130_l24_exokay"].error_code
    run(design, "infield_c130_l24_exokay")


# The bus error is raised where the word is needed, so memory timing must not move it
@pytest.mark.parametrize("memory", [FAST_MEMORY, SLOW_MEMORY], ids=["fast", "slow"])
def test_infield_bus_error_timing_independent_of_latency(design, cases, memory):
    run(design, "infield_c130_l24_slverr_slow_memory", plusargs=memory)


@pytest.mark.parametrize("phase", [0, 1, 2, 3])
def test_infield_start_phase(design, cases, phase):
    run(design, "infield_c193_l24_reset", plusargs=[f"+start_phase={phase}"])


def test_infield_lost_beat_never_holds_done(design, cases):
    result = cases["infield_c130_l24_lost_beat_not_needed"]
    assert result.passed and not result.error_code
    run(design, "infield_c130_l24_lost_beat_not_needed")


def test_infield_bad_word_never_needed(design, cases):
    result = cases["infield_c130_l24_bad_word_not_needed"]
    assert result.passed and not result.error_code
    run(design, "infield_c130_l24_bad_word_not_needed")


def test_infield_start_refused_while_draining_then_stale_beats_dropped(design, cases):
    assert cases["infield_c130_l24_drain_first"].error_code == 4
    run(design, "infield_c130_l24_drain_first", scenario="drain_refusal",
        second=CASE_DIR / "infield_c130_l24_drain_second")


def test_infield_second_session_by_apb_after_sm(design, cases):
    run(design, "infield_c130_l24_stream", scenario="two_sessions",
        second=CASE_DIR / "infield_c200_l20_apb_start")


# Resets in mid-traffic, each followed by an access and an sm_start in the
# first cycle out of reset and a clean session
RESET_CASE = "infield_c193_l24_reset"


def test_infield_reset_mid_burst(design, cases):
    run(design, RESET_CASE, scenario="reset_burst", event_offset=40)


def test_infield_reset_mid_capture(design, cases):
    # the longest capture burst, with rst_n falling in its first pulse cycle
    captures = event_cycles(RESET_CASE, "capture")
    bursts = [[captures[0]]]
    for cycle in captures[1:]:
        if cycle - bursts[-1][-1] <= 4:
            bursts[-1].append(cycle)
        else:
            bursts.append([cycle])
    longest = max(bursts, key=lambda burst: burst[-1] - burst[0])
    assert longest[-1] - longest[0] >= 3
    run(design, RESET_CASE, scenario="reset_capture", event_offset=longest[0])


def test_infield_reset_mid_apb_access(design, cases):
    shifts = event_cycles(RESET_CASE, "shift")
    run(design, RESET_CASE, scenario="reset_apb", event_offset=shifts[len(shifts) // 3])


def test_infield_access_in_first_cycle_after_reset(design, cases):
    run(design, RESET_CASE, scenario="first_cycle")


@pytest.mark.parametrize("seed", [1, 2])
def test_infield_random_initial_state(design, cases, seed):
    run(design, "infield_c130_l24_stream", seed=seed)


def test_infield_register_rules(design, cases):
    shifts = event_cycles("infield_c130_l24_stream", "shift")
    run(design, "infield_c130_l24_stream", scenario="register_rules", event_offset=shifts[10])


# Session ends around a request load: the abort error falls in every cycle
# from three before a request rises to two after it, while arready is held low
REQUEST_CASE = "infield_c256_l32_request_load"
REQUEST_OFFSETS = [-3, -2, -1, 0, 1, 2]
HELD_PAST_DRAIN_CASE = REQUEST_CASE + "_abort_p1_drain_12"


def request_rises(output):
    return [int(line.split("raised S+")[1].split(",")[0]) for line in output.splitlines()
            if line.startswith("request: ") and "raised S+" in line]


@pytest.fixture(scope="module")
def request_load(design, cases):
    return sim.shared("top_infield_request_load", lambda: place_request_load(design))


def place_request_load(design):
    """The request the aborts are placed around, and their cases."""
    output = run(design, REQUEST_CASE, plusargs=HELD_MEMORY + ["+log_requests"])
    rises = request_rises(output)
    first_delivery = CASES[REQUEST_CASE]["stream"]["delay"]
    refills = [rise for rise in rises if rise > first_delivery]
    assert len(refills) >= 4, rises
    rise = refills[len(refills) // 2]
    specs = {f"{REQUEST_CASE}_abort_{offset:+d}".replace("+", "p").replace("-", "m"):
             {**CASES[REQUEST_CASE], "abort": rise + offset} for offset in REQUEST_OFFSETS}
    specs[HELD_PAST_DRAIN_CASE] = {**CASES[REQUEST_CASE], "abort": rise + 1,
                                   "stream": {**CASES[REQUEST_CASE]["stream"], "drain": 12}}
    return rise, lnl_tb_infield_run.write_cases(specs, generate, workers=sim.CORES)


@pytest.mark.parametrize("offset", REQUEST_OFFSETS, ids=lambda offset: f"rise{offset:+d}")
def test_infield_abort_around_request_load(design, request_load, offset):
    rise, results = request_load
    name = f"{REQUEST_CASE}_abort_{offset:+d}".replace("+", "p").replace("-", "m")
    assert results[name].error_code == 6 and results[name].error_cycle == rise + offset
    output = run(design, name, scenario="two_sessions", second=CASE_DIR / REQUEST_CASE,
                 plusargs=HELD_MEMORY + ["+log_requests"])
    # The aborted session's requests: the one decided in the end cycle or
    # before (rise - 1 <= e) is raised, in its clean-run cycle, and none later
    first = request_rises(output.split("session 2:")[0])
    assert max(first) <= rise + offset + 1
    assert (rise in first) == (offset >= -1), first[-3:]


# A request raised before the end and held by the memory past the drain limit
# stays raised; draining clears at the limit, the next session starts while
# the request waits, and its first burst rises only after that arready
def test_infield_request_held_past_drain_limit(design, request_load):
    _, results = request_load
    assert results[HELD_PAST_DRAIN_CASE].error_code == 6
    output = run(design, HELD_PAST_DRAIN_CASE, scenario="two_sessions", second=CASE_DIR / REQUEST_CASE,
                 plusargs=HELD_MEMORY + ["+arready_delay_after_end=100000", "+log_requests"])
    assert "1 requests taken after their session" in output


# Stream descriptor and drain registers refuse writes in a session and in the
# drain after it; the drain runs to its limit, and a write performed in the
# first cycle after it is taken
LOCK_CASE = "infield_c130_l24_drain_first"


@pytest.mark.parametrize("edge", [-1, 0], ids=["last_drain_cycle_refused", "first_cycle_after_drain_taken"])
def test_infield_stream_registers_locked_in_session_and_drain(design, cases, edge):
    shifts = event_cycles(LOCK_CASE, "shift")
    run(design, LOCK_CASE, scenario="stream_locks", event_offset=shifts[10],
        second=CASE_DIR / "infield_c130_l24_drain_second", plusargs=[f"+lock_edge={edge}"])


# One wait state, and the APB and AXI outputs from flops: with junk on the
# APB and AXI inputs between clk edges, they change at clk edges only,
# refused writes included
def test_infield_bus_outputs_change_at_clock_edges_only(design, cases):
    shifts = event_cycles("infield_c200_l20_apb_start", "shift")
    run(design, "infield_c200_l20_apb_start", scenario="apb_pins", event_offset=shifts[5],
        plusargs=["+axi_glitch"])


# The longest burst the specification allows (16, half the prefetch FIFO) at
# the shortest period, P = 1, with a stream of raw blocks that needs a word
# about every other cycle: no underrun, and the model's cycle count
@pytest.mark.parametrize("memory", [LONGEST_LATENCY_MEMORY, BOUND_MEMORY], ids=["longest_latency", "at_bound"])
@pytest.mark.parametrize("name", ["infield_c256_l32_longest_burst_two_outstanding",
                                  "infield_c256_l32_longest_burst_eight_outstanding"])
def test_infield_longest_burst_at_shortest_period(design, cases, name, memory):
    assert CASES[name]["stream"]["burst"] == infield.BURST_LIMIT
    assert cases[name].passed and not cases[name].error_code
    run(design, name, plusargs=memory)


# Sessions that end in an error before, inside or after the unload of a compare
# pattern with planted expect mismatches, checked by popping the whole failure
# log and reading the MISR
ERROR_RESPONSES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_error_responses.json").read_text())
ERROR_BASE = ERROR_RESPONSES["infield_base"]


def unload_schedule(result):
    return [(pulse, *unload) for pulse, _, unload in result.timing.shifts if unload is not None]


def error_response_case(name):
    spec = ERROR_RESPONSES["cases"][name]
    base = CASES[ERROR_BASE]
    compare = base.get("lbist", 0) + ERROR_RESPONSES["compare_pattern"]
    clean = lnl_tb_infield_cases.predict_case(base)[5]
    unloads = unload_schedule(clean)
    changed = {**base, "flip_words": spec["flips"]}
    if spec["error"] == "framing":
        offset = {"before": 0, "inside": 1, "after": 2}[spec["where"]]
        changed.update(error="header", error_pattern=ERROR_RESPONSES["compare_pattern"] + offset)
    else:
        cycle = cases_tool.stop_near_unload(unloads, compare, spec["where"], spec.get("shift"))
        changed["watchdog" if spec["error"] == "timeout" else "abort"] = cycle
    result = lnl_tb_infield_cases.write_case(changed, CASE_DIR / f"{ERROR_BASE}_error_{name}")
    return compare, unloads, result


def error_response_cases():
    """Every case of the table, written together so that the model runs of
    their shared session are made once."""
    return {name: error_response_case(name) for name in ERROR_RESPONSES["cases"]}


@pytest.mark.parametrize("name", list(ERROR_RESPONSES["cases"]))
def test_infield_error_responses(design, name):
    spec = ERROR_RESPONSES["cases"][name]
    compare, clean_unloads, result = sim.shared("top_infield_error_responses", error_response_cases)[name]
    error = result.timing.error_cycle
    assert result.error_code == {"timeout": 5, "abort": 6, "framing": 1}[spec["error"]]
    assert cases_tool.place_of_stop(clean_unloads, compare, error) == spec["where"], (error, spec)
    unloads = unload_schedule(result)
    if "shift" in spec:
        assert unloads[-1] == (error + 1, compare, spec["shift"])
    # clear of a pattern's last unload pulse in e or e + 1
    last = {pattern: shift for _, pattern, shift in clean_unloads}
    assert not {error, error + 1} & {pulse for pulse, pattern, shift in unloads if shift == last[pattern]}
    run(design, f"{ERROR_BASE}_error_{name}")


# The case ends in a hold of 64 cycles, so the same case started again as early
# as the rules allow starts while scan_enable is still high from the first run.
# Its interrupt is off, because IRQ_STATUS keeps the first done across the start.
RESTART_CASE = "infield_c130_l24_hold64_restart"


@pytest.mark.parametrize("scenario", ["restart_sm", "restart_apb"])
def test_infield_restart_in_scan_enable_hold(design, cases, scenario):
    assert not cases[RESTART_CASE].error_code
    run(design, RESTART_CASE, scenario=scenario)


def test_infield_hold_write_after_done(design, cases):
    run(design, RESTART_CASE, scenario="hold_write")



# Pipelined scan enable. Each case is written by the model for its own Q, and
# the partition builds the Q stages that the case writes into SE_TIMING.
PIPE = json.loads((ROOT / "dv" / "tests" / "cases" / "top_se_pipe.json").read_text())["infield"]
LOS_CODES = (1, 3)
SESSION_PIPES = [0, 1, 2, 4]
LOS_PIPES = [0, 1, 2, 3, 4]


def pipe_case(label, spec):
    """Write a case once for every worker; return the model's outcome."""
    return sim.shared(f"top_infield_case_{label}", lambda: generate(label, spec)[1])


def pipe_cases(name, spec, pipes):
    """The case at each Q, written once for every worker and together, so
    that the model runs they share are made once; return the outcomes by Q."""
    return sim.shared(f"top_infield_pipes_{name}",
                      lambda: {pipe: generate(f"{name}_q{pipe}", {**spec, "pipe": pipe})[1] for pipe in pipes})


def launches(label):
    captures = set(event_cycles(label, "capture"))
    return [k for k in event_cycles(label, "shift") if k + 1 in captures]


def flops_events(label):
    lines = (CASE_DIR / label / "events.txt").read_text().splitlines()
    return [(int(line.split()[1]), int(line.split()[2])) for line in lines if line.startswith("se ")]


def lbist_capture_code(label):
    for line in (CASE_DIR / label / "config.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "write" and int(fields[1], 16) == profile.REG_LBIST:
            return int(fields[2], 16) >> 24 & 0xF
    raise AssertionError("the case writes no LBIST register")


@pytest.mark.parametrize("pipe", SESSION_PIPES)
@pytest.mark.parametrize("name", list(PIPE["sessions"]))
def test_infield_pipe_session(design, name, pipe):
    label = f"{name}_q{pipe}"
    pipe_cases(name, PIPE["sessions"][name], SESSION_PIPES)
    assert launches(label), "the case needs LOS patterns"
    assert flops_events(label)[0] == (1 + pipe, 1)
    run(design, label)


# LBIST LOS at 256 chains never stalls at any Q, and only the first shift moves
@pytest.mark.parametrize("pipe", LOS_PIPES)
def test_infield_pipe_lbist_los(design, pipe):
    label = f"infield_c256_l16_lbist_los_q{pipe}"
    outcomes = pipe_cases("infield_c256_l16_lbist_los", PIPE["lbist_los"], LOS_PIPES)
    outcome = outcomes[pipe]
    assert lbist_capture_code(label) in LOS_CODES
    assert event_cycles(label, "shift")[0] == (7 if pipe <= 2 else 11)
    if pipe:
        reference = outcomes[0]
        assert outcome.cycles == reference.cycles + (4 if pipe >= 3 else 0)
    run(design, label)


STOP_HOLD = PIPE["stop_base"]["hold"]
STOPS = [(kind, pipe, offset, STOP_HOLD) for kind in ("watchdog", "abort") for pipe in PIPE["stop_pipes"]
         for offset in range(-pipe - 2, 2)]
STOPS += [(kind, pipe, -pipe - 2, PIPE["short_hold"]) for kind in ("watchdog", "abort") for pipe in PIPE["stop_pipes"]]


def stop_label(kind, pipe, offset, hold):
    return f"infield_c64_l8_stop_q{pipe}_h{hold}_{kind}_L{offset:+d}"


def stop_cases(pipe, hold):
    """The base case of a Q and hold, its committed launch and its stop
    cases, written together so that the model runs of their shared session
    are made once."""
    spec = {**PIPE["stop_base"], "pipe": pipe, "hold": hold}
    base = f"infield_c64_l8_stop_base_q{pipe}_h{hold}"
    generate(base, spec)
    captures = set(event_cycles(base, "capture"))
    shifts = event_cycles(base, "shift")
    launch = next(k for k in launches(base) if k + 2 in captures and k - 4 in shifts)
    outcomes = {}
    for kind, stop_pipe, offset, stop_hold in STOPS:
        if (stop_pipe, stop_hold) == (pipe, hold):
            label = stop_label(kind, pipe, offset, hold)
            outcomes[label] = generate(label, {**spec, kind: launch + offset})[1]
    return launch, shifts + sorted(captures), outcomes


# A timeout or abort in every cycle from L - Q - 2 to L + 1 around a committed
# launch, checked against the Errors section and then cycle by cycle. With the
# hold of 10 the fall after a stop in L - Q - 2 comes from k + H, and with a
# hold of 4 from e + 2 + Q.
@pytest.mark.parametrize("kind,pipe,offset,hold", STOPS, ids=[f"{k}_q{p}_L{o:+d}_h{h}" for k, p, o, h in STOPS])
def test_infield_pipe_stop_near_launch(design, kind, pipe, offset, hold):
    launch, pulses, outcomes = sim.shared(f"top_infield_stops_q{pipe}_h{hold}", lambda: stop_cases(pipe, hold))
    error = launch + offset
    label = stop_label(kind, pipe, offset, hold)
    outcome = outcomes[label]
    assert outcome.error_code == (5 if kind == "watchdog" else 6) and outcome.error_cycle == error
    fall, free = lnl_tb_cases.expected_stop(launch, pipe, hold, error, pulses)
    se = flops_events(label)
    assert se[-1] == (fall, 0) and all(c < fall for c, _ in se[:-1]), (se[-3:], fall)
    assert event_cycles(label, "free") == [free], (event_cycles(label, "free"), free)
    run(design, label)


# A core reset falling in cycle L - Q, just after the LOS commit, while the
# stages still hold a 1
def test_infield_pipe_reset_after_commit(design):
    label = "infield_c130_l24_pipe_q4"
    pipe_cases("infield_c130_l24_pipe", PIPE["sessions"]["infield_c130_l24_pipe"], SESSION_PIPES)
    run(design, label, scenario="reset_capture", event_offset=launches(label)[1] - 4)


# Q changed between sessions, 4 then 0 then 2
def test_infield_pipe_changed_between_sessions(design):
    name = "infield_c130_l24_pipe"
    labels = [f"{name}_q{pipe}" for pipe in (4, 0, 2)]
    pipe_cases(name, PIPE["sessions"][name], SESSION_PIPES)
    run(design, labels[0], scenario="three_sessions", second=CASE_DIR / labels[1], third=CASE_DIR / labels[2])


# A start in the previous session's hold at Q = 4, by sm_start
def test_infield_pipe_restart_in_scan_enable_hold(design):
    label = f"{RESTART_CASE}_q4"
    pipe_case(label, {**CASES[RESTART_CASE], "pipe": 4})
    run(design, label, scenario="restart_sm")


# Decode and stream errors at Q = 4, wherever their cases put them
@pytest.mark.parametrize("name,code", [
    ("infield_c130_l24_framing", 1),
    ("infield_c130_l24_slverr", 3),
    ("infield_c130_l24_underrun_point", 4),
])
def test_infield_pipe_error(design, name, code):
    label = f"{name}_q4"
    outcome = pipe_case(label, {**CASES[name], "pipe": 4})
    assert outcome.error_code == code
    run(design, label)
