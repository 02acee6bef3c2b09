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
TARGET = 0.20

pytestmark = pytest.mark.skipif(os.environ.get("LNL_STALL") != "1",
                                reason="stall measurement runs with LNL_STALL=1 (make stall)")


@pytest.fixture(scope="module")
def design():
    return lnl_tb_run.build_design()


@pytest.mark.parametrize("cube_set", ["uniform", "cone"])
def test_stall_overhead(design, cube_set):
    out = CASE_DIR / cube_set
    args = [sys.executable, "-m", "lnl_model.cases", "top", "--seed", "1", "--cubes", cube_set,
            "--chains", "256", "--length", "1024", "--patterns", str(PATTERNS),
            "--capture", "cloud", "--out", str(out)]
    res = subprocess.run(args, cwd=ROOT / "dv" / "model", capture_output=True, text=True)
    assert res.returncode == 0, res.stdout + res.stderr
    lnl_tb_run.run_case(design, out, timeout=3600)

    status = json.loads((out / "status.json").read_text())
    stalls, shifts = status["stall_ticks"], status["shift_ticks"]
    decoder, stream = status["decoder_bound_ticks"], status["stream_bound_ticks"]
    assert decoder + stream == stalls
    print(f"\n{cube_set}: 256 x 1024, {PATTERNS} patterns, {stalls} stall ticks / {shifts} shift "
          f"ticks = {100 * stalls / shifts:.1f}% stall overhead (target 20%), read from the "
          f"STALLS and SHIFTS registers; {decoder} decoder-bound and {stream} stream-bound "
          f"stall ticks by the model")
    assert stalls / shifts <= TARGET, f"{cube_set}: stall target of 20% missed"
