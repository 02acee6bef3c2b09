"""Cycle count and signatures of an LBIST session with deterministic top-up."""

import argparse

from . import cubes
from .session import SessionConfig, build_stream, run_session

CLOCK_HZ = 333e6


def lbist_session(lbist_patterns, topup, name="uniform", chain_count=256, chain_length=1024, only=False,
                  pipe=0, hold=0):
    stream_seed, lbist_seed = cubes.seeds()
    config = SessionConfig(stream_seed=stream_seed, lbist_seed=lbist_seed, lbist_patterns=lbist_patterns,
                           lbist_only=only, pipe=pipe, lbist_hold=hold)
    # an LBIST-only session still takes its geometry from the active profile
    encoding = build_stream(cubes.cube_set(name, max(topup, 1), chain_count, chain_length), config)
    return run_session(config, encoding.bits, encoding.profiles, keep=False)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="lnl_model.lbist_session")
    parser.add_argument("--lbist", type=int, default=4096)
    parser.add_argument("--topup", type=int, default=8)
    parser.add_argument("--set", choices=("uniform", "cone"), default="uniform")
    parser.add_argument("--chains", type=int, default=256)
    parser.add_argument("--length", type=int, default=1024)
    parser.add_argument("--only", action="store_true", help="LBIST only, no stream phase")
    parser.add_argument("--pipe", type=int, default=0, help="SE_TIMING.pipe, 0 to 4")
    parser.add_argument("--hold", type=int, default=0, choices=range(4), help="LBIST.hold, the hold rate k")
    args = parser.parse_args(argv)
    result = lbist_session(args.lbist, args.topup, args.set, args.chains, args.length, args.only, args.pipe,
                           args.hold)
    timing = result.timing
    topup = "no stream phase" if args.only else f"{args.topup} {args.set} top-up patterns"
    print(f"{args.lbist} LBIST patterns at k = {args.hold}, {topup}, at {args.chains} x {args.length}, "
          f"pipe {args.pipe}: "
          f"{timing.final_cycle} cycles ({timing.final_cycle / CLOCK_HZ * 1e3:.2f} ms), "
          f"{timing.stall_ticks} stall ticks, {timing.shift_ticks} shift ticks, "
          f"LBIST MISR {result.misr_lbist:016x}, final MISR {result.misr_final:016x}")


if __name__ == "__main__":
    main()
