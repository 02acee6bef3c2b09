"""LFSR, phase shifter and MISR of the pseudorandom generator."""

import numpy as np

WIDTH = 64
MASK = (1 << WIDTH) - 1
FEEDBACK = 0x1B
MISR_INPUTS = 16
HOLD_CELL_BASE = 40
HOLD_BLOCKS = 8
HOLD_RATE_MAX = 3

PS_TAPS = [(j, (7 * j + 13) % WIDTH, (23 * j + 37) % WIDTH) for j in range(WIDTH)]


def lfsr_step(state):
    return ((state << 1) & MASK) ^ (FEEDBACK if state >> 63 else 0)


def lfsr_states(seed, count):
    """States used by clusters 0 .. count - 1, starting from the seed."""
    out = np.empty(count, dtype=np.uint64)
    state = seed & MASK
    for i in range(count):
        out[i] = state
        state = ((state << 1) & MASK) ^ (FEEDBACK if state >> 63 else 0)
    return out


def state_bits(states):
    """(n, 64) bits of the states, bit i in column i."""
    states = np.ascontiguousarray(states, dtype="<u8")
    return np.unpackbits(states.view(np.uint8).reshape(-1, 8), axis=1, bitorder="little")


def phase_shift_bits(bits):
    """Phase shifter outputs without the extra input, from state bits (n, 64)."""
    first = np.array([t[1] for t in PS_TAPS])
    second = np.array([t[2] for t in PS_TAPS])
    return bits ^ bits[:, first] ^ bits[:, second]


def clusters(states, taps, inverted):
    """Clusters (n, 64) for per-cluster cell taps and polarities."""
    bits = state_bits(states)
    extra = bits[np.arange(len(bits)), np.asarray(taps)] ^ np.asarray(inverted, dtype=np.uint8)
    return phase_shift_bits(bits) ^ extra[:, None]


def cluster(state, tap, inverted):
    extra = ((state >> tap) & 1) ^ int(inverted)
    value = 0
    for j, a, b in PS_TAPS:
        bit = ((state >> j) ^ (state >> a) ^ (state >> b) ^ extra) & 1
        value |= bit << j
    return value


def held_blocks(states, hold):
    """LBIST block masks, bit b set where block b of the cluster is held at hold rate k.

    Block b refreshes when state cells 40 + b, 48 + b and 56 + b, the first k
    of them, are all 1.
    """
    bits = state_bits(states)
    refresh = np.ones((len(bits), HOLD_BLOCKS), dtype=np.uint8)
    for i in range(hold):
        base = HOLD_CELL_BASE + HOLD_BLOCKS * i
        refresh &= bits[:, base:base + HOLD_BLOCKS]
    return np.packbits(1 - refresh, axis=1, bitorder="little")[:, 0]


def misr_step(state, inputs):
    return lfsr_step(state) ^ (inputs & ((1 << MISR_INPUTS) - 1))
