"""One-line RTL faults: candidate lines, the faults of a line, the quota check and the table run."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SUBSET = ROOT / "dv" / "mutants" / "ci_rows.txt"
WORK = pathlib.Path(os.environ.get("LNL_BUILD_DIR", ROOT / "build")).resolve() / "mutants"
COLUMNS = ("id", "file", "line", "old", "new", "tests", "status", "seconds")
OUTCOMES = ("killed", "proved", "survived", "waived", "error")
PROOFS = ROOT / "dv" / "mutants" / "eqy"

# Units, quota and waivers
FILE_LISTS = ("rtl/lnl_tester.f", "rtl/lnl_infield.f")
TOP_TESTS = {"rtl/lnl_tester.f": "dv/tests/test_top_sessions.py",
             "rtl/lnl_infield.f": "dv/tests/test_top_infield.py"}
LINES_PER_ROW = 60
WAIVER_RATIO = 20
MAX_WAIVERS = 2

# Wall-clock limits: a row gets a multiple of its tests' time on the unchanged RTL
BASE_TIMEOUT = 7200
MIN_TIMEOUT = 600
TIMEOUT_FACTOR = 3
PROOF_TIMEOUT = 600

SKIP_START = ("module", "endmodule", "import", "parameter", "localparam", "input", "output",
              "inout", "logic", "wire", "typedef", "genvar", "for (", "$", "/*", "*")
CONTROL = re.compile(r"\bif \(| == | != | < | > | >= |&&|\|\||!(?!=)")
LABEL = r"^\s*(?:\w+\s*:\s*)?"
ASSIGN = re.compile(LABEL + r"[\w.]+(\[[^\]]*\])*\s+<=\s")
TARGET = re.compile(LABEL + r"(?:assign\s+)?([\w.]+)(\[[^\]]*\])*\s+[|&]?<?=\s")
RESET_VALUE = re.compile(r"^\s*[\w.]+(\[[^\]]*\])*\s+<=\s+('[01]|\d+'[bhd][0-9a-fA-F_]+|\d+);$")
FLAG_VALUE = re.compile(LABEL + r"[\w.]+(\[[^\]]*\])*\s+<?=\s+1'b[01];$")
ENUM_MEMBER = re.compile(r"^[A-Z][A-Z0-9_]*\s+=\s")
CONTROL_NAME = re.compile(r"state|count|ptr|pointer|valid|ready|enable|_en\b|_en_|done|busy|"
                          r"stall|fail|hit|take|last|first|start|stop|pending|full|empty|armed|"
                          r"running|ok\b|error|phase|mode|left")
OPERAND = re.compile(r"\s*[!~]?\s*(\w[\w.']*(\([^()]*\))?(\[[^\]]*\])*|\((?:[^()]|\([^()]*\))*\))")
OPEN, CLOSE = "([{", ")]}"

# Fixed operator list, in the order faults are listed for a line
SWAPS = [
    (" == ", " != "), (" != ", " == "),
    (" < ", " <= "), (" > ", " >= "), (" >= ", " > "),
    (" + ", " - "), (" - ", " + "),
    (" && ", " || "), (" || ", " && "),
    (" & ", " | "), (" | ", " & "), (" |= ", " &= "), (" &= ", " |= "),
    (" ^ ", " ~^ "), (" >> ", " << "), (" << ", " >> "),
]
DROP_AFTER = (" && ", " || ", " & ", " | ", " ^ ")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def is_logic(text):
    code = code_part(text).strip()
    return (bool(code) and not code.startswith(SKIP_START) and not ENUM_MEMBER.match(code)
            and "begin :" not in code)


def classify(code):
    """Conditions, counters, flags and state are control, the rest datapath."""
    target = TARGET.match(code)
    name = target.group(1) if target else ""
    counter = name and re.search(rf"\b{re.escape(name)}\s+[+-]\s", code[target.end():])
    control = (CONTROL.search(code) or RESET_VALUE.match(code) or FLAG_VALUE.match(code)
               or counter or CONTROL_NAME.search(name.split(".")[-1]))
    return "control" if control else "datapath"


def assignment_end(code):
    """Index past the nonblocking assignment's <=, or 0."""
    match = ASSIGN.match(code)
    return match.end() if match else 0


def occurrences(code, token, start=0):
    index = code.find(token, start)
    while index >= 0:
        yield index
        index = code.find(token, index + 1)


def closing(code, start):
    """Index of the bracket closing the one opened at start."""
    depth = 0
    for i in range(start, len(code)):
        depth += (code[i] in OPEN) - (code[i] in CLOSE)
        if depth == 0:
            return i
    return -1


def ternary_swap(code, q):
    depth, colon = 0, -1
    for i in range(q + 1, len(code)):
        c = code[i]
        depth += (c in OPEN) - (c in CLOSE)
        if depth < 0:
            return None
        if depth == 0 and c == ":":
            colon = i
            break
    if colon < 0:
        return None
    depth = 0
    for end in range(colon + 1, len(code)):
        c = code[end]
        depth += (c in OPEN) - (c in CLOSE)
        if depth < 0 or (depth == 0 and c in ";,"):
            break
    else:
        return None
    yes, no = code[q + 1:colon].strip(), code[colon + 1:end].strip()
    return f"{code[:q + 1]} {no} : {yes}{code[end:]}"


def faults(text):
    """Mutated versions of one line, by the fixed operator list."""
    code = code_part(text)
    tail = text[len(code):]
    skip = assignment_end(code)
    found = []

    # Operator swaps
    for old, new in SWAPS:
        for i in occurrences(code, old, skip):
            found.append(code[:i] + new + code[i + len(old):])
    for i in occurrences(code, " <= ", skip):
        found.append(code[:i] + " < " + code[i + 4:])
    for match in re.finditer(r" \+ 1\b(?!')", code):
        found.append(code[:match.start()] + " + 2" + code[match.end():])

    # Dropped terms
    for op in DROP_AFTER:
        for i in occurrences(code, op, skip):
            operand = OPERAND.match(code, i + len(op))
            rest = code[operand.end():].lstrip() if operand else None
            if operand and (not rest or rest[0] in ";),&|^"):
                found.append(code[:i] + code[operand.end():])

    # Constant bit flips
    for match in re.finditer(r"(?<![\w'])'([01])(?![\w'])", code):
        found.append(code[:match.start(1)] + "10"[int(match.group(1))] + code[match.end(1):])
    for match in re.finditer(r"\b(\d+)'([bhd])([0-9a-fA-F_]+)", code):
        base = {"b": 2, "h": 16, "d": 10}[match.group(2)]
        value = int(match.group(3).replace("_", ""), base) ^ 1
        digits = {"b": "b", "h": "x", "d": "d"}[match.group(2)]
        new = f"{match.group(1)}'{match.group(2)}{value:{digits}}"
        found.append(code[:match.start()] + new + code[match.end():])

    # Swapped arms, inverted conditions and negations, removed reset values
    for q in occurrences(code, "?"):
        swapped = ternary_swap(code, q)
        if swapped:
            found.append(swapped)
    for i in occurrences(code, "if ("):
        end = closing(code, i + 3)
        if end > 0:
            found.append(f"{code[:i + 3]}(!{code[i + 3:end + 1]}){code[end + 1:]}")
    for match in re.finditer(r"!(?=[\w(])", code):
        found.append(code[:match.start()] + code[match.end():])
    if RESET_VALUE.match(code):
        found.append("")

    unique = []
    for line in found:
        line = (line + tail if line else "").strip()
        if line != text.strip() and line not in unique:
            unique.append(line)
    return unique


# Table

def read_table():
    lines = TABLE.read_text().splitlines() if TABLE.exists() else []
    body = [line for line in lines if line and not line.startswith("#")]
    return list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(rows):
    comments = [line for line in TABLE.read_text().splitlines() if line.startswith("#")]
    body = ["\t".join(COLUMNS)] + ["\t".join(row.get(key) or "" for key in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(comments + body) + "\n")


def module_lines(name):
    return (ROOT / name).read_text().splitlines()


def line_state(row, lines=None):
    """'there' while the row's old text sits at its line, else 'moved to N' or 'gone'."""
    lines = module_lines(row["file"]) if lines is None else lines
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return "there"
    moved = [str(n) for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
    return f"moved to {','.join(moved)}" if moved else "gone"


# Simulation models of the platform's macros stand for hard cells, not our logic
MACRO_MODEL = re.compile(r"(^|/)fakeregfile_\w+\.sv$")


def units():
    """Module files of both builds that hold a line with a fault, and their line counts."""
    names = []
    for listing in FILE_LISTS:
        for name in (ROOT / listing).read_text().split():
            if (name not in names and not name.startswith("//")
                    and not MACRO_MODEL.search(name)):
                names.append(name)
    found = {}
    for name in names:
        lines = module_lines(name)
        is_module = any(re.match(r"module\s", text) for text in lines)
        if is_module and any(is_logic(text) and faults(text) for text in lines):
            found[name] = len(lines)
    return found


def fault_lines(name):
    return sum(1 for text in module_lines(name) if is_logic(text) and faults(text))


def quota(name, line_count):
    """One row per 60 lines, at least one, and never more than the lines that take a fault."""
    return min(max(1, -(-line_count // LINES_PER_ROW)), fault_lines(name))


def waived(row):
    return row["status"].startswith("waived")


def equivalent(row):
    return row["status"].startswith("equivalent")


def gone(row):
    """A row whose line left the RTL stays in the table, marked so, and no longer runs."""
    return row["status"].startswith("gone")


def waiver_limit(row_count):
    return min(MAX_WAIVERS, row_count // WAIVER_RATIO)


def check(rows, quiet=False, quota_binds=True):
    """Rows per unit against the quota, and waivers against the limit; return the faults.

    With quota_binds off, a unit under its quota is still listed but not counted as a fault,
    for the CI subset, which runs rows and not the whole table."""
    problems = []
    present = {}
    rows = [row for row in rows if not gone(row)]
    for row in rows:
        state = line_state(row)
        if state == "there":
            present[row["file"]] = present.get(row["file"], 0) + 1
        else:
            problems.append(f"{row['id']} {row['file']}:{row['line']} {state}")
    for name, line_count in units().items():
        need, have = quota(name, line_count), present.get(name, 0)
        if not quiet:
            print(f"unit\t{name}\t{line_count} lines\tquota {need}\t{have} rows", flush=True)
        if have < need:
            shortfall = f"{name} has {have} rows, under its quota of {need}"
            if quota_binds:
                problems.append(shortfall)
            elif not quiet:
                print(f"check\t{shortfall} (not binding for a subset run)", flush=True)
    count = sum(waived(row) for row in rows)
    limit = waiver_limit(len(rows))
    if count > limit:
        problems.append(f"{count} rows waived, over the limit of {limit} for {len(rows)} rows")
    for problem in problems:
        print(f"check\t{problem}", flush=True)
    return problems


def tests_for(name):
    """Unit tests that build the file, then the top-level tests of the builds holding it."""
    lists = [str(path.relative_to(ROOT)) for path in sorted((ROOT / "dv" / "unit").rglob("*.f"))
             if name in path.read_text().split()]
    found = []
    for test in sorted((ROOT / "dv" / "tests").glob("test_*.py")):
        text = test.read_text()
        if test.name not in TOP_TESTS.values() and (
                name in text or any(f'"{listing}"' in text for listing in lists)):
            found.append(str(test.relative_to(ROOT)))
    for listing, test in TOP_TESTS.items():
        if name in (ROOT / listing).read_text().split():
            found.append(test)
    return found


def need(name):
    """New rows the file still needs to meet its quota."""
    present = sum(row["file"] == name and line_state(row) == "there" for row in read_table())
    return max(0, quota(name, len(module_lines(name))) - present)


def candidates(files):
    drawn = {(row["file"], row["old"]) for row in read_table()}
    for name in files:
        for number, text in enumerate(module_lines(name), 1):
            if is_logic(text) and faults(text) and (name, text.strip()) not in drawn:
                print(f"{classify(code_part(text))}\t{name}\t{number}\t{text.strip()}")


def follow(drop_gone):
    """Move rows onto the line that now holds their text; drop rows whose line is gone."""
    kept = []
    for row in read_table():
        state = line_state(row)
        if state.startswith("moved to ") and "," not in state:
            print(f"{row['id']}\t{row['line']} -> {state[9:]}")
            row["line"] = state[9:]
        elif state != "there":
            print(f"{row['id']}\t{state}" + ("\tdropped" if state == "gone" and drop_gone else ""))
            if state == "gone" and drop_gone:
                continue
        kept.append(row)
    write_table(kept)


# Table run

def apply(row, copy):
    """Plant the row's fault in the copy; on a mismatch say where its line went."""
    path = copy / row["file"]
    lines = path.read_text().split("\n")
    state = line_state(row, [text for text in lines])
    if state != "there":
        return f"line {state}"
    number = int(row["line"])
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] if row["new"] else ""
    path.write_text("\n".join(lines))
    return None


def copy_rtl(name, row=None):
    """A fresh copy of rtl/ under WORK, with the row's fault if given."""
    copy = WORK / name
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    return copy, apply(row, copy) if row else None


def run_tests(copy, tests, timeout, build_jobs=0):
    """Run the tests in order on the copy up to the first failure; return the result and detail."""
    env = {**os.environ, "LNL_RTL_ROOT": str(copy), "LNL_BUILD_DIR": str(copy)}
    if build_jobs:
        env["LNL_BUILD_JOBS"] = str(build_jobs)
    cmd = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", *tests]
    try:
        res = subprocess.run(cmd, cwd=ROOT, env=env, capture_output=True, text=True,
                             timeout=timeout)
    except subprocess.TimeoutExpired as expired:
        out = (expired.stdout or b"").decode(errors="replace") if isinstance(
            expired.stdout, bytes) else (expired.stdout or "")
        (copy / "pytest.log").write_text(out)
        return "timeout", f"no verdict within {timeout} s"
    out = res.stdout + res.stderr
    (copy / "pytest.log").write_text(out)
    failed = re.findall(r"^(?:FAILED|ERROR) (\S+)", out, re.M)
    if "verilator build of" in out:
        return "no-build", failed[0] if failed else ""
    if "TimeoutExpired" in out:
        return "timeout", failed[0] if failed else "a simulation ran past its wall-clock limit"
    if res.returncode == 0:
        return "survived", ""
    if res.returncode == 1 and failed:
        return "killed", failed[0]
    return "error", f"pytest exit code {res.returncode}"


def descendants(pid):
    """Every process below pid, found through /proc."""
    children = {}
    for entry in pathlib.Path("/proc").iterdir():
        if entry.name.isdigit():
            try:
                fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
            except OSError:
                continue
            children.setdefault(int(fields[1]), []).append(int(entry.name))
    found, todo = [], [pid]
    while todo:
        for child in children.get(todo.pop(), []):
            found.append(child)
            todo.append(child)
    return found


def kill_tree(proc):
    """End a proof tool and everything it started.

    sby puts each solver in its own process group, so killing eqy's group
    leaves them running. We stop the whole tree first, so that nothing forks
    or is handed to init while we look, and then kill it."""
    stopped = set()
    while True:
        pids = [pid for pid in [proc.pid] + descendants(proc.pid) if pid not in stopped]
        if not pids:
            break
        for pid in pids:
            try:
                os.kill(pid, signal.SIGSTOP)
            except ProcessLookupError:
                pass
            stopped.add(pid)
    for pid in stopped:
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    proc.communicate()


def run_tool(cmd, cwd, log):
    """Run one proof tool to its end or the proof time-out; return its exit code or None."""
    try:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, start_new_session=True,
                                env={**os.environ, "TMPDIR": "/tmp"})
    except FileNotFoundError:
        return None, f"{cmd[0]} is not on PATH"
    try:
        out = proc.communicate(timeout=PROOF_TIMEOUT)[0]
    except subprocess.TimeoutExpired:
        kill_tree(proc)
        return None, f"{cmd[0]} undecided within {PROOF_TIMEOUT} s"
    log.write_text(out)
    if proc.returncode == 0 and "DONE (PASS" in out:
        return 0, ""
    return proc.returncode, f"exit code {proc.returncode}"


def prove(copy, row):
    """Equivalence of the mutated copy and the unchanged RTL by the row's eqy config.

    The config reads gold/ (the unchanged tree), gate/ (the copy) and eqy/ (the
    proofs' wrappers), which we link beside it. A row may also have an sby
    file, which proves on the unchanged tree what its eqy wrapper assumes, and
    which must pass first."""
    config = PROOFS / f"{row['id']}.eqy"
    lemma = PROOFS / f"{row['id']}.sby"
    if not config.exists():
        return "error", f"no proof {config.relative_to(ROOT)}"
    proof = copy / "proof"
    shutil.rmtree(proof, ignore_errors=True)
    proof.mkdir()
    for name, target in (("gold", ROOT), ("gate", copy), ("eqy", PROOFS)):
        (proof / name).symlink_to(target)
    if lemma.exists():
        code, detail = run_tool(["sby", "-f", "-d", "lemma", f"eqy/{lemma.name}"], proof,
                                copy / "sby.log")
        if code != 0:
            return "error", f"{lemma.name} not proved ({detail})"
    code, detail = run_tool(["eqy", "-f", "-j", "1", "-d", "work", str(config)], proof,
                            copy / "eqy.log")
    if code != 0:
        return "error", f"{config.name} not proved ({detail})"
    shutil.rmtree(proof / "work", ignore_errors=True)
    shutil.rmtree(proof / "lemma", ignore_errors=True)
    names = f"{lemma.name} and {config.name}" if lemma.exists() else config.name
    return "proved", names


def read_subset(path):
    ids = []
    for text in pathlib.Path(path).read_text().splitlines():
        text = text.split("#", 1)[0].strip()
        if text:
            ids.append(text)
    return ids


def row_timeout(row, tests, base_seconds):
    """A multiple of the tests' time on the unchanged RTL, or of the row's recorded time."""
    if base_seconds:
        seconds = sum(base_seconds[test] for test in tests)
    else:
        seconds = float(row.get("seconds") or MIN_TIMEOUT)
    return round(max(MIN_TIMEOUT, TIMEOUT_FACTOR * seconds))


def run_row(row, base_seconds, catching_only=False, build_jobs=0):
    """Plant one row and run its tests; return the outcome, the detail and the seconds."""
    start = time.time()
    copy, mismatch = copy_rtl(row["id"], row)
    if mismatch:
        outcome, detail = "error", mismatch
    elif equivalent(row):
        outcome, detail = prove(copy, row)
    else:
        tests = row_tests(row, catching_only)
        outcome, detail = run_tests(copy, tests, row_timeout(row, tests, base_seconds), build_jobs)
        if outcome == "survived" and waived(row):
            outcome, detail = "waived", row["status"]
        elif outcome == "killed" and waived(row):
            detail += " (killed although waived)"
        elif outcome in ("no-build", "timeout"):
            outcome, detail = "error", f"{outcome}: {detail}"
    if outcome == "killed":
        shutil.rmtree(copy / "sim", ignore_errors=True)
    return outcome, detail, time.time() - start


def row_tests(row, catching_only):
    tests = row["tests"].split()
    return tests[:1] if catching_only else tests


def run(ids, jobs, record, catching_only=False, base=True):
    table = read_table()
    problems = check(table, quota_binds=not catching_only)
    rows = [row for row in table if not gone(row) and (not ids or row["id"] in ids)]
    unknown = sorted(set(ids) - {row["id"] for row in table})
    if unknown:
        print(f"no such rows: {' '.join(unknown)}")
        return 1

    # Compile jobs of each row's model builds, sharing out the cores
    build_jobs = max(1, len(os.sched_getaffinity(0)) // jobs)

    # Every test passes on the unchanged RTL, which also times it. The tests
    # share one copy, so a model that several of them use is built once.
    # Without the base run (make ci, whose test pass runs every test on the
    # same RTL), rows are timed against their recorded seconds.
    tests = sorted({test for row in rows for test in row_tests(row, catching_only)})
    base_seconds, base_failures = {}, 0
    start = time.time()
    base_copy = copy_rtl("base")[0] if base else None

    def base_run(test):
        began = time.time()
        result, detail = run_tests(base_copy, [test], BASE_TIMEOUT, build_jobs)
        return test, result, detail, time.time() - began

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, result, detail, seconds in pool.map(base_run, tests if base else []):
            base_seconds[test] = seconds
            verdict = "passed" if result == "survived" else result
            print(f"base\t{verdict}\t{seconds:.0f} s\t{test}\t{detail}", flush=True)
            base_failures += result != "survived"
    if base:
        shutil.rmtree(base_copy / "sim", ignore_errors=True)
    else:
        print("base\tnot run: the tests' own pass on this RTL stands for it", flush=True)
    base_total = time.time() - start
    if base_failures:
        print(f"{base_failures} tests fail or do not run on the unchanged RTL")
        return 1

    # Rows, each in its own copy, the longest recorded first to keep the tail short
    results = {}
    longest_first = sorted(rows, key=lambda row: -float(row.get("seconds") or 0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_row, row, base_seconds, catching_only, build_jobs): row
                   for row in longest_first}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, detail, seconds = future.result()
            results[row["id"]] = (outcome, detail, seconds)
            print(f"{row['id']}\t{outcome}\t{seconds:.0f} s\t{detail}", flush=True)

    # Results file, summary and the table's record
    lines = ["id\toutcome\tseconds\tdetail"]
    lines += [f"{row['id']}\t{results[row['id']][0]}\t{results[row['id']][2]:.0f}\t"
              f"{results[row['id']][1]}" for row in rows]
    (WORK / "results.tsv").write_text("\n".join(lines) + "\n")
    counts = {key: 0 for key in OUTCOMES}
    for outcome, _, _ in results.values():
        counts[outcome] += 1
    row_seconds = sum(seconds for _, _, seconds in results.values())
    print(f"summary\t{len(rows)} rows: " + ", ".join(f"{counts[key]} {key}" for key in OUTCOMES)
          + f"; rows {row_seconds / 60:.1f} min, base {base_total / 60:.1f} min, "
          f"{jobs} at a time", flush=True)
    if record:
        for row in table:
            if row["id"] in results:
                outcome, _, seconds = results[row["id"]]
                row["seconds"] = f"{seconds:.0f}"
                # A row that only passed its catching test has not survived
                # its whole test list, so that mode records kills only
                survived = outcome == "survived" and not catching_only
                if outcome == "killed" or (survived
                                           and not row["status"].startswith("survived")):
                    row["status"] = outcome
        write_table(table)
    if problems:
        print(f"check failed: {len(problems)} problems listed above")
    return 1 if problems or counts["survived"] or counts["error"] else 0


def prove_rows(ids, jobs):
    """Every equivalent row's proof, or the listed rows'; any row not proved fails."""
    table = read_table()
    rows = [row for row in table if (row["id"] in ids if ids else equivalent(row))]
    unknown = sorted(set(ids) - {row["id"] for row in rows})
    if unknown or not rows:
        print(f"no such rows: {' '.join(unknown)}" if unknown else "no equivalent rows")
        return 1

    def one(row):
        start = time.time()
        copy, mismatch = copy_rtl(row["id"], row)
        outcome, detail = ("error", mismatch) if mismatch else prove(copy, row)
        return row["id"], outcome, detail, time.time() - start

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, outcome, detail, seconds in pool.map(one, rows):
            print(f"{name}\t{outcome}\t{seconds:.0f} s\t{detail}", flush=True)
            failed += outcome != "proved"
    print(f"summary\t{len(rows)} proofs: {len(rows) - failed} proved, {failed} not proved")
    return 1 if failed else 0


def subset(seed, per_unit, out):
    """The first rows of every unit's killed rows, put in order by shuf from the seed."""
    killed = [row for row in read_table() if row["status"] == "killed"]
    chosen = []
    for name in sorted({row["file"] for row in killed}):
        ids = "".join(f"{row['id']}\n" for row in killed if row["file"] == name)
        order = subprocess.run(["shuf", f"--random-source={seed}"], input=ids,
                               capture_output=True, text=True, check=True).stdout.split()
        chosen += order[:per_unit]

    # Table order, with the way they were picked in the header
    order = [row["id"] for row in killed if row["id"] in chosen]
    seed_name = os.path.relpath(seed, ROOT)
    header = (
        f"# Rows that make mutants-ci runs, each against its catching test: up to {per_unit}\n"
        "# killed rows of every unit that has one. Each unit's killed rows, in table\n"
        "# order, are shuffled by\n"
        f"#   shuf --random-source={seed_name}\n"
        f"# and the first {per_unit} are taken. Written by\n"
        f"#   {os.path.relpath(__file__, ROOT)} subset --seed {seed_name} --per-unit {per_unit}\n")
    pathlib.Path(out).write_text(header + "".join(f"{i}\n" for i in order))
    print(f"{len(order)} rows from {len(killed)} killed rows")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("candidates").add_argument("files", nargs="+")
    fault = sub.add_parser("faults")
    fault.add_argument("file")
    fault.add_argument("line", type=int)
    sub.add_parser("tests").add_argument("file")
    sub.add_parser("need").add_argument("file")
    sub.add_parser("check")
    sub.add_parser("follow").add_argument("--drop-gone", action="store_true")
    runner = sub.add_parser("run")
    runner.add_argument("ids", nargs="*")
    runner.add_argument("--subset", help="file listing the row ids to run")
    runner.add_argument("--jobs", type=int, default=1, help="rows run side by side")
    runner.add_argument("--record", action="store_true",
                        help="write each row's outcome and seconds into the table")
    runner.add_argument("--catching-only", action="store_true",
                        help="run each row against its first test only (the CI subset)")
    runner.add_argument("--no-base", dest="base", action="store_false",
                        help="skip the run of the tests on the unchanged RTL, for make ci, "
                             "whose test pass runs them on the same tree")
    proofs = sub.add_parser("prove")
    proofs.add_argument("ids", nargs="*")
    proofs.add_argument("--jobs", type=int, default=1, help="proofs run side by side")
    draw = sub.add_parser("subset")
    draw.add_argument("--seed", required=True, help="random source for shuf")
    draw.add_argument("--per-unit", type=int, default=1, help="killed rows taken from each unit")
    draw.add_argument("--out", default=str(SUBSET))
    args = parser.parse_args()

    if args.command == "candidates":
        candidates(args.files)
    elif args.command == "faults":
        print("\n".join(faults(module_lines(args.file)[args.line - 1])))
    elif args.command == "tests":
        print(" ".join(tests_for(args.file)))
    elif args.command == "need":
        print(need(args.file))
    elif args.command == "check":
        sys.exit(1 if check(read_table()) else 0)
    elif args.command == "follow":
        follow(args.drop_gone)
    elif args.command == "subset":
        sys.exit(subset(args.seed, args.per_unit, args.out))
    elif args.command == "prove":
        sys.exit(prove_rows(set(args.ids), args.jobs))
    else:
        listed = read_subset(args.subset) if args.subset else []
        if args.subset and not listed:
            sys.exit(f"{args.subset} lists no rows")
        ids = set(args.ids) | set(listed)
        sys.exit(run(ids, args.jobs, args.record, args.catching_only, args.base))


if __name__ == "__main__":
    main()
