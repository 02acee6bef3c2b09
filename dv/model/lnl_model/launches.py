"""LOS launches against the launch forecast's rows, and the search for named corner cases."""

import argparse
import json

from . import cases, cubes

# ready cycle r of the last slice against L - pipe
ROWS = (-2, -1, 0, 1)
ROW_NAMES = {-2: "before_c", -1: "at_c", 0: "after_c", 1: "two_after_c"}


def expected_late(pipe, row):
    """Launch delay of a decoder-bound row, 0 for L and 4 for L + 4."""
    if pipe == 1:
        return 0 if row <= -1 else 4
    return 0 if row <= 0 else 4


def load_pulses(timing):
    """Pulse and slice number of every load shift, by (pattern, slice)."""
    loads = [(load, pulse) for pulse, load, _ in timing.shifts if load is not None]
    return {load: (pulse, number) for number, (load, pulse) in enumerate(loads)}


def row_of(result, forecast):
    """Row of a forecast, from the cycle its launch slice became ready, or None."""
    timing = result.timing
    last = (forecast.pattern, result.patterns[forecast.pattern].length - 1)
    loads = load_pulses(timing)
    if last not in loads or loads[last][1] >= len(timing.ready_cycles):
        return None
    row = timing.ready_cycles[loads[last][1]] - (forecast.launch - timing.pipe)
    return row if row in ROWS else None


def row_shape(forecast, row):
    """The forecast sees what the row describes: a full slot, then one missing
    cluster whose command heads the FIFO, then one whose command is not there."""
    if row <= -1:
        return forecast.missing == 0
    if row == 0:
        return forecast.missing == 1 and forecast.fill == 1 and not forecast.head_pattern
    return forecast.missing == 1 and forecast.fill is None


def launch_pulse(result, pattern):
    loads = load_pulses(result.timing)
    return loads[(pattern, result.patterns[pattern].length - 1)][0]


def find_forecast(result, corner):
    """The forecast of the corner's pattern that reaches the corner, or None."""
    for forecast in result.timing.forecasts:
        if forecast.pattern != corner["pattern"]:
            continue
        if "row" in corner:
            row = row_of(result, forecast)
            if row == corner["row"] and row_shape(forecast, row):
                return forecast
        elif forecast.head_pattern and forecast.committed == corner["committed"]:
            return forecast
    return None


def corners_of(result):
    """Every corner that the session's LOS patterns reach."""
    found = []
    for forecast in result.timing.forecasts:
        row = row_of(result, forecast)
        if row is not None and row_shape(forecast, row):
            found.append(dict(pattern=forecast.pattern, row=row))
        if forecast.head_pattern:
            found.append(dict(pattern=forecast.pattern, committed=forecast.committed))
    return found


def corner_name(pipe, corner):
    if "row" in corner:
        return f"los_pipe{pipe}_ready_{ROW_NAMES[corner['row']]}"
    return f"los_length1_pipe{pipe}_pattern_head_" + ("commits" if corner["committed"] else "waits")


def case_result(argv):
    """The model's session for the options of a top case, without writing files."""
    args = cases.case_parser().parse_args(argv + ["--out", ""])
    _, config, encoding, capture = cases.make_session(args)
    return cases.run_session(config, encoding.bits, encoding.profiles, capture=capture, report_errors=True)


def search(pipe, seeds, base, wanted):
    """The first seed that reaches each wanted corner name, as named cases."""
    named = {}
    for seed in seeds:
        argv = base + ["--seed", str(seed), "--pipe", str(pipe)]
        result = case_result(argv)
        if result.timing.error_code:
            continue
        for corner in corners_of(result):
            name = corner_name(pipe, corner)
            if name in wanted and name not in named:
                named[name] = dict(pipe=pipe, **corner, args=argv)
        if len(named) == len(wanted):
            break
    return named


def named_corners():
    """Ready-cycle rows in launch_corners.json, chain-length-1 pattern heads in launch_pattern_heads.json."""
    return json.loads((cubes.CASES / "launch_corners.json").read_text())


def named_pattern_heads():
    return json.loads((cubes.CASES / "launch_pattern_heads.json").read_text())


def main(argv=None):
    parser = argparse.ArgumentParser(prog="lnl_model.launches")
    parser.add_argument("--pipe", type=int, action="append", required=True)
    parser.add_argument("--seeds", type=int, default=100, help="seeds tried from 1")
    parser.add_argument("--length1", action="store_true", help="look for the pattern-command corners")
    parser.add_argument("case", nargs=argparse.REMAINDER, help="top case options without seed and pipe")
    args = parser.parse_args(argv)
    base = ["top"] + [a for a in args.case if a != "--"]
    found = {}
    for pipe in args.pipe:
        if args.length1:
            wanted = {corner_name(pipe, dict(committed=c)) for c in (True, False)}
        else:
            wanted = {corner_name(pipe, dict(row=row)) for row in ROWS}
        named = search(pipe, range(1, args.seeds + 1), base, wanted)
        found.update(named)
        for name in sorted(wanted - set(named)):
            found[name] = None
    print(json.dumps(found, indent=1))


if __name__ == "__main__":
    main()
