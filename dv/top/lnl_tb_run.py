"""Build and run helpers of the top-level testbench."""

import pathlib
import subprocess
import sys

from dv import sim

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = sim.BUILD_ROOT / "top"


def cloud_table():
    subprocess.run(["make", "-s", "-C", str(ROOT / "dv" / "cloud")], check=True)
    return ROOT / "build" / "cloud" / "cloud_gates.txt"


def testbench_sources(design=()):
    """The testbench list without the design's own files, which the partition's
    reset synchronizer shares with an RTL build. A netlist build keeps it."""
    return [path for path in sim.file_list("dv/top/lnl_tb.f") if path not in design]


def build_stub():
    """Testbench around the stand-in top, for bring-up of the models."""
    sources = [str(ROOT / "rtl" / "lnl_pkg.sv"), str(HERE / "stub" / "lnl_top_tester.sv")]
    return sim.build("top_stub", "lnl_tb_top", sources + testbench_sources(),
                     extra=["--timescale", "1ns/1ps"])


def build_design():
    """Testbench around the tester build with its bound checkers."""
    sources = sim.file_list("rtl/lnl_tester.f")
    checkers = ROOT / "rtl" / "chk" / "lnl_chk.f"
    if checkers.exists():
        sources += sim.file_list("rtl/chk/lnl_chk.f")
    return sim.build("top_tester", "lnl_tb_top", sources + testbench_sources(sources),
                     extra=["--timescale", "1ns/1ps"])


def run_case(binary, case_dir, scenario="normal", seed=3, event_offset=None, timeout=1800,
             plusargs=(), next_case=None, third_case=None):
    args = [f"+case={case_dir}", f"+scenario={scenario}", f"+cloud_table={cloud_table()}",
            *plusargs]
    if next_case is not None:
        args.append(f"+next_case={next_case}")
    if third_case is not None:
        args.append(f"+third_case={third_case}")
    if event_offset is not None:
        args.append(f"+event_offset={event_offset}")
    return sim.run(binary, args, timeout=timeout, seed=seed)
