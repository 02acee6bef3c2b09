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
CHECKERS = ROOT / "rtl" / "chk"
COVER = re.compile(r"(?:\b(\w+)\s*:\s*)?\bcover\s+property\b")


def read_exclusions(path):
    """Line ranges of rtl files, and cover points of checkers, each with a reason."""
    excluded = []
    covers = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(maxsplit=2)
        if len(fields) < 3 or not (ROOT / fields[0]).is_file():
            sys.exit(f"{path.name}:{number}: need an rtl file, a line range or label and a reason")
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1])
        if match:
            first = int(match.group(1))
            excluded.append((fields[0], set(range(first, int(match.group(2) or first) + 1))))
        elif re.fullmatch(r"[A-Za-z_]\w*", fields[1]) and fields[0].startswith("rtl/chk/"):
            covers.append((pathlib.Path(fields[0]).name, fields[1]))
        else:
            sys.exit(f"{path.name}:{number}: need an rtl file, a line range or label and a reason")
    return excluded, covers


def scan_covers():
    """Every cover property of the bound checkers, by file and label."""
    found = {}
    unnamed = []
    for path in sorted(CHECKERS.glob("*.sv")):
        text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), path.read_text(),
                      flags=re.S)
        text = re.sub(r"//[^\n]*", "", text)
        for match in COVER.finditer(text):
            line = text.count("\n", 0, match.start()) + 1
            if match.group(1) is None:
                unnamed.append(f"{path.relative_to(ROOT).as_posix()}:{line}")
            else:
                found[(path.name, match.group(1))] = line
    return found, unnamed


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
    """Branch points and cover points, summed over instances."""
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
            key = (pathlib.Path(source).name, fields.get("o", ""))
            points[key] = points.get(key, 0) + count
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
    line_exclusions, cover_exclusions = read_exclusions(args.exclusions)
    for source, numbers in line_exclusions:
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
    # Cover points come from the checker sources, so a checker that no test
    # compiles shows up as missed instead of vanishing from the count
    declared, unnamed = scan_covers()
    for key in cover_exclusions:
        if key not in declared:
            failures.append(f"cover exclusion {key[0]} {key[1]} names no cover point")
        elif points.get(key, 0):
            failures.append(f"cover exclusion {key[0]} {key[1]} was hit")
    required = sorted(key for key in declared if key not in cover_exclusions)
    unhit = [key for key in required if not points.get(key, 0)]
    print(f"Cover points: {len(required) - len(unhit)} of {len(required)} hit,"
          f" {len(cover_exclusions)} excluded")
    for key in required:
        print(f"  {key[0] + ' ' + key[1]:60} {points.get(key, 0)}")
    for key in unhit:
        print(f"MISS: {key[0]}:{declared[key]} {key[1]}")
    for place in unnamed:
        failures.append(f"cover property without a label at {place}")

    if missing:
        failures.append("no coverage data for " + ", ".join(missing))
    if line_pct < GOAL:
        failures.append(f"line coverage {line_pct:.1f}% is below {GOAL:.0f}%")
    if branch_pct < GOAL:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {GOAL:.0f}%")
    if not required:
        failures.append("no cover points found in rtl/chk")
    if unhit:
        failures.append(f"{len(unhit)} cover points not hit")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
