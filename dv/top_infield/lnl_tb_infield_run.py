"""Build and run helpers of the in-field testbench."""

import pathlib
import subprocess

from dv import sim

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
DESIGN_LIST = "rtl/lnl_infield.f"
CHECKER_LIST = "rtl/chk/lnl_chk_infield.f"


def cloud_table():
    subprocess.run(["make", "-s", "-C", str(ROOT / "dv" / "cloud")], check=True)
    return ROOT / "build" / "cloud" / "cloud_gates.txt"


def build_design():
    """Testbench around the in-field build with its bound checkers."""
    sources = sim.file_list(DESIGN_LIST)
    if (ROOT / CHECKER_LIST).exists():
        sources += sim.file_list(CHECKER_LIST)
    # the partition's reset synchronizer is in both lists
    testbench = [path for path in sim.file_list("dv/top_infield/lnl_tb_infield.f") if path not in sources]
    return sim.build("top_infield", "lnl_tb_infield_top", sources + testbench,
                     extra=["--timescale", "1ns/1ps"])


def run_case(binary, case_dir, scenario="session", seed=3, event_offset=None, second=None, timeout=1800,
             plusargs=(), third=None):
    args = [f"+case={case_dir}", f"+scenario={scenario}", f"+cloud_table={cloud_table()}", *plusargs]
    if event_offset is not None:
        args.append(f"+event_offset={event_offset}")
    if second is not None:
        args.append(f"+second_case={second}")
    if third is not None:
        args.append(f"+third_case={third}")
    return sim.run(binary, args, timeout=timeout, seed=seed)
