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


def test_top_case_files(tmp_path):
    out = tmp_path / "top"
    cases.main(["top", "--seed", "9", "--chains", "200", "--length", "20", "--patterns", "4", "--lbist", "1",
                "--compare", "--x-chains", "201,214", "--setup", "6", "--hold", "5", "--out", str(out)])
    status = json.loads((out / "status.json").read_text())
    assert status["pass"] and not status["fail"] and status["x_violations"] == 0
    ticks = [line.split() for line in (out / "ticks.txt").read_text().splitlines()]
    assert [int(w, 16) for _, w in ticks] == read_hex(out / "stream.hex")
    chan_out = [line.split() for line in (out / "chan_out.txt").read_text().splitlines()]
    assert len(chan_out) == 20 * 5
    shifts = [line.split() for line in (out / "shifts.txt").read_text().splitlines()]
    assert len(shifts) == status["shift_ticks"]
    assert int(chan_out[-1][0], 16) + 1 == status["cycles"]
    loaded = (out / "loaded.txt").read_text().splitlines()
    assert len(loaded) == 20 * 5
    edges = [tuple(int(v, 16) for v in line.split()) for line in (out / "scan_enable.txt").read_text().splitlines()]
    assert edges[0] == (1, 1) and edges[-1][1] == 0
    regs = dict(tuple(int(v, 16) for v in line.split()) for line in (out / "regs.txt").read_text().splitlines())
    assert regs[0x012] | regs[0x013] << 32 == int(status["misr"], 16)
    assert regs[0x010] | regs[0x011] << 32 == int(status["lbist_misr"], 16)
    assert regs[0x009] == 6 | 5 << 8
