"""Core word shape: each build's lane shape elaborates, and any other shape is rejected."""

import shutil
import subprocess

import pytest

from dv import sim

MESSAGE = "the tester build takes four 16-bit lanes, the in-field build one 64-bit lane"
BUILDS = {"tester": ("rtl/lnl_tester.f", 0, (16, 4)), "infield": ("rtl/lnl_infield.f", 1, (64, 1))}


def elaborate(build, width, lanes):
    listing, infield, _ = BUILDS[build]
    slang = shutil.which("slang")
    assert slang, "slang is not on PATH"
    cmd = [slang, *sim.file_list(listing), str(sim.ROOT / "dv/unit/core/tb_core_lanes.sv"),
           "--top", "tb_core_lanes", "-G", f"INFIELD={infield}", "-G", f"WORD_W={width}",
           "-G", f"WORD_LANES={lanes}"]
    res = subprocess.run(cmd, cwd=sim.ROOT, capture_output=True, text=True, timeout=300)
    return res.returncode, res.stdout + res.stderr


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_build_shape_elaborates(build):
    code, out = elaborate(build, *BUILDS[build][2])
    assert code == 0, out[-4000:]


@pytest.mark.parametrize("build", sorted(BUILDS))
@pytest.mark.parametrize("shape", [(16, 1), (64, 4)], ids=["16x1", "64x4"])
def test_other_shape_is_rejected(build, shape):
    code, out = elaborate(build, *shape)
    assert code != 0 and MESSAGE in out, out[-4000:]
