"""Response checker and failure log: logging, overflow, dropped count, pop and clear."""

import pytest

from dv import sim


@pytest.fixture(scope="module")
def binary():
    return sim.build("resp_fail_log", "tb_fail_log", sim.file_list("dv/unit/session/fail_log.f"),
                     extra=["--timescale", "1ns/10ps"])


@pytest.mark.parametrize("seed", [1, 2])
def test_fail_log(binary, seed):
    out = sim.run(binary, seed=seed)
    assert "mismatches logged:" in out
