"""Scan sequencer with the capture clock controller, against the testbench's own model."""

import re

import pytest

from dv import sim


@pytest.fixture(scope="module")
def binary():
    return sim.build("seq_scan_sequencer", "tb_scan_sequencer",
                     sim.file_list("dv/unit/sequencer/sequencer.f"),
                     extra=["--timescale", "1ns/10ps"])


def run(binary, scenario, seed=1, **plusargs):
    args = [f"+scenario={scenario}"] + [f"+{k}={v}" for k, v in plusargs.items()]
    out = sim.run(binary, args, seed=seed)
    stats = re.search(r"shifts (\d+) stalls (\d+) samples (\d+) patterns (\d+) loc (\d+) los (\d+)", out)
    extra = re.search(r"overlaps (\d+) alone (\d+) los_checked (\d+)", out)
    keys = ("shifts", "stalls", "samples", "patterns", "loc", "los")
    result = dict(zip(keys, map(int, stats.groups())))
    result.update(zip(("overlaps", "alone", "los_checked"), map(int, extra.groups())))
    pipe = re.search(r"launch_stalls (\d+) commits (\d+)", out)
    result.update(zip(("launch_stalls", "commits"), map(int, pipe.groups())))
    diag = re.search(r"diagnose (\d+) passes (\d+) rotations (\d+) views (\d+) recirculated (\d+)",
                     out)
    result.update(zip(("diagnosed", "passes", "rotations", "views", "recirculated"),
                      map(int, diag.groups())))
    points = re.search(r"tp_loads (\d+) tp_lbist_loads (\d+) tp_flushes (\d+)", out)
    result.update(zip(("tp_loads", "tp_lbist_loads", "tp_flushes"), map(int, points.groups())))
    return result


def test_stall_ticks_when_no_slice_is_ready(binary):
    result = run(binary, "stalls", repeats=10)
    assert result["stalls"] > 50
    assert result["overlaps"] > 0


def test_first_load_alone_then_overlap(binary):
    result = run(binary, "first_load_overlap", repeats=4)
    assert result["overlaps"] == 4 * 4
    assert result["alone"] == 4
    assert result["tp_loads"] == 4 * 5 and result["tp_flushes"] == 4


def test_compare_unload_alone_with_expect_word_stalls(binary):
    result = run(binary, "compare_unload", repeats=4)
    assert result["stalls"] > 0
    assert result["alone"] >= 4 * 3


def test_compare_unload_at_full_chain_length(binary):
    result = run(binary, "compare_full_length")
    assert result["samples"] == 2 * 1024
    assert result["stalls"] > 1000


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_different_chain_lengths(binary, seed):
    result = run(binary, "chain_lengths", seed=seed, repeats=3)
    assert result["patterns"] == 3 * 8


def test_flush_after_single_pattern(binary):
    result = run(binary, "flush_single", repeats=3)
    assert result["patterns"] == 3


@pytest.mark.parametrize("setup,hold", [(4, 4), (64, 64), (4, 64), (64, 4)])
def test_scan_enable_setup_and_hold_loc(binary, setup, hold):
    result = run(binary, "setup_hold", mode=0, setup=setup, hold=hold, repeats=2)
    assert result["loc"] == 2 * 4
    assert result["los"] == 0


@pytest.mark.parametrize("setup,hold", [(4, 4), (64, 64)])
def test_los_spacing_and_scan_enable(binary, setup, hold):
    result = run(binary, "los", mode=1, setup=setup, hold=hold, repeats=3)
    assert result["los"] == 3 * 6
    assert result["los_checked"] == result["los"]


def test_lbist_records_then_stream_records(binary):
    result = run(binary, "lbist_then_stream", repeats=3)
    assert result["patterns"] == 3 * 6


def test_lbist_to_stream_length_change(binary):
    result = run(binary, "lbist_length_change", repeats=3)
    assert result["patterns"] == 3 * 3


@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_lbist_only_last_pattern_is_the_flush(binary, seed):
    result = run(binary, "lbist_only", seed=seed, repeats=6)
    # Every session ends with its last LBIST pattern unloaded alone
    assert result["alone"] == 6
    assert result["patterns"] >= 6
    assert result["overlaps"] == result["patterns"] - 6


@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_error_stop_no_pulse_after_next_cycle(binary, seed):
    run(binary, "error_stop", seed=seed, repeats=15)


@pytest.mark.parametrize("seed", [1, 2])
def test_reset_mid_pattern_then_first_cycle_access(binary, seed):
    run(binary, "reset_mid_pattern", seed=seed, repeats=4)


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_random_timing_and_modes(binary, seed):
    result = run(binary, "setup_hold_mixed", seed=seed, repeats=15)
    assert result["loc"] > 0 and result["los"] > 0


def test_lint_clean():
    res = sim.subprocess.run(
        ["verilator", "--lint-only", "-Wall", "--top-module", "seq_lint_top",
         *sim.file_list("dv/unit/sequencer/lint.f")],
        cwd=sim.ROOT, capture_output=True, text=True)
    assert res.returncode == 0, res.stderr[-3000:]


@pytest.mark.parametrize("seed", range(1, 7))
def test_random_sessions(binary, seed):
    result = run(binary, "random", seed=seed, repeats=100)
    assert result["patterns"] > 300
    assert result["stalls"] > 0 and result["overlaps"] > 0


@pytest.mark.parametrize("mode", [0, 1])
def test_error_in_the_cycle_that_decides_a_launch(binary, mode):
    result = run(binary, "error_at_launch", mode=mode, repeats=20)
    assert result["loc" if mode == 0 else "los"] > 20


# Each session but the last is followed by a start from k + 4 on, mostly while
# its final hold keeps scan enable high, with new setup and hold written first
@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_start_during_final_hold(binary, seed):
    result = run(binary, "restart_in_hold", seed=seed, repeats=12)
    assert result["patterns"] >= 12 * 3


# Scan-enable pipeline. Every case above runs at Q = 0; the ones below set Q.

def launch_stall_ticks(pipe, offset, lead):
    """Stall ticks of a launch whose slice is full from L - Q - 2 + offset."""
    ready = -pipe - 2 + offset   # relative to L
    for stalls in range(4):
        decide = -2 + 4 * stalls
        commit = decide + 1 - pipe
        if pipe == 0:
            if ready <= decide:
                return stalls
            continue
        left = ready - commit
        fill = 0 if left <= 0 else (left if left <= lead and left < 4 else 4)
        if fill < pipe:
            return stalls
    raise AssertionError("no launch within four ticks")


@pytest.mark.parametrize("lead", [1, 4])
@pytest.mark.parametrize("offset", range(6))
@pytest.mark.parametrize("pipe", range(5))
def test_launch_commit_by_ready_cycle(binary, pipe, offset, lead):
    result = run(binary, "launch_ready", pipe=pipe, ready_offset=offset, ready_lead=lead)
    assert result["patterns"] == 6 and result["los"] == 6
    assert result["launch_stalls"] == 6 * launch_stall_ticks(pipe, offset, lead)
    assert result["commits"] == (6 if pipe else 0)


def test_launch_commit_table_of_the_specification():
    # Decoder-bound last slice ready in L - Q - 2 to L - Q + 1
    assert [launch_stall_ticks(4, j, 1) for j in range(4)] == [0, 0, 0, 1]
    assert [launch_stall_ticks(2, j, 1) for j in range(4)] == [0, 0, 0, 1]
    assert [launch_stall_ticks(1, j, 1) for j in range(4)] == [0, 0, 1, 1]


STOP_CASES = [(q, d) for q in range(5) for d in range(-q - 1 if q else -1, 2)]


@pytest.mark.parametrize("seed", [1, 2])
@pytest.mark.parametrize("pipe,offset", STOP_CASES)
def test_stop_near_launch(binary, pipe, offset, seed):
    result = run(binary, "stop_near_launch", seed=seed, pipe=pipe, stop_offset=offset, repeats=3)
    assert result["los_checked"] >= 3


@pytest.mark.parametrize("seed", [1, 2, 3])
@pytest.mark.parametrize("pipe", [1, 2, 3, 4])
def test_random_sessions_with_pipeline(binary, pipe, seed):
    result = run(binary, "random", seed=seed, pipe=pipe, repeats=60)
    assert result["patterns"] > 150
    assert result["commits"] >= result["los"] > 0


@pytest.mark.parametrize("seed", [1, 2, 3, 4])
@pytest.mark.parametrize("pipe", [1, 4])
def test_error_stop_with_pipeline(binary, pipe, seed):
    run(binary, "error_stop", seed=seed, pipe=pipe, repeats=15)


# H - Q of 0 and 1: the edges are registered in the cycle before the pulse
# that fixes them, or in its cycle
@pytest.mark.parametrize("mode", [0, 1])
@pytest.mark.parametrize("pipe", [3, 4])
def test_short_hold_at_the_port(binary, pipe, mode):
    result = run(binary, "los", mode=mode, setup=4, hold=4, pipe=pipe, repeats=3)
    assert result["los" if mode else "loc"] == 3 * 6


@pytest.mark.parametrize("seed", [1, 2, 3])
@pytest.mark.parametrize("pipe", [2, 4])
def test_random_timing_and_modes_with_pipeline(binary, pipe, seed):
    result = run(binary, "setup_hold_mixed", seed=seed, pipe=pipe, repeats=15)
    assert result["loc"] > 0 and result["los"] > 0


# In LBIST the assembler keeps a slice ahead, so no launch waits for its commit
@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_lbist_only_with_pipeline(binary, seed):
    result = run(binary, "lbist_only", mode=1, seed=seed, pipe=4, repeats=6)
    assert result["launch_stalls"] == 0
    assert result["commits"] == result["los"] > 0


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_reset_with_pipeline_holding_one(binary, seed):
    run(binary, "reset_mid_pattern", seed=seed, pipe=4, repeats=4)


def test_pipeline_depth_changes_between_sessions(binary):
    result = run(binary, "random", seed=5, pipe_cycle=1, repeats=30)
    assert result["patterns"] > 60


# An error in S or within Q + 4 cycles of it, with the start's rise possibly
# still on its way to the flops: the gates stay closed until the flops are low
# for good
@pytest.mark.parametrize("seed", [1, 2, 3])
@pytest.mark.parametrize("pipe", range(5))
def test_stop_soon_after_start(binary, pipe, seed):
    run(binary, "early_stop", seed=seed, pipe=pipe, repeats=20)


@pytest.mark.parametrize("seed", [1, 2])
@pytest.mark.parametrize("pipe", [2, 4])
def test_start_during_final_hold_with_pipeline(binary, pipe, seed):
    result = run(binary, "restart_in_hold", seed=seed, pipe=pipe, repeats=12)
    assert result["patterns"] >= 12 * 3


# Per-chain diagnosis unload. The testbench's chains have random inverting
# links; each recirculating pass must leave every chain holding its capture,
# and every unload shift must show the captured cells on scan_out.

def groups(chains):
    return -(-chains // 16)


def check_diagnosis(result, chains, length, patterns, sessions=1):
    passes = groups(chains)
    assert result["diagnosed"] == patterns * sessions
    assert result["passes"] == patterns * passes * sessions
    assert result["rotations"] == patterns * (passes - 1) * sessions
    assert result["recirculated"] == patterns * (passes - 1) * length * sessions


# G = 1, 2, 13 (a last group of 8 chains) and 16
@pytest.mark.parametrize("chains", [16, 32, 200, 256])
@pytest.mark.parametrize("compare", [0, 1])
def test_diagnosis_unload_geometries(binary, chains, compare):
    length = 12
    result = run(binary, "diagnose", chains=chains, length=length, compare=compare,
                 expect_min=4 if compare else 0, expect_max=9 if compare else 0, repeats=2)
    check_diagnosis(result, chains, length, 2, sessions=2)
    # Ordinary patterns of the same length overlap only where no diagnosis
    # pattern is between them: each session has the first load alone and the
    # loads after the two diagnosis patterns alone
    assert result["overlaps"] == 2 * 2
    assert result["alone"] == 2 * 3
    if compare:
        assert result["stalls"] > 0


@pytest.mark.parametrize("chains,length", [(1, 1), (17, 1), (200, 64), (241, 23)])
def test_diagnosis_unload_lengths(binary, chains, length):
    result = run(binary, "diagnose", chains=chains, length=length, compare=1, expect_min=6,
                 expect_max=8)
    check_diagnosis(result, chains, length, 2)


# LBIST patterns before the stream are never diagnosed
def test_diagnosis_after_lbist(binary):
    result = run(binary, "diagnose", chains=100, length=5, lbist=2, repeats=2)
    check_diagnosis(result, 100, 5, 2, sessions=2)
    assert result["patterns"] == 2 * 7


# CHAIN_POLARITY written wrong for random chains: they read complemented in
# odd passes, as the testbench's chains predict
@pytest.mark.parametrize("seed", [1, 2])
def test_diagnosis_wrong_polarity(binary, seed):
    result = run(binary, "diagnose", seed=seed, chains=77, length=9, wrong=1)
    check_diagnosis(result, 77, 9, 2)


@pytest.mark.parametrize("chains", [16, 130])
@pytest.mark.parametrize("compare", [0, 1])
def test_diagnosis_pattern_last(binary, chains, compare):
    result = run(binary, "diagnose", chains=chains, length=5, compare=compare, diag_last=1,
                 expect_max=7, repeats=3)
    check_diagnosis(result, chains, 5, 3, sessions=3)
    assert result["patterns"] == 3 * 6


@pytest.mark.parametrize("pipe", [0, 4])
@pytest.mark.parametrize("chains", [48, 256])
def test_diagnosis_with_los(binary, pipe, chains):
    result = run(binary, "diagnose", mode=1, pipe=pipe, chains=chains, length=7, compare=1,
                 expect_max=5, diag_last=1, repeats=2)
    check_diagnosis(result, chains, 7, 3, sessions=2)
    assert result["los"] == 2 * 6
    if pipe:
        assert result["commits"] == result["los"]


# A stop in mid-pass; the next session unloads its diagnosis patterns from
# pass 0 again
@pytest.mark.parametrize("seed", [1, 2, 3, 4])
@pytest.mark.parametrize("pipe", [0, 4])
def test_diagnosis_stop_mid_pass(binary, seed, pipe):
    result = run(binary, "diagnose_stop", seed=seed, pipe=pipe, chains=100, length=6, repeats=4)
    assert result["diagnosed"] < 4 * 2
    assert result["passes"] > 0


# A stop around the last shift of a pass, raised 1 to 5 cycles after its
# decision in cycle n: error cycle n (the shift is decided but never pulses),
# n + 1 (it still pulses and is sampled), n + 2, n + 3, and n + 4, the decision
# cycle of the next pass's first shift. The pass is drawn at random, the
# pattern's last pass included.
@pytest.mark.parametrize("seed", [1, 2])
@pytest.mark.parametrize("delay", [1, 2, 3, 4, 5])
@pytest.mark.parametrize("pipe", [0, 4])
def test_diagnosis_stop_at_pass_end(binary, seed, delay, pipe):
    result = run(binary, "diagnose_stop", seed=seed, pipe=pipe, chains=100, length=6,
                 pass_end_stop=1, stop_delay=delay, repeats=4)
    assert result["diagnosed"] < 4 * 2
    assert result["passes"] > 0


# Every stream pattern diagnosed, with random stops and a core reset in mid-pass
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_diagnosis_error_stop(binary, seed):
    run(binary, "error_stop", seed=seed, diagnose_all=1, repeats=15)


@pytest.mark.parametrize("seed", [1, 2])
def test_diagnosis_reset_mid_pass(binary, seed):
    run(binary, "reset_mid_pattern", seed=seed, diagnose_all=1, repeats=4)


@pytest.mark.parametrize("seed", range(1, 5))
@pytest.mark.parametrize("pipe", [0, 4])
def test_random_sessions_with_diagnosis(binary, seed, pipe):
    result = run(binary, "random_diagnose", seed=seed, pipe=pipe, repeats=40)
    assert result["diagnosed"] > 20
    assert result["rotations"] > 0


# First-load and flush strobes for the test points. The testbench checks every
# cycle of both against its model, with the pattern number and entry of each
# first load; here every pattern must have had exactly one first load and every
# session one flush. The compare case loads alone after unloads alone, the
# chain-length case starts loads alone after a length change and has patterns
# of one shift.
TP_CASES = {
    "first_load_overlap": dict(repeats=3),
    "compare_unload": dict(repeats=3),
    "chain_lengths": dict(repeats=3),
    "lbist_then_stream": dict(repeats=3),
    "lbist_length_change": dict(repeats=3),
    "lbist_only": dict(repeats=6),
    "diagnose": dict(chains=130, length=5, compare=1, lbist=2, diag_last=1, expect_max=6,
                     repeats=2),
    "los": dict(mode=1, pipe=4, repeats=3),
}


@pytest.mark.parametrize("seed", [1, 2])
@pytest.mark.parametrize("scenario", TP_CASES)
def test_first_load_and_flush_strobes(binary, scenario, seed):
    settings = TP_CASES[scenario]
    result = run(binary, scenario, seed=seed, **settings)
    sessions = settings["repeats"]
    assert result["tp_loads"] == result["patterns"] > 0
    assert result["tp_flushes"] == sessions
    lbist = {"lbist_then_stream": 3, "lbist_length_change": 2, "diagnose": 2}.get(scenario, 0)
    if scenario == "lbist_only":
        assert result["tp_lbist_loads"] == result["tp_loads"]
    else:
        assert result["tp_lbist_loads"] == lbist * sessions


# After a stop no first load or flush is decided; the testbench's model holds
# the strobes to the error cycle, so a strobe in e is expected and none after it
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_strobes_stop_at_the_error_cycle(binary, seed):
    result = run(binary, "error_stop", seed=seed, repeats=15)
    assert result["tp_loads"] >= result["patterns"]
    assert result["tp_flushes"] <= 15
