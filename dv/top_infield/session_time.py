#!/usr/bin/env python3
"""In-field session time: LBIST patterns plus top-up at full size, the design against the model."""

import argparse
import pathlib
import re
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402

CLOCK_HZ = 333e6
# the session runs a few hundred cycles after configuration
CYCLE_MARGIN = 200_000


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lbist", type=int, default=4096)
    parser.add_argument("--topup", type=int, default=8)
    parser.add_argument("--set", choices=("uniform", "cone"), default="uniform")
    parser.add_argument("--chains", type=int, default=256)
    parser.add_argument("--length", type=int, default=1024)
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--lbist-hold", type=int, default=0, choices=range(4), help="LBIST.hold, the hold rate k")
    args = parser.parse_args(argv)

    spec = dict(seed=args.seed, chains=args.chains, length=args.length, patterns=args.topup,
                lbist=args.lbist, cubes=args.set, light=True, lbist_hold=args.lbist_hold)
    case_dir = sim.BUILD_ROOT / "top_infield" / f"session_time_k{args.lbist_hold}"
    began = time.time()
    result = lnl_tb_infield_cases.write_case(spec, case_dir)
    print(f"model: {args.lbist} LBIST patterns at k = {args.lbist_hold} + {args.topup} {args.set} top-up "
          f"patterns at {args.chains} x {args.length}: {result.cycles} cycles "
          f"({result.cycles / CLOCK_HZ * 1e3:.2f} ms), {'pass' if result.passed else 'fail'}, "
          f"predicted in {time.time() - began:.0f} s")

    began = time.time()
    design = lnl_tb_infield_run.build_design()
    out = lnl_tb_infield_run.run_case(design, case_dir, timeout=6 * 3600,
                                      plusargs=[f"+max_cycles={result.cycles + CYCLE_MARGIN}"])
    pulses = re.search(r"(\d+) shift and (\d+) capture pulses", out)
    print(f"design: {result.cycles} cycles to the cycle, {int(pulses.group(1)) + int(pulses.group(2))} "
          f"pulse cycles, simulated in {time.time() - began:.0f} s")


if __name__ == "__main__":
    main()
