"""X-masking compactor and the MISR over unloads."""

import numpy as np

from . import prpg

OUTPUTS = 16
CHAINS = 256


def output_offsets(group):
    if group <= 12:
        return 1, group + 2
    return {13: (2, 4), 14: (2, 5), 15: (2, 6)}[group]


def matrix():
    """(256, 16) 0/1 matrix, row c lists the outputs chain c feeds."""
    feeds = np.zeros((CHAINS, OUTPUTS), dtype=np.uint8)
    for chain in range(CHAINS):
        group, r = divmod(chain, OUTPUTS)
        d1, d2 = output_offsets(group)
        for output in (r, (r + d1) % OUTPUTS, (r + d2) % OUTPUTS):
            feeds[chain, output] ^= 1
    return feeds


FEEDS = matrix()
WEIGHTS = 1 << np.arange(OUTPUTS)


def mask_bits(mask):
    return np.array([(mask >> c) & 1 for c in range(CHAINS)], dtype=bool)


def compact(rows, mask, unknown=None):
    """Compacted words and X outputs of unload rows (n, 256) under a 256-bit chain mask."""
    keep = ~mask_bits(mask)
    values = (rows.astype(np.int64) * keep) @ FEEDS % 2
    words = values @ WEIGHTS
    if unknown is None:
        return words.astype(np.int64), np.zeros(len(rows), dtype=np.int64)
    x_outputs = ((unknown.astype(np.int64) * keep) @ FEEDS) > 0
    return (words & ~(x_outputs @ WEIGHTS)).astype(np.int64), (x_outputs @ WEIGHTS).astype(np.int64)


def misr(words, state=0):
    for word in words:
        state = prpg.misr_step(state, int(word))
    return state


def bypass(rows, mask, group, unknown=None):
    """Diagnosis shifts of one pass: output r shows chain 16 * group + r after masking."""
    chains = np.arange(OUTPUTS) + OUTPUTS * group
    keep = ~mask_bits(mask)[chains]
    words = (rows[:, chains].astype(np.int64) * keep) @ WEIGHTS
    if unknown is None:
        return words.astype(np.int64), np.zeros(len(rows), dtype=np.int64)
    x_outputs = (unknown[:, chains].astype(np.int64) * keep) @ WEIGHTS
    return (words & ~x_outputs).astype(np.int64), x_outputs.astype(np.int64)
