"""Stall overhead of the seeded cube sets from the cycle predictor."""

import argparse

from . import cubes
from .session import SessionConfig, build_stream, run_session


def stall_figure(name, patterns, chain_count=256, chain_length=1024):
    stream_seed, _ = cubes.seeds()
    config = SessionConfig(stream_seed=stream_seed)
    encoding = build_stream(cubes.cube_set(name, patterns, chain_count, chain_length), config)
    result = run_session(config, encoding.bits, encoding.profiles)
    return result, encoding


def main(argv=None):
    parser = argparse.ArgumentParser(prog="lnl_model.stall")
    parser.add_argument("--set", choices=("uniform", "cone"), action="append", required=True)
    parser.add_argument("--patterns", type=int, default=16)
    parser.add_argument("--chains", type=int, default=256)
    parser.add_argument("--length", type=int, default=1024)
    args = parser.parse_args(argv)
    for name in args.set:
        result, encoding = stall_figure(name, args.patterns, args.chains, args.length)
        timing = result.timing
        counts = encoding.counts
        print(f"{name}: {args.chains} x {args.length}, {args.patterns} patterns, "
              f"{timing.stall_ticks} stall ticks / {timing.shift_ticks} shift ticks = "
              f"{100 * timing.stall_ticks / timing.shift_ticks:.1f}% stall overhead "
              f"(target 20%), {counts['bits']} stream bits, {counts['codewords']} codewords, "
              f"{counts['failed_cluster']} failed clusters, {timing.final_cycle} cycles")


if __name__ == "__main__":
    main()
