#!/usr/bin/env python3
"""Sign-off table of a layout run, read from the flow's reports and logs."""

import argparse
import json
import pathlib
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"

# Steps whose logs must all be there, in flow order
STEPS = [
    "1_1_yosys_canonicalize", "1_2_yosys", "1_synth", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
    "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
    "5_3_fillcell", "6_1_fill", "6_1_merge", "6_report",
]

ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB\.$", re.MULTILINE)
RPT_LINE = re.compile(r"^([^:]+): (.+)$")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path}: missing")
    return path.read_text(errors="replace")


def report(path):
    """A report of ours: one "name: value" per line."""
    values = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        match = RPT_LINE.match(line)
        if not match:
            raise Missing(f"{path}:{number}: line not parsed: {line!r}")
        values[match.group(1)] = match.group(2).strip()
    return values


def metric(path, key):
    try:
        values = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise Missing(f"{path}: not parsed ({error})") from error
    if key not in values:
        raise Missing(f"{path}: no {key}")
    return values[key]


def slack(values, key, path):
    if key not in values:
        raise Missing(f"{path}: no {key}")
    text = values[key]
    if text == "none":
        return None
    try:
        return float(text)
    except ValueError as error:
        raise Missing(f"{path}: {key} not a number: {text!r}") from error


def design(run, nickname, block):
    logs = run / "logs" / PLATFORM / nickname / VARIANT
    reports = run / "reports" / PLATFORM / nickname / VARIANT
    final_path = reports / "lnl_final.rpt"
    cts_path = reports / "lnl_cts.rpt"
    final = report(final_path)
    cts = report(cts_path)
    row = {}
    failures = []

    # Timing
    for key in ("setup wns WC", "setup tns WC", "hold wns BC", "hold tns BC"):
        row[key] = slack(final, key, final_path)
        if row[key] is None:
            failures.append(f"{key}: no constrained path")
        elif row[key] < 0:
            failures.append(f"{key} {row[key]} ps")
    row["hold margin"] = final.get("hold margin")
    if row["hold margin"] is None:
        raise Missing(f"{final_path}: no hold margin")
    for key in ("clock skew WC", "clock skew BC"):
        row[key] = slack(final, key, final_path)
        if row[key] is None:
            raise Missing(f"{final_path}: {key} not found in the skew report")

    # Across the block edge, after routing and against the abstract before it
    crossing = [key for key in final if key.startswith(("into ", "out of ", "path "))]
    if "hardened blocks" not in final and not crossing:
        raise Missing(f"{final_path}: no block crossing section")
    for key in crossing:
        if "no pin matches" in final[key]:
            raise Missing(f"{final_path}: {key}: {final[key]}")
        row[key] = slack(final, key, final_path)
        row[key + " before routing"] = slack(cts, key, cts_path)
        if row[key] is None or row[key] < 0:
            failures.append(f"{key} {row[key]} ps")
    if "loop" in final:
        if final["loop"] != "not in this layout":
            raise Missing(f"{final_path}: loop: {final['loop']}")
    else:
        row["loop setup WC"] = slack(final, "loop setup WC", final_path)
        if row["loop setup WC"] is None or row["loop setup WC"] < 0:
            failures.append(f"decoder loop {row['loop setup WC']} ps")

    # Counts
    for key in ("cells", "flops", "macros", "clock gates"):
        if key not in final or not final[key].isdigit():
            raise Missing(f"{final_path}: no count of {key}")
        row[key] = int(final[key])

    # Routing, antennas and the power grid
    row["DRC"] = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    if row["DRC"]:
        failures.append(f"{row['DRC']} routed DRC violations")
    row["antenna"] = sum(int(metric(logs / "5_2_route.json",
                                    f"detailedroute__antenna__violating__{kind}"))
                         for kind in ("nets", "pins"))
    if row["antenna"]:
        failures.append(f"{row['antenna']} antenna violations")
    for step in ("2_4_floorplan_pdn", "6_report"):
        text = read(logs / f"{step}.log")
        for net in ("VDD", "VSS"):
            if f"lnl grid check {net}: connected" not in text:
                raise Missing(f"{logs / step}.log: no grid check of {net}")
    row["power grid"] = "connected"

    row["utilization %"] = 100.0 * float(metric(logs / "6_report.json",
                                                "finish__design__instance__utilization"))
    row["area um2"] = float(metric(logs / "6_report.json", "finish__design__instance__area"))

    # Run time and peak memory over every step
    seconds = 0.0
    peak = 0
    for step in STEPS + (["generate_abstract"] if block else []):
        match = ELAPSED.search(read(logs / f"{step}.log"))
        if not match:
            raise Missing(f"{logs / step}.log: no elapsed time")
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak = max(peak, int(memory))
    row["run time min"] = seconds / 60
    row["peak memory GB"] = peak / 1024 / 1024
    return row, failures


def cell(value):
    if value is None:
        return "none"
    if isinstance(value, float):
        return f"{value:.1f}"
    return str(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", type=pathlib.Path, help="WORK_HOME of the layout run")
    args = parser.parse_args()

    # Blocks are named after their top, so they sort first
    log_root = args.run / "logs" / PLATFORM
    nicknames = sorted((path.name for path in log_root.glob("*") if path.is_dir()),
                       key=lambda name: (-name.count("_"), name))
    if not nicknames:
        sys.exit(f"signoff: no layout run under {log_root}")

    rows = {}
    failures = []
    try:
        for nickname in nicknames:
            block = any(nickname.startswith(top + "_") for top in nicknames)
            rows[nickname], failed = design(args.run, nickname, block)
            failures += [f"{nickname}: {text}" for text in failed]
    except Missing as error:
        sys.exit(f"signoff: {error}")

    keys = []
    for row in rows.values():
        keys += [key for key in row if key not in keys]
    width = max(len(key) for key in keys)
    columns = [max(len(name), 12) for name in rows]
    print(f"{'':{width}}  " + "  ".join(f"{name:>{size}}" for name, size in zip(rows, columns)))
    for key in keys:
        values = [cell(row[key]) if key in row else "-" for row in rows.values()]
        print(f"{key:{width}}  " + "  ".join(f"{v:>{size}}" for v, size in zip(values, columns)))

    if failures:
        print("\nNot met:\n  " + "\n  ".join(failures))
        sys.exit(2)
    print("\nEvery sign-off figure met")


if __name__ == "__main__":
    main()
