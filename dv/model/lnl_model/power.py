"""Shift-power figures of the seeded cube sets and of LBIST."""

import argparse
import pathlib
import sys
import time

import numpy as np

from . import cubes
from .cloud import cloud_capture
from .encoder import STALL_TARGET, load_toggles
from .session import SessionConfig, build_stream, run_session
from .toggles import session_toggles

BUDGET = 0.20
STREAM_MODES = (
    ("pseudorandom", {}),
    ("toggle-aware", {"toggle_aware": True}),
    (f"toggle-aware, B = {100 * BUDGET:.0f}%", {"budget": BUDGET}),
)
LBIST_RATES = (0, 1, 2, 3)
OUT = pathlib.Path(__file__).resolve().parents[3] / "build" / "power" / "power.txt"


def shift_toggles(result):
    """Cells that change at every shift pulse, and the pattern each pulse
    belongs to: the pattern it loads, or the one it unloads when it loads none."""
    counts = [count for _, count in session_toggles(result)]
    owners = [load[0] if load is not None else unload[0] for _, load, unload in result.timing.shifts]
    return np.array(counts, dtype=np.int64), np.array(owners, dtype=np.int64)


def figures(result, patterns, encoding=None):
    """One table row's figures from a session of the given pattern indices."""
    rates = []
    for index in patterns:
        pattern = result.patterns[index]
        count = result.loaded_chain_counts[index]
        rates.append(load_toggles(result.slices[index], count) / ((pattern.length - 1) * count))
    counts, owners = shift_toggles(result)
    chosen = np.isin(owners, patterns)
    per_pattern = [counts[owners == index].mean() for index in patterns]
    timing = result.timing
    row = {
        "patterns": len(patterns),
        "load_average": float(np.mean(rates)),
        "load_worst": float(np.max(rates)),
        "shift_average": float(counts[chosen].mean()),
        "shift_worst_pattern": float(np.max(per_pattern)),
        "shift_peak": int(counts[chosen].max()),
        "stall": timing.stall_ticks / timing.shift_ticks,
        "bits": None,
        "over_budget": None,
    }
    if encoding is not None:
        row["bits"] = encoding.counts["bits"] / len(patterns)
        power = encoding.power
        if power is not None and power.budget is not None:
            over = power.over_budget
            forced = [power.forced[i] / power.pairs[i] for i in over]
            row["over_budget"] = (len(over), float(np.mean(forced)) if over else 0.0, power.refills,
                                  power.stall_limited)
    return row


def stall_of(config):
    def stall(encoding):
        timing = run_session(config, encoding.bits, encoding.profiles, keep=False).timing
        return timing.stall_ticks / timing.shift_ticks
    return stall


def stream_rows(name, count, chain_count, chain_length, log):
    stream_seed, _ = cubes.seeds()
    config = SessionConfig(stream_seed=stream_seed)
    rows = []
    encodings = []
    for mode, options in STREAM_MODES:
        start = time.time()
        patterns = cubes.cube_set(name, count, chain_count, chain_length)
        if "budget" in options:
            options = dict(options, stall_of=stall_of(config))
        encoding = build_stream(patterns, config, capture=cloud_capture, **options)
        result = run_session(config, encoding.bits, encoding.profiles, capture=cloud_capture)
        for index, (seen, placed) in enumerate(zip(result.slices, encoding.slices)):
            assert np.array_equal(seen, placed), f"{name}, {mode}: pattern {index} decodes to other slices"
        for index, (cube, seen) in enumerate(zip(patterns, result.slices)):
            lost = (seen[:, :chain_count] ^ cube.value) & cube.care
            assert not lost.any(), f"{name}, {mode}: pattern {index} loses {int(lost.sum())} care bits"
        row = figures(result, list(range(count)), encoding)
        row.update(set=name, mode=mode)
        rows.append(row)
        encodings.append(encoding)
        log(f"{name}, {mode}: {time.time() - start:.0f} s")
    return rows, encodings[0].profiles[0]


def lbist_rows(count, profile, log):
    stream_seed, lbist_seed = cubes.seeds()
    rows = []
    for rate in LBIST_RATES:
        start = time.time()
        config = SessionConfig(stream_seed=stream_seed, lbist_seed=lbist_seed, lbist_patterns=count,
                               lbist_hold=rate, lbist_only=True)
        result = run_session(config, np.zeros(0, dtype=np.uint8), [profile], capture=cloud_capture)
        row = figures(result, list(range(count)))
        row.update(set="LBIST", mode=f"k = {rate}")
        rows.append(row)
        log(f"LBIST, k = {rate}: {time.time() - start:.0f} s")
    return rows


def percent(value):
    return f"{100 * value:.1f}%"


def table(rows):
    head = ("Set", "Fill", "Load toggle rate avg", "worst", "Shift toggles avg", "worst pattern", "peak",
            "Stall", "Bits per pattern", "Over budget (forced part, refills)")
    lines = []
    for row in rows:
        over = row["over_budget"]
        if over is None:
            budget = "-"
        else:
            budget = f"{over[0]} ({percent(over[1])}, {over[2]}{', stall-limited' if over[3] else ''})"
        lines.append((row["set"], row["mode"], percent(row["load_average"]), percent(row["load_worst"]),
                      f"{row['shift_average']:.0f}", f"{row['shift_worst_pattern']:.0f}", str(row["shift_peak"]),
                      percent(row["stall"]), "-" if row["bits"] is None else f"{row['bits']:.0f}", budget))
    widths = [max(len(line[i]) for line in [head] + lines) for i in range(len(head))]

    def text(line):
        return "  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip()

    return [text(head), text(tuple("-" * w for w in widths))] + [text(line) for line in lines]


def main(argv=None):
    parser = argparse.ArgumentParser(prog="lnl_model.power")
    parser.add_argument("--set", choices=("uniform", "cone"), action="append")
    parser.add_argument("--patterns", type=int, default=16)
    parser.add_argument("--lbist-patterns", type=int, default=16)
    parser.add_argument("--chains", type=int, default=256)
    parser.add_argument("--length", type=int, default=1024)
    parser.add_argument("--out", type=pathlib.Path, default=OUT)
    args = parser.parse_args(argv)
    sets = args.set or ["uniform", "cone"]

    def log(message):
        print(message, file=sys.stderr, flush=True)

    rows = []
    profile = None
    for name in sets:
        set_rows, profile = stream_rows(name, args.patterns, args.chains, args.length, log)
        rows.extend(set_rows)
    rows.extend(lbist_rows(args.lbist_patterns, profile, log))

    lines = [f"Shift power at {args.chains} x {args.length}: {args.patterns} patterns of each cube set "
             f"(every figure over all {args.patterns}), {args.lbist_patterns} LBIST patterns, "
             f"shift toggles over whole chains, load and response", ""]
    lines += table(rows)
    missed = [row for row in rows if row["set"] != "LBIST" and row["stall"] > STALL_TARGET]
    lines.append("")
    if missed:
        for row in missed:
            lines.append(f"Stall target of {percent(STALL_TARGET)} missed: {row['set']}, {row['mode']}, "
                         f"{percent(row['stall'])}")
    else:
        lines.append(f"Stall target of {percent(STALL_TARGET)} met in every stream mode")
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    if missed:
        sys.exit(1)


if __name__ == "__main__":
    main()
