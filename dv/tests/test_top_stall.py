"""Stall overhead of the two seeded 2% cube sets, measured on the tester build.

The reference model predicts every tick, and the testbench reads STALLS and
SHIFTS back through the TAP and requires them to equal the prediction. The
figure printed is therefore the design's own count, and a set that stalls
for more than 20% of its shift ticks fails. It runs only with
LNL_STALL=1 in the environment (make stall), because 16 full-size patterns
take a few minutes per set.
"""

import json
import os
import pathlib
import subprocess
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_run  # noqa: E402

CASE_DIR = sim.BUILD_ROOT / "top" / "stall"
PATTERNS = int(os.environ.get("LNL_STALL_PATTERNS", "16"))
# Scan-enable stages (SE_TIMING.pipe) to measure at
PIPES = [int(pipe) for pipe in os.environ.get("LNL_STALL_PIPES", "0,4").split(",")]
TARGET = 0.20

pytestmark = pytest.mark.skipif(os.environ.get("LNL_STALL") != "1",
                                reason="stall measurement runs with LNL_STALL=1 (make stall)")


@pytest.fixture(scope="module")
def design():
    return lnl_tb_run.build_design()


def write_case(cube_set, pipe):
    out = CASE_DIR / f"{cube_set}_q{pipe}"
    args = [sys.executable, "-m", "lnl_model.cases", "top", "--seed", "1", "--cubes", cube_set,
            "--chains", "256", "--length", "1024", "--patterns", str(PATTERNS), "--pipe", str(pipe),
            "--capture", "cloud", "--out", str(out)]
    res = subprocess.run(args, cwd=ROOT / "dv" / "model", capture_output=True, text=True)
    assert res.returncode == 0, res.stdout + res.stderr
    return out


def los_launches(case_dir):
    lines = (case_dir / "events.txt").read_text().splitlines()
    captures = {int(line.split()[1]) for line in lines if line.startswith("capture ")}
    return [k for k in (int(line.split()[1]) for line in lines if line.startswith("shift ")) if k + 1 in captures]


def overhead(case_dir):
    status = json.loads((case_dir / "status.json").read_text())
    return status["stall_ticks"] / status["shift_ticks"]


# Every fourth pattern has an LOS code with one pulse per domain and every
# fourth another with uneven pulse counts, so Q moves the launches of half the
# patterns. The Q = 0 figure is printed beside the others from the model alone.
@pytest.mark.parametrize("pipe", PIPES)
@pytest.mark.parametrize("cube_set", ["uniform", "cone"])
def test_stall_overhead(design, cube_set, pipe):
    out = write_case(cube_set, pipe)
    assert los_launches(out), "the cube set has no LOS pattern"
    lnl_tb_run.run_case(design, out, timeout=3600)

    status = json.loads((out / "status.json").read_text())
    stalls, shifts = status["stall_ticks"], status["shift_ticks"]
    decoder, stream = status["decoder_bound_ticks"], status["stream_bound_ticks"]
    assert decoder + stream == stalls
    reference = CASE_DIR / f"{cube_set}_q0"
    if pipe and not (reference / "status.json").exists():
        write_case(cube_set, 0)
    beside = f", {100 * overhead(reference):.1f}% at Q = 0" if pipe else ""
    print(f"\n{cube_set}: 256 x 1024, {PATTERNS} patterns, Q = {pipe}, {len(los_launches(out))} LOS "
          f"launches: {stalls} stall ticks / {shifts} shift ticks = {100 * stalls / shifts:.1f}% stall "
          f"overhead (target 20%){beside}, read from the STALLS and SHIFTS registers; {decoder} "
          f"decoder-bound and {stream} stream-bound stall ticks by the model")
    assert stalls / shifts <= TARGET, f"{cube_set} at Q = {pipe}: stall target of 20% missed"
