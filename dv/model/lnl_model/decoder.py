"""Stream decoder: slices, pattern records, expect words and decoder actions."""

from dataclasses import dataclass, field
from typing import NamedTuple

import numpy as np

from . import prpg
from .bits import BitReader
from .code import MAX_LENGTH
from .profile import CLUSTER_WIDTH, MAX_CHAINS, Header, cluster_widths, clusters_per_slice, diagnosis_passes

BLOCK_BITS = 8
BLOCKS_PER_CLUSTER = CLUSTER_WIDTH // BLOCK_BITS
HELD_CLUSTER = (1 << BLOCKS_PER_CLUSTER) - 1

# Action kinds: raw reads and continuations, then the codewords of a row
HEADER = 0
MASK_WORD = 1
EXPECT_WORD = 2
CONTINUATION = 3
CELL = 4
FAIL_CELL = 5
LENGTH = 6
BLOCK = 7
LAST_BLOCK = 8

KIND_NAMES = ("header", "mask word", "expect word", "continuation", "cell", "fail-cluster cell",
              "length", "block", "last block")
CODEWORD_KINDS = frozenset((CELL, FAIL_CELL, LENGTH, BLOCK, LAST_BLOCK))
BLOCK_KINDS = frozenset((BLOCK, LAST_BLOCK))
ROOM_KINDS = frozenset((HEADER, CONTINUATION, LENGTH, LAST_BLOCK))

# Command field of an action
NO_COMMAND = -2
PATTERN_COMMAND = -1

ERROR_FRAMING = 1
ERROR_PROFILE = 2


class Action(NamedTuple):
    """One decoder action: a raw read, a continuation or one codeword of a row.

    bits is what the action consumes, the codeword length plus 8 for a raw
    block. An invalid codeword consumes nothing, and its bits is the number of
    valid bits from its start with which it is seen as invalid. error is the
    code raised in the cycle that takes the action (or sees the invalid
    codeword).
    """
    kind: int
    bits: int
    command: int = NO_COMMAND
    record: int = 0
    expect: int = 0
    error: int = 0
    invalid: bool = False

    @property
    def codeword(self):
        return self.kind in CODEWORD_KINDS

    @property
    def completes(self):
        return self.command != NO_COMMAND

    @property
    def needs_room(self):
        return self.kind in ROOM_KINDS


class StreamError(Exception):
    """A stream fault the core detects, with the action that detects it."""

    code = ERROR_FRAMING

    def __init__(self, message, action):
        super().__init__(message)
        self.action = action._replace(error=self.code)


class FramingError(StreamError):
    code = ERROR_FRAMING


class ProfileError(StreamError):
    code = ERROR_PROFILE


class StreamEnd(Exception):
    """The stream stops before the last pattern is complete."""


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
    clusters: tuple = None
    diagnose: bool = False
    tp_entry: int = 0

    @property
    def passes(self):
        return diagnosis_passes(self.chain_count) if self.diagnose else 1

    @property
    def unload_shifts(self):
        return self.passes * self.chain_length


@dataclass
class Decoded:
    records: list
    slices: list
    expect: list
    actions: list
    counts: dict = field(default_factory=dict)
    bits_used: int = 0
    error: object = None
    # A pattern whose header was read before a decode error in its cube. Its
    # record is queued and its pattern command reaches the assembler, so the
    # session still has it. partial_slices are the whole slices of the
    # clusters pushed before the error.
    partial: Record = None
    partial_slices: object = None
    # Block mask M of every placement in stream order, bit b for block b
    block_masks: object = None


class LastSlice:
    """The assembler's last-slice register R and the merge of placed clusters.

    Patterns are placed whole, so the merge runs over slices: a chain keeps
    the bit of its last refreshed placement, or what R held before the
    pattern. Chains at or above the chain count are neither placed nor
    written.
    """

    def __init__(self):
        self.bits = np.zeros(MAX_CHAINS, dtype=np.uint8)

    def place(self, generated, masks, chain_count):
        """Slices (rows, 256) of one pattern from its generated clusters
        (rows, K * 64) and block masks (rows, K), or None for no held block."""
        rows = len(generated)
        slices = np.zeros((rows, MAX_CHAINS), dtype=np.uint8)
        if rows == 0:
            return slices
        if masks is None or not masks.any():
            slices[:, :chain_count] = generated[:, :chain_count]
            self.bits[:chain_count] = generated[-1, :chain_count]
            return slices

        # held flag of every chain of every slice
        held = np.unpackbits(np.asarray(masks, dtype=np.uint8)[:, :, None], axis=2, bitorder="little")
        held = np.repeat(held, BLOCK_BITS, axis=2).reshape(rows, -1)[:, :chain_count].astype(bool)

        # row of each chain's last refresh, -1 before the first
        source = np.where(held, -1, np.arange(rows)[:, None])
        np.maximum.accumulate(source, axis=0, out=source)
        chains = np.arange(chain_count)
        values = generated[np.maximum(source, 0), chains]
        values = np.where(source >= 0, values, self.bits[:chain_count])

        slices[:, :chain_count] = values
        self.bits[:chain_count] = values[-1]
        return slices


def pattern_slices(clusters, masks, record, begin, end, last_slice):
    """Whole slices of the clusters begin to end of a pattern, after holds."""
    per_slice = clusters_per_slice(record.chain_count)
    end = begin + (end - begin) // per_slice * per_slice
    generated = clusters[begin:end].reshape(-1, per_slice * CLUSTER_WIDTH)
    return last_slice.place(generated, masks[begin:end].reshape(-1, per_slice), record.chain_count)


def mask_above(chain_count):
    return ((1 << MAX_CHAINS) - 1) ^ ((1 << chain_count) - 1)


def invalid_bits(length_table, window):
    """Valid bits from a codeword start at which the zero-padded view matches nothing."""
    for valid in range(1, MAX_LENGTH + 1):
        padded = window >> (MAX_LENGTH - valid) << (MAX_LENGTH - valid)
        if length_table[padded] == 0:
            return valid
    raise ValueError("window matches a codeword")


class Decoder:
    def __init__(self, bits, profiles, static_mask=0):
        self.reader = BitReader(bits)
        self.profiles = profiles
        self.static_mask = static_mask
        self.bank = 0
        self.use_profile(profiles[0])
        self.records, self.expect, self.actions = [], [], []
        self.taps, self.inverts, self.literal, self.masks = [], [], {}, []
        self.counts = dict(cell=0, length=0, block=0, raw_block=0, failed_cluster=0, group=0)
        self.last_new_mask = 0
        self.leftover, self.leftover_cell, self.leftover_hold = 0, None, False
        self.first = 0

    def use_profile(self, profile):
        self.profile = profile
        self.index_table, self.length_table = profile.code().table()

    def act(self, kind, bits, command=NO_COMMAND, record=0, expect=0):
        self.actions.append(Action(kind, bits, command, record, expect))

    def raw(self, width, what):
        if self.reader.remaining() < width:
            raise StreamEnd(f"stream ends inside {what}")
        return self.reader.raw(width)

    def codeword(self, kind):
        """Index and length of the next codeword, read in a slot of the given kind."""
        reader = self.reader
        if reader.remaining() <= 0:
            raise StreamEnd("stream ends before a codeword")
        window = reader.peek16()
        length = int(self.length_table[window])
        if length == 0:
            seen = invalid_bits(self.length_table, window)
            raise FramingError(f"no codeword at bit {reader.pos}", Action(kind, seen, invalid=True))
        if length > reader.remaining():
            raise StreamEnd("stream ends inside a codeword")
        reader.pos += length
        return int(self.index_table[window]), length

    def place(self, cell, count, hold):
        # a held cluster ignores its cell, so it is generated with cell 0
        tap, inverted = (0, 0) if hold else cell
        self.taps.extend([tap] * count)
        self.inverts.extend([inverted] * count)
        self.masks.extend([HELD_CLUSTER if hold else 0] * count)

    def pattern(self):
        header, valid = Header.parse(self.raw(32, "a header"))
        if not valid or header.seq != len(self.records) & 0xFF:
            raise FramingError(f"bad header for stream pattern {len(self.records)}", Action(HEADER, 32))
        if header.swap:
            self.bank += 1
            if self.bank >= len(self.profiles):
                raise ProfileError("swap without a ready shadow", Action(HEADER, 32))
            self.use_profile(self.profiles[self.bank])
        profile = self.profile
        new_mask = header.mask_mode == 1
        self.act(HEADER, 32, PATTERN_COMMAND, record=0 if new_mask else 1)
        if new_mask:
            self.last_new_mask = self.raw(256, "a mask")
            for word in range(4):
                self.act(MASK_WORD, 64, record=1 if word == 3 else 0)
        mask = {0: 0, 1: self.last_new_mask, 2: self.last_new_mask, 3: self.static_mask}[header.mask_mode]
        record = Record(seq=header.seq, capture_code=header.capture_code, mask_mode=header.mask_mode,
                        compare=header.compare, last=header.last, chain_count=profile.chain_count,
                        chain_length=profile.chain_length, mask=mask | mask_above(profile.chain_count),
                        swap=header.swap, diagnose=header.diagnose, tp_entry=header.tp_entry)
        self.records.append(record)

        widths = cluster_widths(profile.chain_count)
        total = profile.chain_length * len(widths)
        first = self.first = len(self.taps)
        placed = 0
        if self.leftover:
            run = min(self.leftover, total)
            if header.last and self.leftover > run:
                raise FramingError("group continues past the last pattern", Action(CONTINUATION, 0, run))
            self.act(CONTINUATION, 0, run)
            self.place(self.leftover_cell, run, self.leftover_hold)
            self.leftover -= run
            placed += run

        while placed < total:
            width = widths[placed % len(widths)]
            blocks = -(-width // BLOCK_BITS)
            index, length = self.codeword(CELL)
            self.counts["cell"] += 1
            if index == profile.fail_cluster:
                self.act(FAIL_CELL, length)
                self.failed_cluster(width, blocks)
                placed += 1
                continue
            self.act(CELL, length)
            cell = profile.cells[index]
            hold = profile.is_hold(index)
            index, length = self.codeword(LENGTH)
            size = 1 << profile.log2_len[index]
            run = min(size, total - placed)
            self.counts["length"] += 1
            self.counts["group"] += 1
            if header.last and size > run:
                raise FramingError("group runs past the last pattern", Action(LENGTH, length, run))
            self.act(LENGTH, length, run)
            self.place(cell, run, hold)
            self.leftover, self.leftover_cell, self.leftover_hold = size - run, cell, hold
            placed += run

        words = []
        if header.compare:
            for _ in range(record.unload_shifts):
                words.append(self.raw(32, "an expect section"))
                self.act(EXPECT_WORD, 32, expect=1)
        self.expect.append(words)
        record.clusters = (first, len(self.taps))
        return header.last

    def failed_cluster(self, width, blocks):
        profile = self.profile
        self.counts["failed_cluster"] += 1
        word = held = 0
        for b in range(blocks):
            last = b == blocks - 1
            kind = LAST_BLOCK if last else BLOCK
            index, length = self.codeword(kind)
            self.counts["block"] += 1
            bits = length
            if index == profile.fail_block:
                block = self.raw(BLOCK_BITS, "a raw block")
                bits += BLOCK_BITS
                self.counts["raw_block"] += 1
            elif profile.hold_block_enable and index == profile.hold_block:
                block = 0
                held |= 1 << b
            else:
                block = profile.dictionary[index]
            word |= block << (BLOCK_BITS * b)
            self.act(kind, bits, 1 if last else NO_COMMAND)
        self.literal[len(self.taps)] = word & ((1 << width) - 1)
        self.taps.append(-1)
        self.inverts.append(0)
        self.masks.append(held)

    def clusters(self, stream_seed):
        total = len(self.taps)
        states = prpg.lfsr_states(stream_seed, total)
        taps = np.array(self.taps, dtype=np.int64)
        clusters = prpg.clusters(states, np.where(taps >= 0, taps, 0), np.array(self.inverts, dtype=np.uint8))
        for position, word in self.literal.items():
            clusters[position] = [(word >> j) & 1 for j in range(CLUSTER_WIDTH)]
        return clusters

    def slices(self, clusters, masks, last_slice):
        slices = []
        for record in self.records:
            if record.clusters is None:
                break
            slices.append(pattern_slices(clusters, masks, record, *record.clusters, last_slice))
        return slices


def decode(bits, profiles, stream_seed, static_mask=0, report_errors=False):
    """Decode a whole stream. profiles[0] is active at the start, the rest are taken by swaps in order.

    With report_errors, a framing or profile error ends the action list with
    the action that detects it, and error holds (code, message, action index).
    Only the patterns completed before it keep their slices.
    """
    decoder = Decoder(bits, profiles, static_mask)
    error = None
    partial = None
    try:
        while not decoder.pattern():
            pass
    except StreamError as fault:
        if not report_errors:
            raise
        decoder.actions.append(fault.action)
        error = (fault.code, str(fault), len(decoder.actions) - 1)
        if decoder.records and decoder.records[-1].clusters is None:
            # a bad header appends no record, so this one was read
            partial = decoder.records.pop()
            partial.clusters = (decoder.first, len(decoder.taps))
        decoder.expect = decoder.expect[:len(decoder.records)]
    counts = dict(decoder.counts)
    counts["codewords"] = counts["cell"] + counts["length"] + counts["block"]
    clusters = decoder.clusters(stream_seed)
    masks = np.array(decoder.masks, dtype=np.uint8)

    # R is cleared at the reseed, so the stream's slices start from zeros
    last_slice = LastSlice()
    slices = decoder.slices(clusters, masks, last_slice)
    partial_slices = pattern_slices(clusters, masks, partial, *partial.clusters, last_slice) if partial else None
    return Decoded(records=decoder.records, slices=slices, expect=decoder.expect,
                   actions=decoder.actions, counts=counts, bits_used=decoder.reader.pos, error=error,
                   partial=partial, partial_slices=partial_slices, block_masks=masks)
