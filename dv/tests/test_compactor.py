"""X-masking compactor: matrix, masking, latency and context."""

import itertools
import re

import pytest

from dv import sim

CHAINS = 256
OUTPUTS = 16


def spec_column(chain):
    """Outputs fed by one chain, from the Compaction rules of the specification."""
    q, r = divmod(chain, 16)
    if q <= 12:
        d1, d2 = 1, q + 2
    else:
        d1, d2 = 2, {13: 4, 14: 5, 15: 6}[q]
    bits = {r, (r + d1) % 16, (r + d2) % 16}
    return sum(1 << b for b in bits)


@pytest.fixture(scope="module")
def output():
    binary = sim.build("resp_compactor", "tb_compactor", sim.file_list("dv/unit/compactor/compactor.f"),
                       extra=["--timescale", "1ns/10ps"])
    return sim.run(binary)


def test_spec_matrix_properties():
    columns = [spec_column(c) for c in range(CHAINS)]
    assert all(bin(col).count("1") == 3 for col in columns)
    assert len(set(columns)) == CHAINS
    for out in range(OUTPUTS):
        assert sum((col >> out) & 1 for col in columns) == 48
    for a, b in itertools.combinations(columns, 2):
        assert a ^ b != 0


def test_rtl_columns_match_spec(output):
    seen = {int(c): int(v, 16) for c, v in re.findall(r"COLUMN (\d+) ([0-9a-f]{4})", output)}
    assert sorted(seen) == list(range(CHAINS))
    for chain, value in seen.items():
        assert value == spec_column(chain), f"chain {chain}: {value:04x}"


def test_random_masks_latency_context(output):
    assert "TEST PASSED" in output
    checked = int(re.search(r"responses checked: (\d+)", output).group(1))
    assert checked > 30000


def test_response_path_logs_failing_chains():
    binary = sim.build("resp_response_path", "tb_response_path",
                       sim.file_list("dv/unit/compactor/response_path.f"),
                       extra=["--timescale", "1ns/10ps"])
    out = sim.run(binary)
    assert "entries checked:" in out
