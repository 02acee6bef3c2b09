import hashlib
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cubes
from lnl_model.bits import BitWriter
from lnl_model.decoder import CONTINUATION, LAST_BLOCK, BLOCK, decode
from lnl_model.profile import (REG_CELL, REG_FAIL, REFUSE_CHAIN_COUNT, REFUSE_CHAIN_LENGTH, REFUSE_FAIL_INDEX,
                               REFUSE_HOLD_BLOCK, REFUSE_KRAFT, REFUSE_LOG2_LEN, REFUSE_SYMBOLS, Header, Profile,
                               cluster_widths)
from lnl_model.session import SessionConfig, run_session

STREAM_SEED, LBIST_SEED = cubes.seeds()
MASK64 = (1 << 64) - 1

# Every test code has 32 codewords of 5 bits, so codeword i is the value i
CODE_BITS = 5
SYMBOLS = 32
FAIL_CLUSTER = 30
FAIL_BLOCK = 31
HOLD = "hold"
HELD_BYTE = "held byte"


def make_profile(chain_count, chain_length, hold=(), hold_block=None, cells=None, fail_cluster=FAIL_CLUSTER,
                 fail_block=FAIL_BLOCK):
    len_count = [0] * 17
    len_count[CODE_BITS] = SYMBOLS
    return Profile(len_count=len_count, cells=cells or [((7 * i + 3) % 64, i & 1) for i in range(SYMBOLS)],
                   fail_cluster=fail_cluster, log2_len=[i % 4 for i in range(SYMBOLS)],
                   dictionary=[(37 * i + 11) & 0xFF for i in range(SYMBOLS)], fail_block=fail_block,
                   chain_count=chain_count, chain_length=chain_length,
                   hold=[i in hold for i in range(SYMBOLS)], hold_block=hold_block or 0,
                   hold_block_enable=hold_block is not None)


def without_holds(profile):
    return Profile(len_count=profile.len_count, cells=profile.cells, fail_cluster=profile.fail_cluster,
                   log2_len=profile.log2_len, dictionary=profile.dictionary, fail_block=profile.fail_block,
                   chain_count=profile.chain_count, chain_length=profile.chain_length)


def clusters_of(chain_count):
    return -(-chain_count // 64)


class HoldStream:
    """A stream written codeword by codeword, with the placements it stands for.

    A placement is (pattern, cell, literal, mask): cell is HOLD or (tap,
    inverted) for a group cluster and None for a failed one, whose literal
    holds its blocks.
    """

    def __init__(self, profiles):
        self.profiles = profiles
        self.bank = 0
        self.writer = BitWriter()
        self.patterns = []
        self.placements = []
        self.placed = 0
        self.leftover, self.leftover_cell = 0, None

    @property
    def profile(self):
        return self.profiles[self.bank]

    @property
    def total(self):
        chain_count, chain_length = self.patterns[-1]
        return chain_length * clusters_of(chain_count)

    @property
    def left(self):
        return self.total - self.placed

    @property
    def width(self):
        chain_count = self.patterns[-1][0]
        position = self.placed % clusters_of(chain_count)
        return min(64, chain_count - 64 * position)

    def bits(self):
        return self.writer.array()

    def header(self, swap=False, last=False):
        assert not self.patterns or self.left == 0
        self.bank += int(swap)
        self.writer.raw(Header(seq=len(self.patterns), swap=swap, last=last).word(), 32)
        self.patterns.append((self.profile.chain_count, self.profile.chain_length))
        self.placed = 0
        run = min(self.leftover, self.total)
        self.add(self.leftover_cell, run)
        self.leftover -= run

    def add(self, cell, count):
        for _ in range(count):
            self.placements.append((len(self.patterns) - 1, cell, None, 0xFF if cell == HOLD else 0))
        self.placed += count

    def group(self, cell, length):
        profile = self.profile
        self.writer.codeword(cell, CODE_BITS)
        self.writer.codeword(length, CODE_BITS)
        entry = HOLD if profile.hold[cell] else profile.cells[cell]
        size = 1 << profile.log2_len[length]
        run = min(size, self.left)
        self.add(entry, run)
        self.leftover, self.leftover_cell = size - run, entry

    def failed(self, blocks):
        """blocks: dictionary indices, HELD_BYTE, or ("raw", byte)."""
        profile = self.profile
        assert len(blocks) == -(-self.width // 8)
        self.writer.codeword(profile.fail_cluster, CODE_BITS)
        literal = mask = 0
        for b, block in enumerate(blocks):
            if block == HELD_BYTE:
                self.writer.codeword(profile.hold_block, CODE_BITS)
                mask |= 1 << b
            elif isinstance(block, tuple):
                self.writer.codeword(profile.fail_block, CODE_BITS)
                self.writer.raw(block[1], 8)
                literal |= block[1] << 8 * b
            else:
                self.writer.codeword(block, CODE_BITS)
                literal |= profile.dictionary[block] << 8 * b
        self.placements.append((len(self.patterns) - 1, None, literal, mask))
        self.placed += 1

    def random_step(self, rng, hold_share=0.3, fail_share=0.2, last=False):
        profile = self.profile
        if rng.random() < fail_share:
            blocks = []
            for _ in range(-(-self.width // 8)):
                draw = rng.random()
                if profile.hold_block_enable and draw < 0.4:
                    blocks.append(HELD_BYTE)
                elif draw < 0.6:
                    blocks.append(("raw", int(rng.integers(0, 256))))
                else:
                    used = (profile.fail_block, profile.hold_block if profile.hold_block_enable else None)
                    blocks.append(int(rng.choice([i for i in range(SYMBOLS) if i not in used])))
            self.failed(blocks)
            return
        holds = [i for i in range(SYMBOLS) if profile.hold[i] and i != profile.fail_cluster]
        plain = [i for i in range(SYMBOLS) if not profile.hold[i] and i != profile.fail_cluster]
        cell = int(rng.choice(holds if holds and rng.random() < hold_share else plain))
        length = int(rng.integers(0, SYMBOLS))
        if last and 1 << profile.log2_len[length] > self.left:
            length = 0
        self.group(cell, length)

    def random_pattern(self, rng, swap=False, last=False, **options):
        self.header(swap=swap, last=last)
        while self.left > 0:
            self.random_step(rng, last=last, **options)


# Reference written from the specification's rules, one bit at a time

def lfsr_step(state):
    return ((state << 1) & MASK64) ^ (0x1B if state >> 63 else 0)


def phase_shifter(state, tap, inverted):
    extra = (state >> tap & 1) ^ inverted
    return [(state >> j ^ state >> (7 * j + 13) % 64 ^ state >> (23 * j + 37) % 64 ^ extra) & 1 for j in range(64)]


def reference_slices(stream, seed):
    register = [0] * 256
    state = seed
    slices = [np.zeros((length, 256), dtype=np.uint8) for _, length in stream.patterns]
    placed = [0] * len(stream.patterns)
    for pattern, cell, literal, mask in stream.placements:
        chain_count = stream.patterns[pattern][0]
        row, position = divmod(placed[pattern], clusters_of(chain_count))
        placed[pattern] += 1
        width = min(64, chain_count - 64 * position)
        if literal is not None:
            generated = [literal >> j & 1 for j in range(64)]
        elif cell == HOLD:
            generated = [None] * 64
        else:
            generated = phase_shifter(state, *cell)
        for j in range(width):
            chain = 64 * position + j
            bit = register[chain] if mask >> (j // 8) & 1 else generated[j]
            slices[pattern][row, chain] = bit
            register[chain] = bit
        state = lfsr_step(state)
    return slices


def check_against_reference(stream, profiles):
    decoded = decode(stream.bits(), profiles, STREAM_SEED)
    expected = reference_slices(stream, STREAM_SEED)
    assert len(decoded.slices) == len(expected)
    for seen, wanted in zip(decoded.slices, expected):
        assert np.array_equal(seen, wanted)
    assert list(decoded.block_masks) == [mask for _, _, _, mask in stream.placements]
    return decoded


def check_same_decoding(stream, profiles):
    """Holds change neither the actions nor the bit counts."""
    held = decode(stream.bits(), profiles, STREAM_SEED)
    plain = decode(stream.bits(), [without_holds(p) for p in profiles], STREAM_SEED)
    assert held.actions == plain.actions
    assert held.counts == plain.counts
    assert held.bits_used == plain.bits_used == len(stream.bits())


# Hold groups

@pytest.mark.parametrize("chain_count", [1, 64, 65, 100, 256])
def test_hold_groups_match_reference(chain_count):
    rng = np.random.default_rng(chain_count)
    profile = make_profile(chain_count, 24, hold=(2, 9, 17), hold_block=5)
    stream = HoldStream([profile])
    for p in range(4):
        stream.random_pattern(rng, last=p == 3)
    assert any(cell == HOLD for _, cell, _, _ in stream.placements)
    check_against_reference(stream, [profile])
    check_same_decoding(stream, [profile])


@pytest.mark.parametrize("chain_count", [1, 64])
def test_held_cluster_repeats_the_cluster_before_it(chain_count):
    profile = make_profile(chain_count, 6, hold=(4,))
    stream = HoldStream([profile])
    stream.header(last=True)
    stream.group(1, 1)
    stream.group(4, 1)
    stream.group(3, 0)
    stream.group(4, 0)
    slices = check_against_reference(stream, [profile]).slices[0]
    assert np.array_equal(slices[2], slices[1]) and np.array_equal(slices[3], slices[1])
    assert np.array_equal(slices[5], slices[4])
    assert not np.array_equal(slices[4], slices[3])


def test_hold_group_at_session_start_is_zero():
    profile = make_profile(100, 4, hold=(6,))
    stream = HoldStream([profile])
    stream.header(last=True)
    stream.group(6, 3)
    slices = check_against_reference(stream, [profile]).slices[0]
    assert not slices.any()


@pytest.mark.parametrize("chain_count", [64, 100])
def test_hold_group_continues_into_next_pattern(chain_count):
    profile = make_profile(chain_count, 8, hold=(6,))
    per_slice = clusters_of(chain_count)
    stream = HoldStream([profile])
    stream.header()
    while stream.left > 2:
        stream.group(1, 0)
    stream.group(6, 3)
    assert stream.leftover == 6
    stream.header(last=True)
    while stream.left > 0:
        stream.group(2, 0)

    decoded = check_against_reference(stream, [profile])
    continuations = [a for a in decoded.actions if a.kind == CONTINUATION]
    assert [a.command for a in continuations] == [6]

    # the held clusters carry the last generated bits across the pattern boundary
    first, second = decoded.slices
    for row in range(6 // per_slice):
        assert np.array_equal(second[row], first[-1])
    assert not np.array_equal(second[-1], first[-1])
    check_same_decoding(stream, [profile])


def test_hold_group_past_the_last_pattern_is_still_a_framing_error():
    profile = make_profile(64, 2, hold=(6,))
    stream = HoldStream([profile])
    stream.header(last=True)
    stream.group(6, 3)
    decoded = decode(stream.bits(), [profile], STREAM_SEED, report_errors=True)
    assert decoded.error is not None and decoded.error[0] == 1


def test_partial_pattern_after_error_keeps_holds():
    profile = make_profile(100, 4, hold=(6,))
    stream = HoldStream([profile])
    stream.header()
    while stream.left > 0:
        stream.group(1 + stream.placed % 3, 0)
    stream.header(last=True)
    stream.group(6, 1)
    stream.group(1, 0)
    fitting = len(stream.placements)
    stream.group(2, 3)
    del stream.placements[fitting:]

    decoded = decode(stream.bits(), [profile], STREAM_SEED, report_errors=True)
    assert decoded.error is not None and decoded.partial is not None
    expected = reference_slices(stream, STREAM_SEED)
    assert np.array_equal(decoded.slices[0], expected[0])
    assert decoded.partial_slices.shape == (1, 256)
    assert np.array_equal(decoded.partial_slices[0], expected[1][0])
    assert np.array_equal(decoded.partial_slices[0, :100], decoded.slices[0][-1, :100])


# Profile swaps

def test_swap_raising_chain_count_keeps_old_chains():
    wide = make_profile(200, 3, hold=(6,))
    narrow = make_profile(40, 3, hold=(6,))
    profiles = [wide, narrow, wide]
    stream = HoldStream(profiles)
    for swap, hold in ((False, True), (True, True), (False, False)):
        stream.header(swap=swap)
        if hold:
            stream.group(6, 0)
        while stream.left > 0:
            stream.group(1 + stream.placed % 5, 0)
    stream.header(swap=True, last=True)
    stream.group(6, 1)
    stream.group(6, 3)
    while stream.left > 0:
        stream.group(1, 0)

    decoded = check_against_reference(stream, profiles)
    first, second, third, fourth = decoded.slices
    assert not first[0, :64].any()
    assert np.array_equal(second[0, :40], first[-1, :40])
    assert np.array_equal(fourth[0, :40], third[-1, :40])
    assert np.array_equal(fourth[0, 40:200], first[-1, 40:200])
    assert np.array_equal(fourth[1], fourth[0])
    assert not fourth[:, 200:].any()
    check_same_decoding(stream, profiles)


def test_swap_inside_a_hold_continuation_holds_never_placed_chains_at_zero():
    narrow = make_profile(64, 2, hold=(6,))
    wide = make_profile(200, 2, hold=(6,))
    stream = HoldStream([narrow, wide])
    stream.header()
    stream.group(3, 0)
    stream.group(6, 3)
    stream.header(swap=True, last=True)
    while stream.left > 0:
        stream.group(1, 0)

    decoded = check_against_reference(stream, [narrow, wide])
    first, second = decoded.slices
    assert np.array_equal(second[0, :64], first[0, :64])
    assert not second[0, 64:].any()
    assert not second[1, 64:128].any()


# Hold blocks in failed clusters

@pytest.mark.parametrize("blocks", range(1, 9))
def test_hold_blocks_next_to_raw_blocks(blocks):
    chain_count = 64 + 8 * blocks - (3 if blocks < 8 else 0)
    profile = make_profile(chain_count, 6, hold_block=12)
    stream = HoldStream([profile])
    stream.header(last=True)
    for row in range(6):
        stream.group(1 + row % 3, 0)
        choice = []
        for b in range(blocks):
            kind = (b + row) % 3
            choice.append(HELD_BYTE if kind == 0 else ("raw", 0x5A ^ 17 * b + row) if kind == 1 else 4)
        stream.failed(choice)

    decoded = check_against_reference(stream, [profile])
    slices = decoded.slices[0]
    for row in range(6):
        for b in range(blocks):
            chains = slice(64 + 8 * b, min(64 + 8 * b + 8, chain_count))
            if (b + row) % 3 == 0:
                previous = slices[row - 1, chains] if row else np.zeros_like(slices[row, chains])
                assert np.array_equal(slices[row, chains], previous)

    # a hold block costs its codeword alone, a raw block its codeword and 8 bits
    block_bits = [a.bits for a in decoded.actions if a.kind in (BLOCK, LAST_BLOCK)]
    expected = [CODE_BITS + 8 if (b + row) % 3 == 1 else CODE_BITS for row in range(6) for b in range(blocks)]
    assert block_bits == expected
    check_same_decoding(stream, [profile])


def test_random_hold_blocks_and_groups_at_odd_width():
    rng = np.random.default_rng(77)
    profile = make_profile(165, 12, hold=(0, 21), hold_block=29)
    stream = HoldStream([profile])
    for p in range(3):
        stream.random_pattern(rng, fail_share=0.5, last=p == 2)
    check_against_reference(stream, [profile])
    check_same_decoding(stream, [profile])


def test_disabled_hold_block_index_reads_the_dictionary():
    profile = make_profile(64, 2, hold_block=12)
    profile.hold_block_enable = False
    stream = HoldStream([profile])
    stream.header(last=True)
    stream.group(1, 0)
    stream.failed([12] * 8)
    slices = decode(stream.bits(), [profile], STREAM_SEED).slices[0]
    assert np.array_equal(np.packbits(slices[1, :64], bitorder="little"), [profile.dictionary[12]] * 8)


# Hold entries and their cell bits

def test_hold_entry_ignores_tap_and_polarity():
    cells = [((7 * i + 3) % 64, i & 1) for i in range(SYMBOLS)]
    results = []
    for hold_cell in ((0, 0), (63, 1), (17, 1)):
        cells[9] = hold_cell
        profile = make_profile(100, 8, hold=(9,), cells=list(cells))
        stream = HoldStream([profile])
        rng = np.random.default_rng(3)
        for p in range(2):
            stream.random_pattern(rng, hold_share=0.5, last=p == 1)
        results.append(check_against_reference(stream, [profile]).slices)
    for slices in results[1:]:
        assert all(np.array_equal(a, b) for a, b in zip(slices, results[0]))


def test_hold_entry_next_to_last_selectable_inverted_cell():
    cells = [((7 * i + 3) % 64, i & 1) for i in range(SYMBOLS)]
    cells[31] = (63, 1)
    cells[30] = (63, 1)
    profile = make_profile(130, 10, hold=(30,), cells=cells, fail_cluster=0, fail_block=1)
    stream = HoldStream([profile])
    stream.header(last=True)
    while stream.left > 0:
        stream.group(31 if stream.placed % 4 < 2 else 30, 1 if stream.left >= 2 else 0)
    decoded = check_against_reference(stream, [profile])
    assert sum(cell == HOLD for _, cell, _, _ in stream.placements) > 0
    assert sum(cell == (63, 1) for _, cell, _, _ in stream.placements) > 0
    check_same_decoding(stream, [profile])
    assert decoded.slices[0][:, :130].any()


def test_hold_entry_at_fail_cluster_is_never_read():
    profile = make_profile(64, 3, hold=(FAIL_CLUSTER,))
    stream = HoldStream([profile])
    stream.header(last=True)
    stream.group(1, 0)
    stream.failed([("raw", 0xC3)] * 8)
    stream.group(2, 0)
    decoded = check_against_reference(stream, [profile])
    assert np.array_equal(np.packbits(decoded.slices[0][1, :64], bitorder="little"), [0xC3] * 8)
    assert decoded.counts["failed_cluster"] == 1


# Register words and the commit check

def test_profile_register_words_carry_holds():
    cells = [(i * 2 % 64, i % 3 == 0) for i in range(SYMBOLS)]
    profile = make_profile(100, 8, hold=(0, 5, 31), hold_block=22, cells=cells)
    writes = dict(profile.registers())
    for index in range(SYMBOLS):
        tap, inverted = cells[index]
        entry = writes[REG_CELL + index // 4] >> 8 * (index % 4) & 0xFF
        assert entry == tap | int(inverted) << 6 | int(index in (0, 5, 31)) << 7
    assert writes[REG_FAIL] == FAIL_CLUSTER | FAIL_BLOCK << 8 | 22 << 16 | 1 << 24

    profile.hold_block_enable = False
    assert dict(profile.registers())[REG_FAIL] == FAIL_CLUSTER | FAIL_BLOCK << 8 | 22 << 16


def refused(**changes):
    profile = make_profile(100, 8)
    for name, value in changes.items():
        setattr(profile, name, value)
    return profile.refusal()


def code_counts(**lengths):
    counts = [0] * 17
    for name, count in lengths.items():
        counts[int(name[1:])] = count
    return counts


def test_commit_refusal_reasons_and_order():
    assert refused() == 0
    assert refused(hold_block=FAIL_BLOCK, hold_block_enable=False) == 0
    assert refused(hold_block=FAIL_BLOCK - 1, hold_block_enable=True) == 0
    assert refused(hold_block=FAIL_BLOCK, hold_block_enable=True) == REFUSE_HOLD_BLOCK

    # a hold block index past the symbol count is not checked
    assert refused(len_count=code_counts(l5=20), fail_cluster=3, fail_block=4, hold_block=25,
                   hold_block_enable=True) == 0
    assert refused(len_count=code_counts(l5=20), fail_cluster=3, fail_block=4, hold_block=4,
                   hold_block_enable=True) == REFUSE_HOLD_BLOCK

    # every earlier reason wins over the hold block
    clash = dict(hold_block=FAIL_BLOCK, hold_block_enable=True)
    assert refused(chain_length=1025, **clash) == REFUSE_CHAIN_LENGTH
    assert refused(chain_length=0, chain_count=257, **clash) == REFUSE_CHAIN_COUNT
    assert refused(chain_count=0, fail_cluster=32, **clash) == REFUSE_FAIL_INDEX
    assert refused(fail_block=40, hold_block=40, hold_block_enable=True) == REFUSE_FAIL_INDEX
    assert refused(log2_len=[13] + [0] * 31, fail_block=32, **clash) == REFUSE_LOG2_LEN
    assert refused(len_count=code_counts(l1=3), log2_len=[13] * 32, **clash) == REFUSE_KRAFT
    assert refused(len_count=code_counts(l1=3, l16=33), **clash) == REFUSE_SYMBOLS
    assert refused(len_count=code_counts(), **clash) == REFUSE_SYMBOLS


# Release 1.3 streams

def release_13_stream(profiles, swaps, rng):
    writer = BitWriter()
    leftover = 0
    bank = 0
    for seq, swap in enumerate(swaps):
        last = seq == len(swaps) - 1
        bank += swap
        profile = profiles[bank]
        writer.raw(Header(seq=seq, swap=bool(swap), last=last).word(), 32)
        widths = cluster_widths(profile.chain_count)
        total = profile.chain_length * len(widths)
        placed = min(leftover, total)
        leftover -= placed
        while placed < total:
            width = widths[placed % len(widths)]
            if rng.random() < 0.3:
                writer.codeword(FAIL_CLUSTER, CODE_BITS)
                for _ in range(-(-width // 8)):
                    if rng.random() < 0.3:
                        writer.codeword(FAIL_BLOCK, CODE_BITS)
                        writer.raw(int(rng.integers(0, 256)), 8)
                    else:
                        writer.codeword(int(rng.integers(0, 30)), CODE_BITS)
                placed += 1
                continue
            writer.codeword(int(rng.integers(0, 30)), CODE_BITS)
            index = int(rng.integers(0, 32))
            size = 1 << profile.log2_len[index]
            if last and size > total - placed:
                index, size = 0, 1
            writer.codeword(index, CODE_BITS)
            run = min(size, total - placed)
            leftover = size - run
            placed += run
    return writer.array()


def plain_profile(chain_count, chain_length):
    return without_holds(make_profile(chain_count, chain_length))


def test_release_13_session_is_bit_exact():
    # Signatures, cycle count and slice digest of this session as the model of
    # release 1.3 gives them
    profiles = [plain_profile(130, 6), plain_profile(200, 5), plain_profile(40, 7)]
    bits = release_13_stream(profiles, [0, 0, 1, 0, 1], np.random.default_rng(5))
    config = SessionConfig(stream_seed=0x123456789ABCDEF1, lbist_seed=0x0F1E2D3C4B5A6978, lbist_patterns=3,
                           lbist_cell=(61, 1))
    result = run_session(config, bits, profiles)
    assert result.misr_lbist == 0xFC0B3FDB
    assert result.misr_final == 0x1F816E0D8557D994
    assert result.timing.final_cycle == 393
    digest = hashlib.sha256(np.concatenate([s.ravel() for s in result.slices]).tobytes()).hexdigest()
    assert digest.startswith("b7d53732894ca33a")

    # the same stream with a hold block index that is not enabled
    unused = [make_profile(p.chain_count, p.chain_length) for p in profiles]
    for profile in unused:
        profile.hold_block = 29
    again = run_session(config, bits, unused)
    assert again.misr_final == result.misr_final
    assert again.timing.final_cycle == result.timing.final_cycle
    assert all(np.array_equal(a, b) for a, b in zip(again.slices, result.slices))


def test_hold_stream_keeps_the_schedule():
    rng = np.random.default_rng(21)
    profiles = [make_profile(100, 16, hold=(3, 8), hold_block=7), make_profile(230, 12, hold=(4,), hold_block=9)]
    stream = HoldStream(profiles)
    stream.random_pattern(rng)
    stream.random_pattern(rng, swap=True)
    stream.random_pattern(rng, last=True)
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=2)
    held = run_session(config, stream.bits(), profiles)
    plain = run_session(config, stream.bits(), [without_holds(p) for p in profiles])
    assert held.timing.shifts == plain.timing.shifts
    assert held.timing.final_cycle == plain.timing.final_cycle
    assert held.timing.stall_ticks == plain.timing.stall_ticks
    assert held.misr_lbist == plain.misr_lbist
    expected = reference_slices(stream, STREAM_SEED)
    for seen, wanted in zip(held.slices[2:], expected):
        assert np.array_equal(seen, wanted)
