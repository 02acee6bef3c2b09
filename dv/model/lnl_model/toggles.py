"""Shift toggle count of every shift pulse of a session."""

import numpy as np

from .profile import MAX_CHAINS


def link_flags(partition, rows):
    """(rows + 1, 256) flags of the inverting links, link k into cell k."""
    flags = np.zeros((rows + 1, MAX_CHAINS), dtype=bool)
    for chain, links in partition.links.items():
        for link in links:
            if link <= rows:
                flags[link, chain] = True
    return flags


class ScanCells:
    """Every chain's cells up to the session's longest chain, with unknown flags.

    Row i holds cell i, cell 0 being next to scan_in. Every cell is unknown
    at the session start. The partition is the geometry of the last pattern
    that captured (the first pattern's before any capture), and only its
    chains and cells are counted.
    """

    def __init__(self, rows, links, chain_count, chain_length):
        self.values = np.zeros((rows, MAX_CHAINS), dtype=bool)
        self.unknown = np.ones((rows, MAX_CHAINS), dtype=bool)
        self.links = links
        self.count = chain_count
        self.length = chain_length

    def capture(self, values, unknown, chain_count, chain_length):
        """Take a captured pattern, rows in slice order. Chains at or above
        its count and cells past its length are not modelled."""
        self.count, self.length = chain_count, chain_length
        self.values[:chain_length] = np.asarray(values, dtype=bool)[::-1]
        self.unknown[:chain_length] = np.asarray(unknown, dtype=bool)[::-1]
        self.unknown[chain_length:] = True
        self.unknown[:, chain_count:] = True

    def scan_out(self):
        return self.values[self.length - 1] ^ self.links[self.length]

    def shift(self, scan_in, known):
        """One shift pulse. Returns the cells of the partition that change,
        leaving out those whose old or new value is unknown."""
        values = np.empty_like(self.values)
        values[1:] = self.values[:-1]
        values[0] = scan_in
        values ^= self.links[:len(values)]
        unknown = np.empty_like(self.unknown)
        unknown[1:] = self.unknown[:-1]
        unknown[0] = ~np.asarray(known, dtype=bool)
        changed = (values ^ self.values) & ~self.unknown & ~unknown
        toggles = int(np.count_nonzero(changed[:self.length, :self.count]))
        self.values, self.unknown = values, unknown
        return toggles


def session_toggles(result):
    """(pulse, count) of every shift pulse of a SessionResult kept with its
    shifts and captured values.

    A scan-in bit is known on the chains below the count of the next pattern
    to capture, or of the partition when none does. A recirculated bit takes
    the flag of the scan-out bit it came from. The captured X flags come from
    the capture function.
    """
    timing = result.timing
    patterns = result.patterns
    counts = result.loaded_chain_counts
    first_capture = {}
    for pattern, cycle, _ in timing.captures:
        first_capture[pattern] = min(cycle, first_capture.get(pattern, cycle))
    captures = sorted((cycle, pattern) for pattern, cycle in first_capture.items())

    rows = max(pattern.length for pattern in patterns)
    cells = ScanCells(rows, link_flags(result.config.chains, rows), counts[0], patterns[0].length)
    polarity = np.array([(result.config.polarity >> c) & 1 for c in range(MAX_CHAINS)], dtype=bool)
    chains = np.arange(MAX_CHAINS)
    zeros = np.zeros(MAX_CHAINS, dtype=bool)

    toggles = []
    taken = 0
    for pulse, load, unload in timing.shifts:
        while taken < len(captures) and captures[taken][0] < pulse:
            pattern = captures[taken][1]
            values, unknown = result.captured[pattern]
            cells.capture(values, unknown, counts[pattern], patterns[pattern].length)
            taken += 1

        if unload is not None and recirculates(patterns[unload[0]], unload[1]):
            scan_in = cells.scan_out() ^ polarity
            known = ~cells.unknown[cells.length - 1] & (chains < cells.count)
        else:
            scan_in = result.slices[load[0]][load[1]] if load is not None else zeros
            following = counts[captures[taken][1]] if taken < len(captures) else cells.count
            known = chains < following
        toggles.append((pulse, cells.shift(scan_in, known)))
    return toggles


def recirculates(pattern, shift):
    """Unload shift of a diagnosis pattern in a pass that feeds scan_out back."""
    return pattern.diagnose and shift < (pattern.passes - 1) * pattern.length


def recirculating_passes(result):
    """(first, last) pulse of every recirculating pass that pulsed."""
    passes = {}
    for pulse, _, unload in result.timing.shifts:
        if unload is not None and recirculates(result.patterns[unload[0]], unload[1]):
            key = (unload[0], unload[1] // result.patterns[unload[0]].length)
            first, _ = passes.get(key, (pulse, pulse))
            passes[key] = (first, pulse)
    return [passes[key] for key in sorted(passes)]

