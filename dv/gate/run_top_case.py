"""One top-level session case on the synthesized netlist, in Verilator."""

import argparse
import json
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402

OUT = ROOT / "build" / "gate"
NETLIST = ROOT / "build" / "synth" / "lnl_top_tester.v"
FLAT = OUT / "lnl_top_tester_flat.v"


def generate(name):
    spec = json.loads((ROOT / "dv" / "tests" / "cases" / "top_sessions.json").read_text())[name]
    out = OUT / "cases" / name
    args = [sys.executable, "-m", "lnl_model.cases", "top", "--seed", str(spec["seed"]),
            "--chains", str(spec["chains"]), "--length", str(spec["length"]),
            "--patterns", str(spec["patterns"]), "--capture", "cloud", "--out", str(out)]
    for flag in ("lbist", "setup", "hold"):
        if flag in spec:
            args += [f"--{flag}", str(spec[flag])]
    for flag in ("swap", "compare", "fail_last"):
        if spec.get(flag):
            args.append("--" + flag.replace("_", "-"))
    if spec.get("x_chains"):
        sys.exit(f"{name}: X chains are not handled here")
    subprocess.run(args, cwd=ROOT / "dv" / "model", check=True)
    return out


def flatten():
    if FLAT.exists() and FLAT.stat().st_mtime > NETLIST.stat().st_mtime:
        return
    subprocess.run(["yosys", "-q", "-l", str(OUT / "flatten.log"), "-c",
                    str(ROOT / "dv" / "gate" / "flatten.tcl")],
                   cwd=ROOT, check=True, env={**os.environ, "TMPDIR": "/tmp"})


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", nargs="?", default="top_c1_l8_single_chain")
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    if not NETLIST.exists():
        sys.exit("no netlist: run make synth")
    OUT.mkdir(parents=True, exist_ok=True)

    start = time.monotonic()
    case = generate(args.case)
    flatten()
    subprocess.run(["make", "-s", "-C", str(ROOT / "dv" / "cloud"), f"OUT={OUT / 'cloud'}"],
                   check=True)
    sim.BUILD = OUT
    binary = sim.build("top_netlist", "lnl_tb_top",
                       [str(FLAT)] + sim.file_list("dv/top/lnl_tb.f"),
                       extra=["--timescale", "1ns/1ps", "-Wno-UNOPTFLAT"])
    built = time.monotonic()
    print(f"built in {built - start:.0f} s", flush=True)

    out = sim.run(binary, [f"+case={case}", "+scenario=normal",
                           f"+cloud_table={OUT / 'cloud' / 'cloud_gates.txt'}"],
                  timeout=3600, seed=args.seed)
    print(out[-2000:])
    print(f"ran in {time.monotonic() - built:.0f} s")


if __name__ == "__main__":
    main()
