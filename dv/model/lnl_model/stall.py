"""Stall overhead of the seeded cube sets from the cycle predictor."""

import argparse
import sys

from . import cubes
from .ingress import FillingIngress
from .profile import DEFAULT_DESCRIPTOR, Descriptor
from .session import SessionConfig, build_stream, run_session

TARGET = 0.20


def stall_figure(name, patterns, chain_count=256, chain_length=1024, pipe=0, los=False):
    stream_seed, _ = cubes.seeds()
    config = SessionConfig(stream_seed=stream_seed, pipe=pipe)
    stream = cubes.cube_set(name, patterns, chain_count, chain_length)
    if los:
        # capture code 1 is LOS on every domain, one pulse each
        config.descriptors = [DEFAULT_DESCRIPTOR, Descriptor(los=True).word()] + [DEFAULT_DESCRIPTOR] * 14
        for cube in stream:
            cube.capture_code = 1
    encoding = build_stream(stream, config)
    result = run_session(config, encoding.bits, encoding.profiles)
    return result, encoding


def unlimited_stalls(result, encoding):
    """Stall ticks of the same stream with the window topped up in every cycle."""
    return run_session(result.config, encoding.bits, encoding.profiles, ingress=FillingIngress()).timing.stall_ticks


def report(name, patterns, chain_count, chain_length, result, encoding):
    timing = result.timing
    counts = encoding.counts
    overhead = timing.stall_ticks / timing.shift_ticks
    capture = "LOS" if any(p.descriptor.los for p in result.patterns) else "LOC"
    return (f"{name}: {chain_count} x {chain_length}, {patterns} patterns, {capture}, pipe {timing.pipe}, "
            f"{timing.stall_ticks} stall ticks / {timing.shift_ticks} shift ticks = "
            f"{100 * overhead:.1f}% stall overhead (target {100 * TARGET:.0f}%, "
            f"{'met' if overhead <= TARGET else 'missed'}), "
            f"{timing.stream_bound_ticks} stream-bound and {timing.decoder_bound_ticks} decoder-bound stall ticks, "
            f"{unlimited_stalls(result, encoding)} stall ticks with an unlimited stream, "
            f"{counts['bits']} stream bits, {counts['codewords']} codewords, "
            f"{counts['failed_cluster']} failed clusters, {timing.row_cycles} codeword rows, "
            f"{timing.final_cycle} cycles")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="lnl_model.stall")
    parser.add_argument("--set", choices=("uniform", "cone"), action="append", required=True)
    parser.add_argument("--patterns", type=int, default=16)
    parser.add_argument("--chains", type=int, default=256)
    parser.add_argument("--length", type=int, default=1024)
    parser.add_argument("--pipe", type=int, default=0, help="SE_TIMING.pipe, 0 to 4")
    parser.add_argument("--los", action="store_true", help="LOS capture for every pattern")
    args = parser.parse_args(argv)
    missed = []
    for name in args.set:
        result, encoding = stall_figure(name, args.patterns, args.chains, args.length, args.pipe, args.los)
        print(report(name, args.patterns, args.chains, args.length, result, encoding), flush=True)
        if result.timing.stall_ticks / result.timing.shift_ticks > TARGET:
            missed.append(name)

    if missed:
        print(f"stall target of {100 * TARGET:.0f}% missed: {', '.join(missed)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
