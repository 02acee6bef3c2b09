"""Encoder choices: cells by hit count, failed clusters and power-of-two groups."""

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cubes, prpg
from lnl_model.decoder import CELL, CONTINUATION, FAIL_CELL, LENGTH, Decoder
from lnl_model.encoder import Encoder

STREAM_SEED, _ = cubes.seeds()
CHAINS = 128
LENGTH_CELLS = 32
CLUSTER_BITS = 64
TAPS = 64
MAX_GROUP = 4096


def cluster_cubes(patterns):
    """Care and value of every cluster in placement order: slice by slice, chain 0 first."""
    care, value = [], []
    for cube in patterns:
        for row in range(cube.chain_length):
            for first in range(0, CHAINS, CLUSTER_BITS):
                care.append(cube.care[row, first:first + CLUSTER_BITS])
                value.append(cube.value[row, first:first + CLUSTER_BITS])
    return np.array(care, dtype=bool), np.array(value, dtype=bool)


def fit_table(patterns):
    """fits[c, k]: cell c (tap + 64 * inverted) generates a cluster that matches cluster k's care bits."""
    care, value = cluster_cubes(patterns)
    states = prpg.lfsr_states(STREAM_SEED, len(care))
    fits = np.zeros((2 * TAPS, len(care)), dtype=bool)
    for cell in range(2 * TAPS):
        taps = np.full(len(care), cell % TAPS)
        inverted = np.full(len(care), cell // TAPS)
        generated = prpg.clusters(states, taps, inverted).astype(bool)
        fits[cell] = ~((generated ^ value) & care).any(axis=1)
    return fits, care.any(axis=1)


def decoded_steps(encoding):
    """Groups as (first cluster, size, cell) and the failed cluster positions, from the decoder."""
    decoder = Decoder(encoding.bits, encoding.profiles)
    while not decoder.pattern():
        pass
    groups, failed = [], []
    position = 0
    for action in decoder.actions:
        if action.kind == CONTINUATION:
            groups[-1][1] += action.command
            position += action.command
        elif action.kind == LENGTH:
            cell = decoder.taps[position] + TAPS * decoder.inverts[position]
            groups.append([position, action.command, cell])
            position += action.command
        elif action.kind == FAIL_CELL:
            failed.append(position)
            position += 1
    assert position == len(decoder.taps)
    assert sum(1 for a in decoder.actions if a.kind == CELL) == len(groups)
    return groups, failed


@pytest.fixture(scope="module", params=[(2, 0.05), (6, 0.02)], ids=["two_cells_5pct", "six_cells_2pct"])
def session(request):
    max_cells, care_fraction = request.param
    patterns = cubes.uniform_cubes(4, CHAINS, LENGTH_CELLS, seed=31, care_fraction=care_fraction)
    encoding = Encoder(patterns, STREAM_SEED, max_cells=max_cells).encode()
    fits, has_care = fit_table(patterns)
    groups, failed = decoded_steps(encoding)
    return max_cells, fits, has_care, groups, failed


def test_cells_chosen_by_hit_count(session):
    max_cells, fits, has_care, groups, failed = session
    hits = (fits & has_care).sum(axis=1)
    used = {cell for _, _, cell in groups}
    assert groups and failed, "the cube set should need both groups and failed clusters"
    assert len(used) <= max_cells
    threshold = np.sort(hits)[::-1][max_cells - 1]
    for cell in used:
        assert hits[cell] >= threshold, f"cell {cell} has {hits[cell]} hits, below the top {max_cells}"


def test_failed_cluster_exactly_where_no_cell_fits(session):
    _, fits, _, groups, failed = session
    used = sorted({cell for _, _, cell in groups})
    any_fit = fits[used].any(axis=0)
    assert not any_fit[failed].any()
    placed = np.zeros(fits.shape[1], dtype=bool)
    for first, size, _ in groups:
        placed[first:first + size] = True
    assert np.array_equal(~placed, ~any_fit)


def test_group_is_the_longest_power_of_two(session):
    _, fits, _, groups, _ = session
    used = sorted({cell for _, _, cell in groups})
    total = fits.shape[1]
    for first, size, cell in groups:
        assert size & (size - 1) == 0 and size <= MAX_GROUP, f"group of {size} at {first}"
        assert fits[cell, first:first + size].all(), f"cell {cell} does not fit its group at {first}"
        if 2 * size <= MAX_GROUP and first + 2 * size <= total:
            longer = fits[used, first:first + 2 * size].all(axis=1)
            assert not longer.any(), f"a group of {2 * size} fits at {first}"
