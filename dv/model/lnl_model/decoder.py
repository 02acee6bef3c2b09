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
COND_ERROR = 4

# Command field of an action
NO_COMMAND = -2
PATTERN_COMMAND = -1

ERROR_FRAMING = 1
ERROR_PROFILE = 2


class StreamError(Exception):
    """A stream fault the core detects, with the action that detects it."""

    code = ERROR_FRAMING

    def __init__(self, message, nbits, cond, command=NO_COMMAND):
        super().__init__(message)
        self.action = (nbits, cond, command, 0, 0)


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


@dataclass
class Decoded:
    records: list
    slices: list
    expect: list
    actions: list
    counts: dict = field(default_factory=dict)
    bits_used: int = 0
    error: object = None


def mask_above(chain_count):
    return ((1 << MAX_CHAINS) - 1) ^ ((1 << chain_count) - 1)


class Decoder:
    def __init__(self, bits, profiles, static_mask=0):
        self.reader = BitReader(bits)
        self.profiles = profiles
        self.static_mask = static_mask
        self.bank = 0
        self.use_profile(profiles[0])
        self.records, self.expect, self.actions = [], [], []
        self.taps, self.inverts, self.literal = [], [], {}
        self.counts = dict(cell=0, length=0, block=0, raw_block=0, failed_cluster=0, group=0)
        self.last_new_mask = 0
        self.leftover, self.leftover_cell = 0, None

    def use_profile(self, profile):
        self.profile = profile
        self.index_table, self.length_table = profile.code().table()

    def act(self, nbits, cond, command=NO_COMMAND, record=0, expect=0):
        self.actions.append((nbits, cond, command, record, expect))

    def raw(self, width, what):
        if self.reader.remaining() < width:
            raise StreamEnd(f"stream ends inside {what}")
        return self.reader.raw(width)

    def codeword(self):
        reader = self.reader
        if reader.remaining() <= 0:
            raise StreamEnd("stream ends before a codeword")
        window = reader.peek16()
        length = int(self.length_table[window])
        if length == 0:
            # seen in the first cycle whose zero-padded window matches nothing
            valid = next(v for v in range(17) if self.length_table[window >> (16 - v) << (16 - v)] == 0)
            raise FramingError(f"no codeword at bit {reader.pos}", valid, COND_ERROR)
        if length > reader.remaining():
            raise StreamEnd("stream ends inside a codeword")
        reader.pos += length
        return int(self.index_table[window]), length

    def place(self, cell, count):
        self.taps.extend([cell[0]] * count)
        self.inverts.extend([cell[1]] * count)

    def pattern(self):
        header, valid = Header.parse(self.raw(32, "a header"))
        if not valid or header.seq != len(self.records) & 0xFF:
            raise FramingError(f"bad header for stream pattern {len(self.records)}", 32, COND_HEADER)
        if header.swap:
            self.bank += 1
            if self.bank >= len(self.profiles):
                raise ProfileError("swap without a ready shadow", 32, COND_HEADER)
            self.use_profile(self.profiles[self.bank])
        profile = self.profile
        new_mask = header.mask_mode == 1
        self.act(32, COND_HEADER, PATTERN_COMMAND, record=0 if new_mask else 1)
        if new_mask:
            self.last_new_mask = self.raw(256, "a mask")
            for word in range(4):
                self.act(64, COND_NONE, record=1 if word == 3 else 0)
        mask = {0: 0, 1: self.last_new_mask, 2: self.last_new_mask, 3: self.static_mask}[header.mask_mode]
        record = Record(seq=header.seq, capture_code=header.capture_code, mask_mode=header.mask_mode,
                        compare=header.compare, last=header.last, chain_count=profile.chain_count,
                        chain_length=profile.chain_length, mask=mask | mask_above(profile.chain_count),
                        swap=header.swap)
        self.records.append(record)

        widths = cluster_widths(profile.chain_count)
        total = profile.chain_length * len(widths)
        first = len(self.taps)
        placed = 0
        if self.leftover:
            run = min(self.leftover, total)
            if header.last and self.leftover > run:
                raise FramingError("group continues past the last pattern", 0, COND_COMMAND, run)
            self.act(0, COND_COMMAND, run)
            self.place(self.leftover_cell, run)
            self.leftover -= run
            placed += run

        while placed < total:
            index, length = self.codeword()
            self.counts["cell"] += 1
            self.act(length, COND_NONE)
            if index == profile.fail_cluster:
                self.failed_cluster(widths[placed % len(widths)])
                placed += 1
                continue
            cell = profile.cells[index]
            index, length = self.codeword()
            size = 1 << profile.log2_len[index]
            run = min(size, total - placed)
            if header.last and size > run:
                raise FramingError("group runs past the last pattern", length, COND_COMMAND, run)
            self.counts["length"] += 1
            self.counts["group"] += 1
            self.act(length, COND_COMMAND, run)
            self.place(cell, run)
            self.leftover, self.leftover_cell = size - run, cell
            placed += run

        words = []
        if header.compare:
            for _ in range(profile.chain_length):
                words.append(self.raw(32, "an expect section"))
                self.act(32, COND_EXPECT, expect=1)
        self.expect.append(words)
        record.clusters = (first, len(self.taps))
        return header.last

    def failed_cluster(self, width):
        profile = self.profile
        self.counts["failed_cluster"] += 1
        blocks = -(-width // BLOCK_BITS)
        word = 0
        for b in range(blocks):
            index, length = self.codeword()
            self.counts["block"] += 1
            nbits = length
            if index == profile.fail_block:
                block = self.raw(BLOCK_BITS, "a raw block")
                nbits += BLOCK_BITS
                self.counts["raw_block"] += 1
            else:
                block = profile.dictionary[index]
            word |= block << (BLOCK_BITS * b)
            last = b == blocks - 1
            self.act(nbits, COND_COMMAND if last else COND_NONE, 1 if last else NO_COMMAND)
        self.literal[len(self.taps)] = word & ((1 << width) - 1)
        self.taps.append(-1)
        self.inverts.append(0)

    def slices(self, stream_seed):
        total = len(self.taps)
        states = prpg.lfsr_states(stream_seed, total)
        taps = np.array(self.taps, dtype=np.int64)
        clusters = prpg.clusters(states, np.where(taps >= 0, taps, 0), np.array(self.inverts, dtype=np.uint8))
        for position, word in self.literal.items():
            clusters[position] = [(word >> j) & 1 for j in range(CLUSTER_WIDTH)]
        slices = []
        for record in self.records:
            if record.clusters is None:
                break
            begin, end = record.clusters
            rows = clusters[begin:end].reshape(record.chain_length, -1)
            full = np.zeros((record.chain_length, MAX_CHAINS), dtype=np.uint8)
            full[:, :record.chain_count] = rows[:, :record.chain_count]
            slices.append(full)
        return slices


def decode(bits, profiles, stream_seed, static_mask=0, report_errors=False):
    """Decode a whole stream. profiles[0] is active at the start, the rest are taken by swaps in order.

    With report_errors, a framing or profile error ends the action list with
    the action that detects it, and error holds (code, message, action index).
    Only the patterns completed before it keep their slices.
    """
    decoder = Decoder(bits, profiles, static_mask)
    error = None
    try:
        while not decoder.pattern():
            pass
    except StreamError as fault:
        if not report_errors:
            raise
        decoder.actions.append(fault.action)
        error = (fault.code, str(fault), len(decoder.actions) - 1)
        decoder.records = [r for r in decoder.records if r.clusters is not None]
        decoder.expect = decoder.expect[:len(decoder.records)]
    counts = dict(decoder.counts)
    counts["codewords"] = counts["cell"] + counts["length"] + counts["block"]
    return Decoded(records=decoder.records, slices=decoder.slices(stream_seed), expect=decoder.expect,
                   actions=decoder.actions, counts=counts, bits_used=decoder.reader.pos, error=error)
