"""Release identification at the pins of both builds: ID, VERSION and IDCODE.

The tester build is read through the TAP's register-access data register, and
its testbench checks IDCODE against 0x1A4E1C01 after power-up and after every
TAP reset. The in-field build is read over APB. In both, a write to VERSION is
refused, and a normal session runs between the reads.
"""

import json
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_run  # noqa: E402
from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases"
TESTER_CASE = "top_c1_l8_single_chain"
INFIELD_CASE = "infield_c130_l24_stream"

# Values of the specification's register map
REG_ID = 0x000
REG_VERSION = 0x03F
ID_VALUE = 0x4C4E4C31
VERSION_VALUE = 0x00010004

IDENTITY_READS = [
    f"read {REG_ID:03x} {ID_VALUE:08x} ffffffff",
    f"read {REG_VERSION:03x} {VERSION_VALUE:08x} ffffffff",
    f"refused {REG_VERSION:03x} 00020001",
    f"read {REG_VERSION:03x} {VERSION_VALUE:08x} ffffffff",
]


def add_reads(case_dir):
    """Put the identity reads ahead of the configuration and after the final checks."""
    for name, before in (("config.txt", True), ("final.txt", False)):
        path = case_dir / name
        lines = [line for line in path.read_text().splitlines() if line.strip()]
        lines = IDENTITY_READS + lines if before else lines + IDENTITY_READS
        path.write_text("\n".join(lines) + "\n")


def write_tester_case(out):
    spec = json.loads((CASES / "top_sessions.json").read_text())[TESTER_CASE]
    args = [sys.executable, "-m", "lnl_model.cases", "top", "--seed", str(spec["seed"]),
            "--chains", str(spec["chains"]), "--length", str(spec["length"]),
            "--patterns", str(spec["patterns"]), "--lbist", str(spec["lbist"]),
            "--capture", "cloud", "--out", str(out)]
    res = subprocess.run(args, cwd=ROOT / "dv" / "model", capture_output=True, text=True)
    assert res.returncode == 0, res.stdout + res.stderr
    return out


def test_version_tester():
    case_dir = write_tester_case(sim.BUILD_ROOT / "top" / "cases" / "version_tester")
    add_reads(case_dir)
    out = lnl_tb_run.run_case(lnl_tb_run.build_design(), case_dir)
    assert "session done" in out


def test_version_infield():
    lnl_tb_infield_run.cloud_table()
    spec = json.loads((CASES / "top_infield.json").read_text())[INFIELD_CASE]
    case_dir = sim.BUILD_ROOT / "top_infield" / "cases" / "version_infield"
    lnl_tb_infield_cases.write_case(spec, case_dir)
    add_reads(case_dir)
    lnl_tb_infield_run.run_case(lnl_tb_infield_run.build_design(), case_dir)
