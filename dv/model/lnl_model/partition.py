"""Scan paths of the partition: inverting links, chain polarity and planted defects."""

from dataclasses import dataclass, field

import numpy as np

from .profile import MAX_CHAINS

MAX_LENGTH = 1024


@dataclass
class Defect:
    pattern: int
    chain: int
    cell: int


@dataclass
class Partition:
    """Chains of the partition as the scan flops see them.

    Link k of a chain leads into cell k from cell k - 1, link 0 from scan_in
    and link L (the pattern's chain length) from the last cell to scan_out.
    Links above L are not on the path of a pattern of length L. Rows are in
    slice order, so row j holds cell L - 1 - j.
    """

    links: dict = field(default_factory=dict)
    defects: list = field(default_factory=list)

    def __post_init__(self):
        self._paths = {}

    @property
    def plain(self):
        return not self.links and not self.defects

    def add_link(self, chain, link):
        if not 0 <= chain < MAX_CHAINS or not 0 <= link <= MAX_LENGTH:
            raise ValueError(f"link {link} of chain {chain} is outside the partition")
        self.links.setdefault(chain, set()).add(link)
        self._paths = {}

    def inverting(self, length):
        """(L + 1, 256) flags of the links on the path, link k in row k."""
        if length not in self._paths:
            path = np.zeros((length + 1, MAX_CHAINS), dtype=bool)
            for chain, links in self.links.items():
                for link in links:
                    if link <= length:
                        path[link, chain] = True
            self._paths[length] = path
        return self._paths[length]

    def parity(self, length):
        """v[c]: the path of chain c inverts an odd number of times."""
        return np.bitwise_xor.reduce(self.inverting(length), axis=0)

    def parity_word(self, length):
        if not self.links:
            return 0
        return sum(1 << int(c) for c in np.flatnonzero(self.parity(length)))

    def load(self, slices):
        """Cell values after a load, slice j having crossed links 0 to L - 1 - j."""
        length = len(slices)
        if not self.links:
            return slices
        path = self.inverting(length)
        into = np.bitwise_xor.accumulate(path[:length], axis=0)[::-1]
        return (np.asarray(slices, dtype=bool) ^ into).astype(np.uint8)

    def unload(self, rows):
        """scan_out in unload shift j, cell L - 1 - j having crossed links L - j to L."""
        length = len(rows)
        if not self.links:
            return rows
        path = self.inverting(length)
        out = np.bitwise_xor.accumulate(path[::-1], axis=0)[:length]
        return np.asarray(rows, dtype=bool) ^ out

    def flips(self, pattern, length, chain_count):
        """(row, chain) of the cells whose captured value is flipped in a pattern."""
        cells = []
        for defect in self.defects:
            if defect.pattern != pattern:
                continue
            if not (0 <= defect.chain < chain_count and 0 <= defect.cell < length):
                raise ValueError(f"defect at chain {defect.chain} cell {defect.cell} is outside pattern {pattern}")
            cells.append((length - 1 - defect.cell, defect.chain))
        return cells

    def recirculate(self, rows, passes, polarity, chain_count):
        """Shift a captured pattern out over its diagnosis passes, one shift at a
        time through the links, feeding scan_out XOR CHAIN_POLARITY back in every
        pass but the last.

        Returns the scan_out rows of every unload shift, in unload order, and the
        recirculating passes, each checked on its own result. A chain whose
        polarity bit matches its path must hold its captured values after every
        pass, and any other chain must hold them inverted after an odd number of
        passes, or the model itself is wrong.
        """
        length = len(rows)
        count = chain_count
        path = self.inverting(length)[:, :count]
        feedback = np.array([(polarity >> c) & 1 for c in range(count)], dtype=bool)
        captured = np.asarray(rows, dtype=bool)[::-1, :count]
        wrong = feedback ^ self.parity(length)[:count]
        cells = captured.copy()
        reads = np.zeros((passes * length, MAX_CHAINS), dtype=bool)
        checked = []
        for rotation in range(passes):
            last = rotation == passes - 1
            for j in range(length):
                out = cells[-1] ^ path[length]
                reads[rotation * length + j, :count] = out
                scan_in = np.zeros(count, dtype=bool) if last else out ^ feedback
                cells[1:] = cells[:-1] ^ path[1:length]
                cells[0] = scan_in ^ path[0]
            if last:
                break
            inverted = (rotation + 1) % 2 == 1
            expected = captured ^ (wrong & inverted)
            if not np.array_equal(cells, expected):
                bad = sorted(set(np.flatnonzero((cells ^ expected).any(axis=0)).tolist()))
                raise AssertionError(f"chains {bad} do not hold their captured values after pass {rotation}")
            checked.append(rotation)
        return reads, checked


def parse_links(text):
    """Inverting links from "chain:link" pairs."""
    partition = Partition()
    for item in filter(None, text.split(",")):
        chain, _, link = item.partition(":")
        partition.add_link(int(chain), int(link))
    return partition


def parse_defects(text):
    defects = []
    for item in filter(None, text.split(",")):
        pattern, chain, cell = (int(v) for v in item.split(":"))
        defects.append(Defect(pattern, chain, cell))
    return defects
