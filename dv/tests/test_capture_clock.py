"""At-speed capture clock controller: pulse counts, spacing, widths and resets."""

import re

import pytest

from dv import sim


@pytest.fixture(scope="module")
def output():
    binary = sim.build("seq_capture_clock", "tb_capture_clock",
                       sim.file_list("dv/unit/capture/capture.f"),
                       extra=["--timescale", "1ns/10ps"])
    return sim.run(binary)


def test_bursts_pass_through_and_resets(output):
    assert "TEST PASSED" in output


def test_enough_traffic(output):
    bursts, pulses = map(int, re.search(r"bursts (\d+), gated pulse cycles (\d+)", output).groups())
    assert bursts >= 400
    assert pulses >= 1000


def test_lint_clean():
    res = sim.subprocess.run(
        ["verilator", "--lint-only", "-Wall", "--top-module", "seq_lint_top",
         *sim.file_list("dv/unit/sequencer/lint.f")],
        cwd=sim.ROOT, capture_output=True, text=True)
    assert res.returncode == 0, res.stderr[-3000:]
