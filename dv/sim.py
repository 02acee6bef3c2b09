"""Verilator build and run helpers for the pytest suite."""

import os
import pathlib
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[1]
BUILD = ROOT / "build" / "sim"


def file_list(name):
    """Paths of an rtl/ or dv/ .f list, relative to the repository root."""
    lines = (ROOT / name).read_text().split()
    return [str(ROOT / line) for line in lines if line and not line.startswith("//")]


def build(name, top, sources, defines=(), extra=()):
    """Build a Verilator binary once per pytest session; return its path."""
    obj = BUILD / name
    obj.mkdir(parents=True, exist_ok=True)
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-j", "0",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
        "--x-assign", "unique", "--x-initial", "unique",
        "-O2", "-CFLAGS", "-O1",
        "--top-module", top, "-Mdir", str(obj), "-o", "sim",
        *[f"+define+{d}" for d in defines], *extra, *sources,
    ]
    res = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    (obj / "build.log").write_text(res.stdout + res.stderr)
    if res.returncode != 0:
        raise RuntimeError(f"verilator build of {name} failed:\n{res.stderr[-4000:]}")
    return obj / "sim"


def run(binary, args=(), timeout=900, seed=1):
    """Run a simulation; it must print TEST PASSED and no error line."""
    cmd = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2", *args]
    res = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout,
                         env={**os.environ})
    out = res.stdout + res.stderr
    failed = (res.returncode != 0 or "TEST PASSED" not in out or "%Error" in out
              or "TEST FAILED" in out or "Assertion failed" in out)
    assert not failed, out[-6000:]
    return out
