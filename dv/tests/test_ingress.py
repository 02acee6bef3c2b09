"""Tester ingress: sampling phase, sync detection, stream FIFO, resets and LBIST-only sessions."""

import pytest

from dv import sim

SOURCES = [
    "rtl/lnl_pkg.sv",
    "rtl/lnl_session_if.sv",
    "rtl/lnl_word_if.sv",
    "rtl/lnl_storage.sv",
    "rtl/lnl_fifo.sv",
    "rtl/fakeregfile_64x64.sv",
    "rtl/lnl_rf_storage.sv",
    "rtl/lnl_tester_ingress.sv",
    "rtl/chk/lnl_tester_ingress_chk.sv",
    "dv/unit/ingress/lnl_ingress_tb.sv",
]


@pytest.fixture(scope="module")
def binary():
    return sim.build("ingress_unit", "lnl_ingress_tb", [str(sim.ROOT / s) for s in SOURCES],
                     extra=["--timescale", "1ns/1ps"])


def run_case(binary, name, seed=1, args=()):
    out = sim.run(binary, [f"+test={name}", f"+seed={seed}", *args], seed=seed)
    stats = [line for line in out.splitlines() if line.startswith("STATS")]
    assert stats, out[-2000:]
    return dict(item.split("=") for item in stats[-1].split()[1:])


def test_sync_only_when_armed(binary):
    stats = run_case(binary, "sync_armed")
    assert int(stats["hits"]) == 1


def test_sampling_phase(binary):
    run_case(binary, "phase_align", seed=2)


def test_full_fifo_drops_ticks(binary):
    stats = run_case(binary, "fifo_full", seed=3)
    assert int(stats["dropped"]) >= 12
    assert int(stats["taken"]) == int(stats["popped"])
    assert int(stats["full_moves"]) > 0


@pytest.mark.parametrize("seed", [4, 5, 6])
def test_random_traffic(binary, seed):
    stats = run_case(binary, "random_traffic", seed=seed)
    assert int(stats["taken"]) == int(stats["popped"])
    assert int(stats["dropped"]) > 0
    assert int(stats["full_moves"]) > 0


def test_no_sampling_in_reset(binary):
    run_case(binary, "reset_no_sample", seed=7)


def test_first_tick_after_reset(binary):
    run_case(binary, "first_cycle_after_reset", seed=8)


def test_reset_mid_traffic(binary):
    run_case(binary, "reset_mid_traffic", seed=9)


def test_start_clears_fifo(binary):
    run_case(binary, "start_clears", seed=10)


@pytest.mark.parametrize("words,seed", [("zero", 11), ("random", 12), ("random", 13)])
def test_lbist_only_takes_no_word(binary, words, seed):
    stats = run_case(binary, "lbist_only", seed=seed, args=[f"+words={words}"])
    assert int(stats["only_taken"]) == 0
    assert int(stats["only_dropped"]) == 0
    assert int(stats["only_avail"]) == 0
    assert int(stats["hits"]) == 2
    assert int(stats["taken"]) > 0
    assert int(stats["taken"]) == int(stats["popped"])
