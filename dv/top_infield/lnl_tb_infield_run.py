"""Build and run helpers of the in-field testbench."""

import concurrent.futures
import pathlib
import subprocess

import pytest

from dv import sim
from dv.top_infield import lnl_tb_infield_cases

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
DESIGN_LIST = "rtl/lnl_infield.f"
CHECKER_LIST = "rtl/chk/lnl_chk_infield.f"
CASE_DIR = sim.BUILD_ROOT / "top_infield" / "cases"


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


def write_group(generate, items):
    return [generate(name, spec) for name, spec in items]


def write_cases(specs, generate, workers=2):
    """Write cases by generate(name, spec) in processes; return {name: outcome}.

    The model's cloud capture keeps one simulator per process, so cases are
    written in processes. Cases of one session build go to the same process,
    where the case writer computes their shared model runs once.
    """
    cloud_table()
    groups = {}
    for name, spec in specs.items():
        groups.setdefault(lnl_tb_infield_cases.session_key(spec), []).append((name, spec))
    # largest groups first, so that they start together
    batches = sorted(groups.values(), key=len, reverse=True)
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, min(workers, len(batches)))) as pool:
        written = pool.map(write_group, [generate] * len(batches), batches)
        return {name: outcome for batch in written for name, outcome in batch}


def module_fixtures(stamp, specs, generate, workers=2):
    """The cases and design fixtures of an in-field test module."""

    @pytest.fixture(scope="module")
    def cases():
        return sim.shared(stamp, lambda: write_cases(specs, generate, workers))

    @pytest.fixture(scope="module")
    def design():
        return build_design()

    return cases, design
