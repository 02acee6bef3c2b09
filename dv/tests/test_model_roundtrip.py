import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cubes, prpg
from lnl_model.decoder import (BLOCK, CELL, CONTINUATION, FAIL_CELL, LAST_BLOCK, LENGTH, NO_COMMAND, PATTERN_COMMAND,
                               decode)
from lnl_model.encoder import encode
from lnl_model.profile import CLUSTER_WIDTH, cluster_widths

STREAM_SEED, _ = cubes.seeds()


def check_round_trip(patterns, max_blocks=31):
    encoding = encode(patterns, STREAM_SEED, max_blocks=max_blocks)
    decoded = decode(encoding.bits, encoding.profiles, STREAM_SEED)

    # care bits and fill
    assert len(decoded.slices) == len(patterns)
    states_used = 0
    for cube, slices, expected in zip(patterns, decoded.slices, encoding.slices):
        assert np.array_equal(slices, expected)
        chains = cube.chain_count
        assert not np.any((slices[:, :chains] ^ cube.value) & cube.care)
        assert not np.any(slices[:, chains:])
        states_used += cube.chain_length * len(cluster_widths(chains))

    # every non-failed cluster is one of the two clusters of its LFSR state
    states = prpg.lfsr_states(STREAM_SEED, states_used)
    base = prpg.phase_shift_bits(prpg.state_bits(states))
    position = 0
    off_sequence = 0
    for cube, slices in zip(patterns, decoded.slices):
        widths = cluster_widths(cube.chain_count)
        for row in slices:
            for k, width in enumerate(widths):
                bits = row[CLUSTER_WIDTH * k:CLUSTER_WIDTH * k + width]
                reference = base[position, :width]
                if not (np.array_equal(bits, reference) or np.array_equal(bits, 1 - reference)):
                    off_sequence += 1
                position += 1
    assert off_sequence <= decoded.counts["failed_cluster"]

    # codeword and cluster conservation
    assert decoded.counts == {k: v for k, v in encoding.counts.items() if k != "bits"}
    assert decoded.bits_used == len(encoding.bits)
    assert sum(a.bits for a in decoded.actions) == len(encoding.bits)
    commands = [a.command for a in decoded.actions if a.command != NO_COMMAND]
    assert commands.count(PATTERN_COMMAND) == len(patterns)
    assert sum(c for c in commands if c > 0) == states_used
    kinds = [a.kind for a in decoded.actions]
    assert sum(a.codeword for a in decoded.actions) == decoded.counts["codewords"]
    assert kinds.count(FAIL_CELL) == decoded.counts["failed_cluster"]
    assert kinds.count(LAST_BLOCK) == decoded.counts["failed_cluster"]
    assert kinds.count(LENGTH) == decoded.counts["group"]

    # a Cell codeword is followed by a Length, a fail-cluster codeword by one Block per 8 bits of width
    widths = [w for cube in patterns for _ in range(cube.chain_length) for w in cluster_widths(cube.chain_count)]
    placed = 0
    for i, action in enumerate(decoded.actions):
        if action.kind == CELL:
            assert decoded.actions[i + 1].kind == LENGTH
        if action.kind == FAIL_CELL:
            blocks = -(-widths[placed] // 8)
            assert [a.kind for a in decoded.actions[i + 1:i + 1 + blocks]] == [BLOCK] * (blocks - 1) + [LAST_BLOCK]
        if action.command > 0:
            placed += action.command
    assert placed == len(widths)
    return encoding, decoded


@pytest.mark.parametrize("name", ["uniform", "cone"])
@pytest.mark.parametrize("chains,length", [(256, 1024), (256, 48), (255, 40), (193, 40), (65, 32), (1, 64)])
def test_round_trip(name, chains, length):
    patterns = cubes.cube_set(name, 2 if length == 1024 else 4, chains, length)
    check_round_trip(patterns)


def test_raw_blocks_and_forced_failures():
    patterns = cubes.cube_set("cone", 3, 200, 32)
    for cube in patterns:
        forced = np.zeros((32, 4), dtype=bool)
        forced[::3, 3] = True
        cube.forced_failures = forced
    encoding, decoded = check_round_trip(patterns, max_blocks=2)
    assert decoded.counts["raw_block"] > 0
    assert decoded.counts["failed_cluster"] >= 3 * 11


def test_swap_and_masks():
    patterns = cubes.cube_set("uniform", 6, 128, 24)
    for i, cube in enumerate(patterns):
        cube.mask_mode = i % 4
        cube.mask = 0x1234 << i
        cube.swap = i == 3
    encoding, decoded = check_round_trip(patterns)
    assert len(encoding.profiles) == 2
    assert [r.swap for r in decoded.records] == [False, False, False, True, False, False]
    assert decoded.records[2].mask & 0xFFFFFFFF == (0x1234 << 1)
    assert decoded.records[0].mask == ((1 << 256) - 1) ^ ((1 << 128) - 1)


def test_group_crosses_pattern_boundary():
    # all-X cubes give groups of the maximal length, which run across patterns
    patterns = cubes.uniform_cubes(3, 64, 1024, seed=5, care_fraction=0.0)
    encoding, decoded = check_round_trip(patterns)
    continuations = [a for a in decoded.actions if a.kind == CONTINUATION]
    assert continuations
