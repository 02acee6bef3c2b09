"""One-line RTL faults: candidate lines, the faults of a line, and the table run."""

import argparse
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = pathlib.Path(os.environ.get("LNL_BUILD_DIR", ROOT / "build")).resolve() / "mutants"
TEST_TIMEOUT = 1800
MAX_WAIVERS = 2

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


def read_table():
    lines = TABLE.read_text().splitlines() if TABLE.exists() else []
    body = [line for line in lines if line and not line.startswith("#")]
    return list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))


def candidates(files):
    drawn = {(row["file"], row["old"]) for row in read_table()}
    for name in files:
        for number, text in enumerate((ROOT / name).read_text().splitlines(), 1):
            if is_logic(text) and faults(text) and (name, text.strip()) not in drawn:
                print(f"{classify(code_part(text))}\t{name}\t{number}\t{text.strip()}")


# Table run

def apply(row, copy):
    """Plant the row's fault in the copy; on a mismatch name the lines that now hold it."""
    path = copy / row["file"]
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        moved = [str(n) for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
        return f"line moved to {','.join(moved)}" if moved else "line gone"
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


def run_test(copy, test):
    env = {**os.environ, "LNL_RTL_ROOT": str(copy)}
    cmd = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", test]
    try:
        res = subprocess.run(cmd, cwd=ROOT, env=env, capture_output=True, text=True,
                             timeout=TEST_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "timeout"
    out = res.stdout + res.stderr
    (copy / "pytest.log").write_text(out)
    if "verilator build of" in out:
        return "no-build"
    if "TimeoutExpired" in out:
        return "timeout"
    return "survived" if res.returncode == 0 else "killed"


def prove(copy, row):
    """Equivalence of the mutated unit and the unchanged one, by eqy."""
    top = pathlib.Path(row["file"]).stem
    sections = []
    for side, root in (("gold", ROOT), ("gate", copy)):
        files = " ".join(sorted(str(path) for path in (root / "rtl").glob("*.sv")))
        sections.append(f"[{side}]\nread_slang {files} --top {top} --allow-toplevel-iface-ports\n"
                        f"prep -top {top}\n")
    sections.append("[strategy sat]\nuse sat\ndepth 2\n")
    config = copy / "equivalence.eqy"
    config.write_text("\n".join(sections))
    cmd = ["eqy", "-f", "-j", str(os.cpu_count()), "-d", str(copy / "eqy"), str(config)]
    try:
        res = subprocess.run(cmd, cwd=copy, capture_output=True, text=True, timeout=TEST_TIMEOUT,
                             env={**os.environ, "TMPDIR": "/tmp"})
    except subprocess.TimeoutExpired:
        return "timeout"
    (copy / "eqy.log").write_text(res.stdout + res.stderr)
    return "equivalent" if res.returncode == 0 else "not proved"


def run(ids):
    rows = [row for row in read_table() if not ids or row["id"] in ids]
    failures = 0

    # Every catching test passes on the unchanged RTL
    base, _ = copy_rtl("base")
    for test in sorted({row["test"] for row in rows}):
        result = run_test(base, test)
        if result != "survived":
            print(f"base\t{result}\t{test}", flush=True)
            failures += 1
    if failures:
        print("catching tests fail on the unchanged RTL")
        return 1

    # Rows marked equivalent are proved, every other row is simulated
    counts = {}
    waived = [row["id"] for row in rows if row["status"].startswith("waived")]
    for row in rows:
        start = time.time()
        copy, mismatch = copy_rtl(row["id"], row)
        if mismatch:
            result = mismatch
        elif row["status"] == "equivalent":
            result = prove(copy, row)
        else:
            result = run_test(copy, row["test"])
        counts[result] = counts.get(result, 0) + 1
        excused = result in ("survived", "timeout") and row["id"] in waived
        failures += result not in ("killed", "equivalent") and not excused
        print(f"{row['id']}\t{result}{' (waived)' if excused else ''}\t"
              f"{time.time() - start:.0f} s\t{row['test']}", flush=True)

    others = ", ".join(f"{n} {k}" for k, n in sorted(counts.items())
                       if k not in ("killed", "survived"))
    print(f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived"
          + (f", {others}" if others else "") + (f", {len(waived)} waived" if waived else ""))
    if len(waived) > MAX_WAIVERS:
        print(f"more than {MAX_WAIVERS} waivers")
        return 1
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("candidates").add_argument("files", nargs="+")
    fault = sub.add_parser("faults")
    fault.add_argument("file")
    fault.add_argument("line", type=int)
    sub.add_parser("run").add_argument("ids", nargs="*")
    args = parser.parse_args()

    if args.command == "candidates":
        candidates(args.files)
    elif args.command == "faults":
        text = (ROOT / args.file).read_text().splitlines()[args.line - 1]
        print("\n".join(faults(text)))
    else:
        sys.exit(run(set(args.ids)))


if __name__ == "__main__":
    main()
