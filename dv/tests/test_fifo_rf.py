"""Register-file FIFO against a queue model, on the macro's simulation model."""

import pytest

from dv import sim

SOURCES = [
    "rtl/lnl_storage.sv",
    "rtl/lnl_fifo.sv",
    "rtl/fakeregfile_64x64.sv",
    "rtl/lnl_rf_storage.sv",
    "rtl/lnl_rf_fifo.sv",
    "rtl/chk/lnl_rf_fifo_chk.sv",
    "dv/unit/fifo/lnl_rf_fifo_tb.sv",
]

# Command FIFO entry (command and literal) at full depth, and the smallest depth
SHAPES = {"cmd_entry": (106, 64), "depth4": (64, 4)}


def binary(shape):
    width, depth = SHAPES[shape]
    return sim.build(f"rf_fifo_{shape}", "lnl_rf_fifo_tb", [str(sim.ROOT / s) for s in SOURCES],
                     extra=["--timescale", "1ns/1ps", f"-GWIDTH={width}", f"-GDEPTH={depth}"])


def run_case(shape, test, seed, cycles=20000):
    out = sim.run(binary(shape), [f"+test={test}", f"+seed={seed}", f"+cycles={cycles}"],
                  seed=seed)
    stats = {}
    for line in out.splitlines():
        if line.startswith("STATS"):
            stats.update(item.split("=") for item in line.split()[1:])
    assert stats, out[-2000:]
    return {key: int(value) for key, value in stats.items()}


@pytest.mark.parametrize("shape", sorted(SHAPES))
def test_fifo_rf_short_cases(shape):
    stats = run_case(shape, "directed", seed=1)
    depth = SHAPES[shape][1]
    assert stats["push_empty"] > 0
    assert stats["push_one_then_pop"] > 0
    assert stats["both_at_one"] > 0
    assert stats["both_at_two"] > 0
    assert stats["full_seen"] > 0
    assert stats["refused_push"] > 0
    assert stats["refused_pop"] > 0
    assert stats["clears"] > 0
    assert stats["longest_pop_run"] >= depth


@pytest.mark.parametrize("shape", sorted(SHAPES))
@pytest.mark.parametrize("seed", [11, 12, 13])
def test_fifo_rf_random(shape, seed):
    stats = run_case(shape, "random", seed=seed)
    assert stats["pushes"] > 5000
    assert stats["full_seen"] > 0
    assert stats["both_at_one"] > 0
    assert stats["both_at_two"] > 0
    assert stats["clears"] > 0
