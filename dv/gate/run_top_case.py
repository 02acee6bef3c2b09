"""One top-level session case on a synthesized netlist, in Verilator."""

import argparse
import json
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

from dv import sim  # noqa: E402

OUT = ROOT / "build" / "gate"
CASES = ROOT / "dv" / "tests" / "cases"

# Library cells that Yosys can't inline from Liberty, simulated from our own model
CELL_MODELS = [ROOT / "dv" / "gate" / "ICGx1_ASAP7_75t_R.sv"]

BUILDS = {
    "tester": dict(top="lnl_top_tester", netlist=ROOT / "build" / "synth" / "lnl_top_tester.v",
                   file_list="rtl/lnl_tester.f", testbench="lnl_tb_top", testbench_list="dv/top/lnl_tb.f",
                   synth="make synth"),
    "infield": dict(top="lnl_top_infield", netlist=ROOT / "build" / "synth_infield" / "lnl_top_infield.v",
                    file_list="rtl/lnl_infield.f", testbench="lnl_tb_infield_top",
                    testbench_list="dv/top_infield/lnl_tb_infield.f", synth="make synth-infield"),
}


def macro_models(file_list):
    """Simulation models of the platform macros that the netlist instantiates, from the RTL list."""
    return [path for path in sim.file_list(file_list) if pathlib.Path(path).stem.startswith("fakeregfile")]


def tester_case(name):
    """A case of test_top_sessions.py, test_top_diagnosis.py, test_top_test_points.py or test_top_holds.py."""
    import test_top_diagnosis
    import test_top_holds
    import test_top_sessions
    import test_top_test_points
    for tests in (test_top_sessions, test_top_diagnosis, test_top_test_points, test_top_holds):
        if name in tests.CASES:
            spec = tests.CASES[name]
            return spec, tests.write_case(spec, OUT / "cases" / name)
    sys.exit(f"no tester case {name}")


def infield_case(name):
    from dv.top_infield import lnl_tb_infield_cases
    spec = json.loads((CASES / "top_infield.json").read_text())[name]
    out = OUT / "cases" / name
    lnl_tb_infield_cases.write_case(spec, out)
    return spec, out


def flatten(build, flat):
    netlist = build["netlist"]
    if flat.exists() and flat.stat().st_mtime > netlist.stat().st_mtime:
        return
    env = {**os.environ, "TMPDIR": "/tmp", "LNL_GATE_TOP": build["top"], "LNL_GATE_NETLIST": str(netlist),
           "LNL_GATE_FLAT": str(flat)}
    subprocess.run(["yosys", "-q", "-l", str(flat.with_suffix(".log")), "-c",
                    str(ROOT / "dv" / "gate" / "flatten.tcl")], cwd=ROOT, check=True, env=env)


def check_masked(name, spec):
    """A case that must show masking on gates: X chains inside its chain count and compare unloads."""
    import test_top_sessions
    if not spec.get("compare"):
        sys.exit(f"{name} has no compare unload")
    chains = test_top_sessions.x_chains(spec["chains"]) if spec.get("x_chains") == "auto" else []
    if not chains:
        sys.exit(f"{name} has no X chains")
    print(f"{name}: X chains {chains}, masked by the case", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="+")
    parser.add_argument("--build", choices=sorted(BUILDS), default="tester")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--masked", action="append", default=[],
                        help="one of the cases that must hold X chains and compare unloads")
    parser.add_argument("--model", action="append", default=[], help="extra simulation model")
    args = parser.parse_args()
    build = BUILDS[args.build]
    if not build["netlist"].exists():
        sys.exit(f"no netlist {build['netlist']}: run {build['synth']}")
    OUT.mkdir(parents=True, exist_ok=True)

    start = time.monotonic()
    cases = {}
    for name in args.cases:
        spec, cases[name] = tester_case(name) if args.build == "tester" else infield_case(name)
        if name in args.masked:
            check_masked(name, spec)
    for name in set(args.masked) - set(cases):
        sys.exit(f"{name} is not among the cases run")

    flat = OUT / f"{build['top']}_flat.v"
    flatten(build, flat)
    models = [str(path) for path in CELL_MODELS] + macro_models(build["file_list"]) + args.model
    for model in models:
        if not pathlib.Path(model).exists():
            sys.exit(f"no simulation model {model}")

    # Binaries go under build/gate beside the flat netlist
    sim.BUILD = OUT
    binary = sim.build(f"{args.build}_netlist", build["testbench"],
                       [str(flat)] + models + sim.file_list(build["testbench_list"]),
                       extra=["--timescale", "1ns/1ps", "-Wno-UNOPTFLAT"])
    print(f"built in {time.monotonic() - start:.0f} s", flush=True)

    if args.build == "tester":
        from dv.top import lnl_tb_run as runner
    else:
        from dv.top_infield import lnl_tb_infield_run as runner
    for name, case in cases.items():
        began = time.monotonic()
        out = runner.run_case(binary, case, timeout=3600, seed=args.seed)
        print(out[-1500:])
        print(f"{args.build} netlist, {name}: passed in {time.monotonic() - began:.0f} s", flush=True)


if __name__ == "__main__":
    main()
