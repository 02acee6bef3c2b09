"""Canonical code of a profile and the length-limited construction."""

import numpy as np

MAX_LENGTH = 16
MAX_SYMBOLS = 32


class CanonicalCode:
    def __init__(self, len_count):
        # len_count[l] for l = 1 .. 16, index 0 unused
        self.len_count = [0] + [int(c) for c in len_count[1:MAX_LENGTH + 1]]
        self.first = [0] * (MAX_LENGTH + 1)
        self.base = [0] * (MAX_LENGTH + 1)
        self.limit = [0] * (MAX_LENGTH + 1)
        code = 0
        index = 0
        for length in range(1, MAX_LENGTH + 1):
            self.first[length] = code
            self.base[length] = index
            self.limit[length] = (code + self.len_count[length]) << (MAX_LENGTH - length)
            code = (code + self.len_count[length]) * 2
            index += self.len_count[length]
        self.symbols = index
        self._table = None

    def kraft_ok(self):
        total = sum(c << (MAX_LENGTH - l) for l, c in enumerate(self.len_count) if l)
        return total <= 1 << MAX_LENGTH

    def codeword(self, index):
        """(value, length) of a codeword index."""
        for length in range(1, MAX_LENGTH + 1):
            if index < self.base[length] + self.len_count[length]:
                return self.first[length] + index - self.base[length], length
        raise ValueError(f"index {index} has no codeword")

    def decode(self, window):
        """(index, length) of the 16-bit window value, or None if no length matches."""
        for length in range(1, MAX_LENGTH + 1):
            if window < self.limit[length]:
                value = window >> (MAX_LENGTH - length)
                return self.base[length] + value - self.first[length], length
        return None

    def table(self):
        """Index and length for every 16-bit window value (length 0 for no match)."""
        if self._table is None:
            windows = np.arange(1 << MAX_LENGTH)
            limits = np.array(self.limit[1:], dtype=np.int64)
            pos = np.searchsorted(limits, windows, side="right")
            lengths = np.where(pos < MAX_LENGTH, pos + 1, 0)
            safe = np.maximum(lengths, 1)
            first = np.array(self.first)[safe]
            base = np.array(self.base)[safe]
            index = base + (windows >> (MAX_LENGTH - safe)) - first
            self._table = (np.where(lengths > 0, index, -1), lengths)
        return self._table


def limited_lengths(weights, max_length=MAX_LENGTH):
    """Optimal code lengths of at most max_length bits (package-merge)."""
    count = len(weights)
    if count == 1:
        return [1]
    if count > 1 << max_length:
        raise ValueError("too many symbols for the length limit")
    leaves = sorted((w, (i,)) for i, w in enumerate(weights))
    current = list(leaves)
    for _ in range(max_length - 1):
        packages = [(current[k][0] + current[k + 1][0], current[k][1] + current[k + 1][1])
                    for k in range(0, len(current) - 1, 2)]
        current = sorted(leaves + packages, key=lambda item: item[0])
    lengths = [0] * count
    for _, members in current[:2 * count - 2]:
        for i in members:
            lengths[i] += 1
    return lengths


def len_count_of(lengths):
    counts = [0] * (MAX_LENGTH + 1)
    for length in lengths:
        counts[length] += 1
    return counts
