"""Merge the coverage data of a run and check line, branch and cover-point goals."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
GOAL = 90.0
ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def read_exclusions(path):
    excluded = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(maxsplit=2)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) > 1 else None
        if len(fields) < 3 or not match or not (ROOT / fields[0]).is_file():
            sys.exit(f"{path.name}:{number}: need an rtl file, a line range and a reason")
        first = int(match.group(1))
        excluded.append((fields[0], set(range(first, int(match.group(2) or first) + 1))))
    return excluded


def relative(path):
    path = pathlib.Path(path).resolve()
    return path.relative_to(ROOT).as_posix() if path.is_relative_to(ROOT) else str(path)


def read_lines(info):
    lines = collections.defaultdict(dict)
    source = None
    for line in info.read_text().splitlines():
        tag, _, value = line.partition(":")
        if tag == "SF":
            source = relative(value)
        elif tag == "DA":
            number, count = map(int, value.split(",")[:2])
            lines[source][number] = lines[source].get(number, 0) + count
    return lines


def read_points(merged):
    """Branch and user points, summed over instances."""
    branches = collections.defaultdict(dict)
    points = {}
    for line in merged.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        count = int(match.group(2))
        source = relative(fields["f"])
        # Arms of if, case and ?: are branches, whatever type Verilator files them under
        if fields.get("t") in ("branch", "line") and fields.get("o") in ARMS:
            key = (int(fields["l"]), fields.get("n"), fields.get("o"))
            branches[source][key] = branches[source].get(key, 0) + count
        elif fields.get("t") == "user":
            name = f"{pathlib.Path(source).name}:{fields['l']} {fields.get('o', '')}"
            points[name] = points.get(name, 0) + count
    return branches, points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default=ROOT / "build" / "coverage" / "data", type=pathlib.Path)
    parser.add_argument("--out", default=ROOT / "build" / "coverage", type=pathlib.Path)
    parser.add_argument("--exclusions", default=ROOT / "dv" / "coverage" / "exclusions.txt",
                        type=pathlib.Path)
    args = parser.parse_args()

    runs = sorted(args.data.glob("*.dat"))
    if not runs:
        sys.exit(f"no coverage data in {args.data}")
    merged = args.out / "merged.dat"
    info = args.out / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, runs)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, stdout=subprocess.DEVNULL)

    lines = read_lines(info)
    branches, points = read_points(merged)
    excluded = collections.defaultdict(set)
    failures = []
    for source, numbers in read_exclusions(args.exclusions):
        excluded[source] |= numbers
        counts = [count for number, count in lines.get(source, {}).items() if number in numbers]
        if not counts or any(counts):
            failures.append(f"exclusion {source} {min(numbers)} has no point or was hit")
    units = sorted(source for source in set(lines) | set(branches)
                   if re.fullmatch(r"rtl/[^/]+\.sv", source))
    # A file with procedural code and no points means a build was left out
    expected = [path.relative_to(ROOT).as_posix() for path in sorted((ROOT / "rtl").glob("*.sv"))
                if re.search(r"\balways\w*\b", path.read_text())]
    missing = [path for path in expected if path not in lines]

    totals = [0, 0, 0, 0]
    uncovered = []
    print(f"{'Unit':36} {'Lines':>15} {'Branches':>15}")
    for source in units:
        skip = excluded.get(source, set())
        line_set = {number: count for number, count in lines[source].items() if number not in skip}
        branch_set = {key: count for key, count in branches[source].items() if key[0] not in skip}
        figures = [sum(1 for count in line_set.values() if count), len(line_set),
                   sum(1 for count in branch_set.values() if count), len(branch_set)]
        totals = [a + b for a, b in zip(totals, figures)]
        uncovered += [f"{source}:{number} line" for number, count in line_set.items() if not count]
        uncovered += [f"{source}:{key[0]} {key[2]}" for key, count in branch_set.items()
                      if not count]
        print(f"{source:36} {figures[0]:5}/{figures[1]:<5} {percent(*figures[:2]):5.1f}%"
              f" {figures[2]:5}/{figures[3]:<5} {percent(*figures[2:]):5.1f}%")
    line_pct, branch_pct = percent(*totals[:2]), percent(*totals[2:])
    print(f"{'Total':36} {totals[0]:5}/{totals[1]:<5} {line_pct:5.1f}%"
          f" {totals[2]:5}/{totals[3]:<5} {branch_pct:5.1f}%")

    (args.out / "uncovered.txt").write_text("".join(f"{item}\n" for item in sorted(uncovered)))
    unhit = sorted(name for name, count in points.items() if not count)
    print(f"Cover points: {len(points) - len(unhit)} of {len(points)} hit")
    for name, count in sorted(points.items()):
        print(f"  {name:50} {count}")

    if missing:
        failures.append("no coverage data for " + ", ".join(missing))
    if line_pct < GOAL:
        failures.append(f"line coverage {line_pct:.1f}% is below {GOAL:.0f}%")
    if branch_pct < GOAL:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {GOAL:.0f}%")
    if not points or unhit:
        failures.append("cover points not hit")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
