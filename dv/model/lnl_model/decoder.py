"""Stream decoder: slices, pattern records, expect words and decoder actions."""

from dataclasses import dataclass, field

import numpy as np

from . import prpg
from .bits import BitReader
from .profile import CLUSTER_WIDTH, MAX_CHAINS, Header, cluster_widths

BLOCK_BITS = 8

# Action conditions
COND_NONE = 0
COND_COMMAND = 1
COND_HEADER = 2
COND_EXPECT = 3

# Command field of an action
NO_COMMAND = -2
PATTERN_COMMAND = -1


class FramingError(Exception):
    pass


class ProfileError(Exception):
    pass


@dataclass
class Record:
    seq: int
    capture_code: int
    mask_mode: int
    compare: bool
    last: bool
    chain_count: int
    chain_length: int
    mask: int
    swap: bool = False


@dataclass
class Decoded:
    records: list
    slices: list
    expect: list
    actions: list
    counts: dict = field(default_factory=dict)
    bits_used: int = 0


def mask_above(chain_count):
    return ((1 << MAX_CHAINS) - 1) ^ ((1 << chain_count) - 1)


def decode(bits, profiles, stream_seed, static_mask=0):
    """Decode a whole stream. profiles[0] is active at the start, the rest are taken by swaps in order."""
    reader = BitReader(bits)
    bank = 0
    profile = profiles[0]
    index_table, length_table = profile.code().table()

    records, expect, actions = [], [], []
    taps, inverts, literal = [], [], {}
    counts = dict(cell=0, length=0, block=0, raw_block=0, failed_cluster=0, group=0)
    last_new_mask = 0
    leftover, leftover_cell = 0, None
    seq = 0

    def act(nbits, cond, command=NO_COMMAND, record=0, expect_push=0):
        actions.append((nbits, cond, command, record, expect_push))

    def codeword():
        if reader.remaining() <= 0:
            raise FramingError("stream ends before a codeword")
        window = reader.peek16()
        length = int(length_table[window])
        if length == 0:
            raise FramingError(f"no codeword at bit {reader.pos}")
        if length > reader.remaining():
            raise FramingError("stream ends inside a codeword")
        reader.pos += length
        return int(index_table[window]), length

    while True:
        if reader.remaining() < 32:
            raise FramingError("stream ends before a header")
        header, valid = Header.parse(reader.raw(32))
        if not valid or header.seq != seq:
            raise FramingError(f"bad header for pattern {len(records)}")
        seq = (seq + 1) & 0xFF
        if header.swap:
            bank += 1
            if bank >= len(profiles):
                raise ProfileError("swap without a ready shadow")
            profile = profiles[bank]
            index_table, length_table = profile.code().table()
        new_mask = header.mask_mode == 1
        act(32, COND_HEADER, PATTERN_COMMAND, record=0 if new_mask else 1)
        if new_mask:
            last_new_mask = reader.raw(256)
            for word in range(4):
                act(64, COND_NONE, record=1 if word == 3 else 0)
        mask = {0: 0, 1: last_new_mask, 2: last_new_mask, 3: static_mask}[header.mask_mode]
        mask |= mask_above(profile.chain_count)
        records.append(Record(seq=header.seq, capture_code=header.capture_code, mask_mode=header.mask_mode,
                              compare=header.compare, last=header.last, chain_count=profile.chain_count,
                              chain_length=profile.chain_length, mask=mask, swap=header.swap))

        widths = cluster_widths(profile.chain_count)
        per_slice = len(widths)
        total = profile.chain_length * per_slice
        placed = 0
        slice_start = len(taps)

        if leftover:
            run = min(leftover, total)
            act(0, COND_COMMAND, run)
            taps.extend([leftover_cell[0]] * run)
            inverts.extend([leftover_cell[1]] * run)
            leftover -= run
            placed += run

        while placed < total:
            index, length = codeword()
            counts["cell"] += 1
            act(length, COND_NONE)
            if index == profile.fail_cluster:
                counts["failed_cluster"] += 1
                width = widths[placed % per_slice]
                blocks = -(-width // BLOCK_BITS)
                word = 0
                for b in range(blocks):
                    index, length = codeword()
                    counts["block"] += 1
                    nbits = length
                    if index == profile.fail_block:
                        if reader.remaining() < BLOCK_BITS:
                            raise FramingError("stream ends inside a raw block")
                        block = reader.raw(BLOCK_BITS)
                        nbits += BLOCK_BITS
                        counts["raw_block"] += 1
                    else:
                        block = profile.dictionary[index]
                    word |= block << (BLOCK_BITS * b)
                    last = b == blocks - 1
                    act(nbits, COND_COMMAND if last else COND_NONE, 1 if last else NO_COMMAND)
                literal[len(taps)] = word & ((1 << width) - 1)
                taps.append(-1)
                inverts.append(0)
                placed += 1
            else:
                cell = profile.cells[index]
                index, length = codeword()
                counts["length"] += 1
                counts["group"] += 1
                size = 1 << profile.log2_len[index]
                run = min(size, total - placed)
                act(length, COND_COMMAND, run)
                taps.extend([cell[0]] * run)
                inverts.extend([cell[1]] * run)
                leftover, leftover_cell = size - run, cell
                placed += run

        words = []
        if header.compare:
            for _ in range(profile.chain_length):
                if reader.remaining() < 32:
                    raise FramingError("stream ends inside an expect section")
                words.append(reader.raw(32))
                act(32, COND_EXPECT, expect_push=1)
        expect.append(words)
        records[-1].cluster_range = (slice_start, len(taps))

        if header.last:
            if leftover:
                raise FramingError("group runs past the last pattern")
            break

    # cluster values
    total = len(taps)
    states = prpg.lfsr_states(stream_seed, total)
    tap_array = np.array(taps)
    generated = tap_array >= 0
    clusters = prpg.clusters(states, np.where(generated, tap_array, 0), np.array(inverts))
    for position, word in literal.items():
        clusters[position] = [(word >> j) & 1 for j in range(CLUSTER_WIDTH)]

    slices = []
    for record in records:
        begin, end = record.cluster_range
        rows = clusters[begin:end].reshape(record.chain_length, -1)
        full = np.zeros((record.chain_length, MAX_CHAINS), dtype=np.uint8)
        full[:, :record.chain_count] = rows[:, :record.chain_count]
        slices.append(full)
    counts["codewords"] = counts["cell"] + counts["length"] + counts["block"]
    return Decoded(records=records, slices=slices, expect=expect, actions=actions, counts=counts,
                   bits_used=reader.pos)
