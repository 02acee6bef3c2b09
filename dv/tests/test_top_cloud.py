"""Partition cloud: RTL, gate table, kyupy and the model's capture agree on random rows."""

import hashlib
import json
import pathlib
import sys
from fractions import Fraction

import numpy as np
import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "cloud"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import lnl_cloud  # noqa: E402
from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases, lnl_tb_run  # noqa: E402
from lnl_model.cloud import cloud_capture  # noqa: E402

GROUPS = 16
SCAN_OUT_DELAYS = range(4)

# A diagnosis case with inverting links: its passes take scan_out back in from
# the phase-0 cycle two cycles after each shift pulse, the latest point that
# the partition's delay may reach
DELAY_CASE = "diag_c64_l16_inverted_links"
DIAGNOSIS = json.loads((ROOT / "dv" / "tests" / "cases" / "top_diagnosis.json").read_text())["cases"]
DIAGNOSIS_FLAGS = ("lbist", "setup", "hold", "pipe", "capture_codes", "diagnose", "invert", "polarity", "defect")
X_CHAINS = {201, 214, 230, 231, 255}

# Responses of the cloud before it had control points, for rows drawn from
# seed 7 with the X sources at zero. Cases written before the enables existed
# must keep them.
RESPONSES_WITHOUT_ENABLES = "a26a665de5471938129a689ad58fe50b9cf828674e2e6048bbf68b591c003ad1"

# Truth tables of every output over all its inputs, with every group off, of
# the cloud before it had control points. Unlike the response digest this one
# covers every input value, so it shows that the function is the same.
FUNCTION_WITHOUT_ENABLES = "dcd77c6bf7dedec1f0f1e0324bd653d9406a47fe338d1985ea8df1f57d2d904b"

# We read "seldom set" as at most 1 random pattern in 16, the rate of a
# four-input AND, and four times rarer than the 1 in 4 of a two-input AND
SELDOM = Fraction(1, 16)
NARROW_CHAINS = 16


def bits(text, width):
    value = int(text, 16)
    return [(value >> n) & 1 for n in range(width)]


def random_rows(seed, count=1024):
    return np.random.default_rng(seed).integers(0, 2, (count, 256), dtype=np.uint8)


@pytest.fixture(scope="module")
def passes(tmp_path_factory):
    """Rows of the RTL check, grouped by enable vector: {enables: (rows, xs, expected)}."""
    tmp_path = tmp_path_factory.mktemp("cloud")
    table = lnl_tb_run.cloud_table()
    sources = [str(ROOT / "dv" / "cloud" / name)
               for name in ("lnl_tb_cloud_pkg.sv", "lnl_tb_cloud.sv", "lnl_tb_cloud_check.sv")]
    binary = sim.build("top_cloud", "lnl_tb_cloud_check", sources)
    dump = tmp_path / "rows.txt"
    sim.run(binary, [f"+cloud_table={table}", f"+dump={dump}"])

    passes = {}
    for cells, x, enables, out in (line.split() for line in dump.read_text().splitlines()):
        passes.setdefault(int(enables, 16), []).append((bits(cells, 256), bits(x, 4), bits(out, 256)))
    return {enables: tuple(np.array(column, dtype=np.uint8) for column in zip(*lines))
            for enables, lines in passes.items()}


def test_top_cloud_rtl_table_and_kyupy_agree(passes):
    assert 0 in passes and 0xFFFF in passes
    assert all(1 << group in passes for group in range(GROUPS))
    assert len(passes) >= GROUPS + 2
    for enables, (rows, xs, expected) in passes.items():
        assert len(rows) == 1024
        assert (lnl_cloud.responses(rows, xs, enables) == expected).all(), f"enables {enables:04x}"


def test_top_cloud_model_capture_follows_the_gate_table(passes):
    for enables, (rows, _, expected) in passes.items():
        values, unknown = cloud_capture(rows.astype(bool), np.zeros(rows.shape, dtype=bool), enables=enables)
        assert set(np.flatnonzero(unknown.any(axis=0))) == X_CHAINS
        clean = [c for c in range(256) if c not in X_CHAINS]
        assert (values[:, clean] == expected[:, clean]).all(), f"enables {enables:04x}"


def test_top_cloud_every_group_changes_responses(passes):
    _, _, plain = passes[0]
    for group in range(GROUPS):
        changed = np.flatnonzero((passes[1 << group][2] != plain).any(axis=0))
        assert len(changed) > 0, f"group {group} changes no captured value"
        assert not set(changed) & X_CHAINS, f"group {group} changes X chains {set(changed) & X_CHAINS}"


def test_top_cloud_groups_reach_every_domain():
    rows = random_rows(9)
    plain = lnl_cloud.responses(rows)
    domains = set()
    for group in range(GROUPS):
        changed = (lnl_cloud.responses(rows, enables=1 << group) != plain).any(axis=0)
        domains |= {int(c) // 64 for c in np.flatnonzero(changed)}
        # a group changes far more than the odd row, so random patterns see it
        assert (lnl_cloud.responses(rows, enables=1 << group) != plain).any(axis=1).mean() > 0.05
    assert domains == {0, 1, 2, 3}


def test_top_cloud_narrow_patterns_see_every_group():
    rows = random_rows(10)
    rows[:, 32:] = 0
    plain = lnl_cloud.responses(rows)[:, :32]
    for group in range(GROUPS):
        changed = lnl_cloud.responses(rows, enables=1 << group)[:, :32] != plain
        assert changed.any(), f"group {group} changes none of chains 0 to 31"


def test_top_cloud_enables_off_keep_the_responses():
    rows = random_rows(7)
    digest = hashlib.sha256(np.packbits(lnl_cloud.responses(rows)).tobytes()).hexdigest()
    assert digest == RESPONSES_WITHOUT_ENABLES


def test_top_cloud_enables_off_keep_the_function():
    netlist = lnl_cloud.Netlist(lnl_cloud.ensure_built() / "cloud_netlist.json")
    assert netlist.function_digest() == FUNCTION_WITHOUT_ENABLES


def test_top_cloud_sixteen_chain_patterns_see_every_group():
    points = lnl_cloud.control_points()
    for group in range(GROUPS):
        narrow = [p for p in points if p["group"] == group and max(p["chains"]) < NARROW_CHAINS
                  and (p["cell"] is None or p["cell"] < NARROW_CHAINS)]
        assert narrow, f"group {group} has no point inside chains 0 to {NARROW_CHAINS - 1}"

    # chains at or above the chain count read zero, and each group still
    # changes far more than the odd row
    rows = random_rows(11)
    rows[:, NARROW_CHAINS:] = 0
    plain = lnl_cloud.responses(rows)
    for group in range(GROUPS):
        changed = lnl_cloud.responses(rows, enables=1 << group) != plain
        assert changed[:, :NARROW_CHAINS].any(axis=1).mean() > 0.05, \
            f"group {group} seldom changes chains 0 to {NARROW_CHAINS - 1}"


def test_top_cloud_points_of_domains_1_to_3_sit_on_seldom_set_nets():
    points = lnl_cloud.control_points()
    assert sorted(p["point"] for p in points) == list(range(len(points)))
    assert {p["group"] for p in points} == set(range(GROUPS))
    outer = [p for p in points if p["domain"] > 0]
    assert {p["domain"] for p in outer} == {1, 2, 3}
    for point in outer:
        assert point["probability"] <= SELDOM, \
            f"point {point['point']} of domain {point['domain']} sets its net with probability {point['probability']}"
        assert not set(point["chains"]) & X_CHAINS


def test_top_cloud_x_sources_reach_only_listed_chains():
    rng = np.random.default_rng(5)
    rows = rng.integers(0, 2, (512, 256), dtype=np.uint8)
    for enables in (0, 0xFFFF, 0x5A3C):
        clean = lnl_cloud.responses(rows, enables=enables)
        moved = set()
        for _ in range(4):
            xs = rng.integers(0, 2, (512, 4), dtype=np.uint8)
            moved |= set(np.nonzero((lnl_cloud.responses(rows, xs, enables) != clean).any(axis=0))[0])
        assert moved == set(lnl_cloud.x_chains())
        assert moved == X_CHAINS


@pytest.fixture(scope="module")
def design():
    return lnl_tb_run.build_design()


@pytest.mark.parametrize("delay", SCAN_OUT_DELAYS)
def test_top_partition_scan_out_delay(design, delay):
    out = sim.BUILD_ROOT / "top" / "partition_delay" / DELAY_CASE
    case_dir = sim.shared(f"top_partition_delay_{DELAY_CASE}",
                          lambda: lnl_tb_cases.write_model_case(DIAGNOSIS[DELAY_CASE], out, DIAGNOSIS_FLAGS,
                                                                ("compare", "swap")))
    log = lnl_tb_run.run_case(design, case_dir, plusargs=[f"+scan_out_delay={delay}"])
    assert f"partition: scan_out delay {delay} for" in log
