import json
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cases
from lnl_model.bits import from_words
from lnl_model.decoder import decode
from lnl_model.profile import Profile


def read_hex(path):
    return [int(line, 16) for line in path.read_text().split()]


@pytest.mark.parametrize("chains", [256, 255, 193, 65, 1])
def test_chain_case_files(tmp_path, chains):
    out = tmp_path / "chain"
    args = ["chain", "--seed", "3", "--chains", str(chains), "--length", "24", "--patterns", "5",
            "--lbist", "2", "--swap", "--fail-last", "--compare", "--out", str(out)]
    cases.main(args)
    summary = json.loads((out / "summary.json").read_text())
    words = read_hex(out / "stream.hex")
    assert len(words) == summary["stream_words"] == -(-summary["stream_bits"] // 16)
    assert all(w < 1 << 16 for w in words)
    slices = (out / "slices.hex").read_text().split()
    assert len(slices) == 24 * 7 and all(len(s) == 64 for s in slices)
    assert all(int(s, 16) >> chains == 0 for s in slices)
    records = [line.split() for line in (out / "records.txt").read_text().splitlines()]
    assert [int(r[0], 16) for r in records] == [2, 3, 4, 5, 6]
    assert [int(r[4], 16) for r in records] == [0, 0, 0, 0, 1]
    assert len(read_hex(out / "expect.hex")) == 24 * sum(int(r[3], 16) for r in records)
    assert summary["codeword_counts"]["failed_cluster"] >= 5 * 6

    # the decoder rebuilds the stream slices from the written files alone
    profiles = [Profile(**p) for p in summary["profiles"]]
    regs = [tuple(int(v, 16) for v in line.split()) for line in (out / "regs.txt").read_text().splitlines()]
    assert regs[-1] == (0x001, 1)
    assert (0x040, 1) in regs and (0x040, 2) in regs
    decoded = decode(from_words(words), profiles, int(summary["stream_seed"], 16))
    stream_slices = [int(s, 16) for s in slices[48:]]
    rebuilt = [sum(int(b) << c for c, b in enumerate(row)) for pattern in decoded.slices for row in pattern]
    assert rebuilt == stream_slices


def test_chain_case_with_reduced_code_length(tmp_path):
    """The encoder cuts its codes to 7 bits where the unlimited code would be longer."""
    longest = {}
    for code_bits in (16, 7):
        out = tmp_path / f"code{code_bits}"
        cases.main(["chain", "--seed", "7", "--chains", "256", "--length", "32", "--patterns", "6",
                    "--dense-fail", "20", "--swap", "--code-bits", str(code_bits), "--out", str(out)])
        summary = json.loads((out / "summary.json").read_text())
        profiles = [Profile(**p) for p in summary["profiles"]]
        longest[code_bits] = [max(l for l, c in enumerate(p.len_count) if c) for p in profiles]
        decoded = decode(from_words(read_hex(out / "stream.hex")), profiles,
                         int(summary["stream_seed"], 16))
        rebuilt = [sum(int(b) << c for c, b in enumerate(row)) for pattern in decoded.slices
                   for row in pattern]
        assert rebuilt == [int(s, 16) for s in (out / "slices.hex").read_text().split()]
    assert max(longest[16]) > 7 and longest[7] == [7, 7]


def parse_ops(path):
    return [line.split() for line in path.read_text().splitlines()]


def top_case(tmp_path, extra, chains=200):
    out = tmp_path / "top"
    cases.main(["top", "--seed", "9", "--chains", str(chains), "--length", "20", "--patterns", "4", "--lbist", "1",
                "--compare", "--setup", "6", "--hold", "5", "--out", str(out)] + extra)
    return out, json.loads((out / "status.json").read_text())


def test_top_case_files(tmp_path):
    out, status = top_case(tmp_path, ["--capture", "standin", "--x-chains", "201,214"])
    assert status["pass"] and not status["fail"] and status["x_violations"] == 0
    stream = [line.split() for line in (out / "stream.txt").read_text().splitlines()]
    ticks = [int(t) for t, _ in stream]
    assert ticks[0] == 1 and ticks == sorted(set(ticks))
    assert len(stream) == status["stream_words"]

    events = [line.split() for line in (out / "events.txt").read_text().splitlines()]
    assert events[0] == ["geometry", "200", "20"]
    kinds = [e[0] for e in events]
    assert kinds.count("shift") == status["shift_ticks"]
    assert kinds.count("out") == 20 * 5 and kinds.count("load") == 5
    outs = [e for e in events if e[0] == "out"]
    assert int(outs[-1][1]) + 1 == status["cycles"]
    assert all(int(a[2]) + 1 == int(b[1]) for a, b in zip(outs, outs[1:]))
    cycles = [int(e[1]) for e in events[1:-3]]
    assert cycles == sorted(cycles)
    assert [e[0] for e in events[-3:]] == ["done", "end", "free"]
    assert int(events[-3][1]) == status["cycles"] + 1
    for e in events:
        if e[0] == "load":
            rows = (out / f"load_{e[2]}.txt").read_text().split()
            assert len(rows) == int(e[4]) and all(int(r, 16) >> 200 == 0 for r in rows)

    ops = parse_ops(out / "config.txt")
    assert ops[-1] == ["write", "001", "00000001"]
    assert ["write", "040", "00000001"] in ops
    final = {op[1]: int(op[2], 16) for op in parse_ops(out / "final.txt") if op[0] == "read"}
    assert final["004"] == status["cycles"]
    assert final["014"] | final["015"] << 32 == int(status["misr"], 16)
    assert final["016"] | final["017"] << 32 == int(status["lbist_misr"], 16)
    writes = {op[1]: int(op[2], 16) for op in ops if op[0] == "write"}
    assert writes["012"] | writes["013"] << 32 == int(status["misr"], 16)
    assert writes["009"] == 6 | 5 << 8


def test_top_case_with_cloud(tmp_path):
    out, status = top_case(tmp_path, [], chains=256)
    assert status["pass"] and status["x_violations"] == 0
    assert {201, 214, 230, 231, 255} <= set(status["x_chains"])
    # the X chains are masked in every non-compare pattern and hidden in compare patterns
    outs = [line.split() for line in (out / "events.txt").read_text().splitlines() if line.startswith("out")]
    assert any(int(e[4], 16) != 0xFFFF for e in outs)


@pytest.mark.parametrize("name", sorted(cases.named_cases()))
def test_named_case_builds(tmp_path, name):
    cases.main(["named", name, "--out", str(tmp_path / name)])
    summary = tmp_path / name / ("summary.json" if name.startswith("chain") else "status.json")
    status = json.loads(summary.read_text())
    assert status["pass"] and status["x_violations"] == 0


def test_flipped_expect_bit_fails_and_is_logged(tmp_path):
    out, status = top_case(tmp_path, ["--capture", "standin", "--flip-expect"])
    assert not status["pass"] and status["fail"]
    reads = {op[1]: int(op[2], 16) for op in parse_ops(out / "final.txt") if op[0] == "read"}
    assert reads["002"] & 0x18 == 0x10
    assert reads["032"] == 1
    assert reads["030"] >> 16 == 0x8001 and bin(reads["030"] & 0xFFFF).count("1") == 1
    assert reads["031"] == 2


@pytest.mark.parametrize("kind,code", [("header", 1), ("swap", 2)])
def test_error_case_files(tmp_path, kind, code):
    out, status = top_case(tmp_path, ["--capture", "standin", "--error", kind])
    assert status["error_code"] == code and not status["pass"] and not status["fail"]
    reads = {op[1]: op[2:] for op in parse_ops(out / "final.txt") if op[0] == "read"}
    assert reads["002"] == [f"{0x4 | code << 8:08x}", "00000f1f"]
    registers = status["registers"]
    assert registers["CYCLES"] == status["error_cycle"] == status["done_cycle"] - 2
    for address, name in (("004", "CYCLES"), ("006", "PATTERNS"), ("007", "STALLS"), ("00b", "SHIFTS")):
        assert int(reads[address][0], 16) == registers[name]
    events = [line.split() for line in (out / "events.txt").read_text().splitlines()]
    assert ["error", str(status["error_cycle"]), str(code)] in events
    pulses = [int(e[1]) for e in events if e[0] in ("shift", "capture")]
    assert max(pulses) <= status["error_cycle"] + 1
    assert sum(e[0] == "shift" for e in events) == registers["SHIFTS"]
