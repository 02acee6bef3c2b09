"""Partition cloud: RTL, gate table and kyupy agree on random rows."""

import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "cloud"))

import lnl_cloud  # noqa: E402
from dv import sim  # noqa: E402
from dv.top import lnl_tb_run  # noqa: E402


def bits(text, width):
    value = int(text, 16)
    return [(value >> n) & 1 for n in range(width)]


def test_top_cloud_rtl_table_and_kyupy_agree(tmp_path):
    table = lnl_tb_run.cloud_table()
    sources = [str(ROOT / "dv" / "cloud" / name)
               for name in ("lnl_tb_cloud_pkg.sv", "lnl_tb_cloud.sv", "lnl_tb_cloud_check.sv")]
    binary = sim.build("top_cloud", "lnl_tb_cloud_check", sources)
    dump = tmp_path / "rows.txt"
    sim.run(binary, [f"+cloud_table={table}", f"+dump={dump}"])

    lines = [line.split() for line in dump.read_text().splitlines()]
    rows = np.array([bits(cells, 256) for cells, _, _ in lines], dtype=np.uint8)
    xs = np.array([bits(x, 4) for _, x, _ in lines], dtype=np.uint8)
    expected = np.array([bits(out, 256) for _, _, out in lines], dtype=np.uint8)
    assert len(rows) == 1024
    assert (lnl_cloud.responses(rows, xs) == expected).all()


def test_top_cloud_x_sources_reach_only_listed_chains():
    rng = np.random.default_rng(5)
    rows = rng.integers(0, 2, (512, 256), dtype=np.uint8)
    clean = lnl_cloud.responses(rows)
    moved = set()
    for _ in range(4):
        xs = rng.integers(0, 2, (512, 4), dtype=np.uint8)
        moved |= set(np.nonzero((lnl_cloud.responses(rows, xs) != clean).any(axis=0))[0])
    assert moved == set(lnl_cloud.x_chains())
    assert moved == {201, 214, 230, 231, 255}
