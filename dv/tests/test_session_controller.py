"""Session controller: phase, start, errors, golden compares, counters and reset."""

import pytest

from dv import sim


@pytest.fixture(scope="module")
def binary():
    return sim.build("resp_session", "tb_session", sim.file_list("dv/unit/session/session.f"),
                     extra=["--timescale", "1ns/10ps"])


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_session_controller(binary, seed):
    out = sim.run(binary, seed=seed)
    assert "sessions run:" in out
