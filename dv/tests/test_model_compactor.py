import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import compactor

RNG = np.random.default_rng(11)


def test_three_outputs_per_chain_and_48_per_output():
    feeds = compactor.FEEDS
    assert np.all(feeds.sum(axis=1) == 3)
    assert np.all(feeds.sum(axis=0) == 48)


def test_columns_are_distinct():
    columns = {tuple(row) for row in compactor.FEEDS}
    assert len(columns) == 256


def test_one_or_two_failing_chains_are_seen():
    feeds = compactor.FEEDS.astype(int)
    for a in range(256):
        for b in range(a + 1, 256):
            assert np.any((feeds[a] + feeds[b]) % 2)


def test_compaction_is_xor_of_unmasked_chains():
    rows = RNG.integers(0, 2, (20, 256)).astype(np.uint8)
    mask = int(RNG.integers(0, 1 << 62)) << 100 | 0xF0F
    words, _ = compactor.compact(rows, mask)
    for row, word in zip(rows, words):
        expected = 0
        for chain in range(256):
            if row[chain] and not mask >> chain & 1:
                for output in np.flatnonzero(compactor.FEEDS[chain]):
                    expected ^= 1 << int(output)
        assert word == expected


def test_masked_chain_never_reaches_an_output():
    rows = np.zeros((256, 256), dtype=np.uint8)
    np.fill_diagonal(rows, 1)
    unknown = rows.astype(bool)
    mask = sum(1 << c for c in range(0, 256, 3))
    words, x_words = compactor.compact(rows, mask, unknown)
    for chain in range(256):
        if mask >> chain & 1:
            assert words[chain] == 0 and x_words[chain] == 0
        else:
            assert x_words[chain] == int((compactor.FEEDS[chain] * compactor.WEIGHTS).sum())
