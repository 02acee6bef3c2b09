"""Multilevel-Huffman encoder: cell selection, groups, failed clusters, code."""

from dataclasses import dataclass, field

import numpy as np

from . import prpg
from .bits import BitWriter
from .code import MAX_LENGTH, MAX_SYMBOLS, len_count_of, limited_lengths
from .profile import CLUSTER_WIDTH, Header, Profile, cluster_widths, clusters_per_slice, diagnosis_passes

MAX_LOG2_LEN = 12
BLOCK_BITS = 8
CELL_COUNT = 2 * prpg.WIDTH


@dataclass
class CubePattern:
    """One test cube. Row j of care and value is slice j, column c is chain c."""
    care: np.ndarray
    value: np.ndarray
    capture_code: int = 0
    mask_mode: int = 0
    mask: int = 0
    compare: bool = False
    swap: bool = False
    forced_failures: np.ndarray = None
    diagnose: bool = False
    # header entry of the test-point table, 0 for every group off
    tp_entry: int = 0

    @property
    def chain_length(self):
        return self.care.shape[0]

    @property
    def chain_count(self):
        return self.care.shape[1]

    @property
    def unload_shifts(self):
        passes = diagnosis_passes(self.chain_count) if self.diagnose else 1
        return passes * self.chain_length


@dataclass
class Encoding:
    bits: np.ndarray
    profiles: list
    headers: list
    slices: list
    expect: list
    counts: dict = field(default_factory=dict)
    header_positions: list = field(default_factory=list)
    expect_positions: list = field(default_factory=list)


def cluster_rows(array, chain_count):
    """(L, chain_count) array to (L * K, 64) clusters in placement order."""
    length = array.shape[0]
    width = clusters_per_slice(chain_count) * CLUSTER_WIDTH
    padded = np.zeros((length, width), dtype=np.uint8)
    padded[:, :chain_count] = array
    return padded.reshape(-1, CLUSTER_WIDTH)


def run_lengths(compatible, cap):
    """Compatible clusters in a row from every position, capped."""
    count = len(compatible)
    index = np.arange(count)
    stops = np.where(compatible, count, index)
    next_stop = np.minimum.accumulate(stops[::-1])[::-1]
    return np.minimum(next_stop - index, cap)


def choose_dictionary(keys, limit):
    """Greedy cover of block cubes (care << 8 | value) by up to limit byte values."""
    if len(keys) == 0:
        return []
    unique, counts = np.unique(keys, return_counts=True)
    care = unique >> 8
    value = unique & 0xFF
    values = np.arange(256)
    fits = ((values[:, None] ^ value[None, :]) & care[None, :]) == 0
    remaining = counts.astype(np.int64)
    chosen = []
    for _ in range(limit):
        score = fits.astype(np.int64) @ remaining
        best = int(score.argmax())
        if score[best] == 0:
            break
        chosen.append(best)
        remaining[fits[best]] = 0
    return chosen


class Encoder:
    def __init__(self, patterns, stream_seed, max_cells=MAX_SYMBOLS - 1, max_blocks=MAX_SYMBOLS - 1,
                 max_code_length=MAX_LENGTH):
        self.patterns = patterns
        self.seed = stream_seed
        self.max_cells = max_cells
        self.max_blocks = max_blocks
        self.max_code_length = max_code_length

    def encode(self, expect=None):
        patterns = self.patterns
        assert patterns, "the stream needs at least one pattern"

        # cluster layout
        starts = [0]
        for p in patterns:
            starts.append(starts[-1] + p.chain_length * clusters_per_slice(p.chain_count))
        total = starts[-1]
        care = np.concatenate([cluster_rows(p.care, p.chain_count) for p in patterns]).astype(bool)
        value = np.concatenate([cluster_rows(p.value, p.chain_count) for p in patterns]).astype(bool)
        value &= care

        # compatibility with the two clusters of each state
        states = prpg.lfsr_states(self.seed, total)
        bits = prpg.state_bits(states)
        base = prpg.phase_shift_bits(bits).astype(bool)
        diff = (base ^ value) & care
        fits_plain = ~diff.any(axis=1)
        fits_flipped = ~(care & ~diff).any(axis=1)
        has_care = care.any(axis=1)

        # clusters the caller wants sent as failed clusters
        for i, p in enumerate(patterns):
            if p.forced_failures is not None:
                forced = np.flatnonzero(np.asarray(p.forced_failures, dtype=bool).ravel()) + starts[i]
                fits_plain[forced] = False
                fits_flipped[forced] = False

        # segments between profile swaps
        segment_starts = [i for i, p in enumerate(patterns) if i == 0 or p.swap]
        segment_of = np.zeros(len(patterns), dtype=int)
        for s, first in enumerate(segment_starts):
            segment_of[first:] = s
        bounds = [starts[i] for i in segment_starts] + [total]

        steps = []
        position = 0
        for s in range(len(segment_starts)):
            begin, end = bounds[s], bounds[s + 1]
            state_bits = bits[begin:end].astype(bool)
            counted = has_care[begin:end, None]
            plain = np.where(state_bits, fits_flipped[begin:end, None], fits_plain[begin:end, None])
            flipped = np.where(state_bits, fits_plain[begin:end, None], fits_flipped[begin:end, None])
            hits = np.concatenate([(plain & counted).sum(axis=0), (flipped & counted).sum(axis=0)])
            order = sorted(range(CELL_COUNT), key=lambda c: (-hits[c], c))
            chosen = [c for c in order[:self.max_cells] if hits[c] > 0] or [order[0]]

            # longest compatible run of the chosen cells from each cluster
            tail = slice(position, total)
            runs = np.zeros((total - position, len(chosen)), dtype=np.int16)
            for k, cell in enumerate(chosen):
                tap, inverted = cell % prpg.WIDTH, cell // prpg.WIDTH
                extra = bits[tail, tap].astype(bool) ^ bool(inverted)
                compatible = np.where(extra, fits_flipped[tail], fits_plain[tail])
                runs[:, k] = run_lengths(compatible, 1 << MAX_LOG2_LEN)
            best_cell = runs.argmax(axis=1).tolist()
            best_run = runs.max(axis=1).tolist()
            del runs

            while position < end:
                run = best_run[position - tail.start]
                if run == 0:
                    steps.append((position, s, -1, 0))
                    position += 1
                else:
                    log2_len = run.bit_length() - 1
                    steps.append((position, s, chosen[best_cell[position - tail.start]], log2_len))
                    position += 1 << log2_len

        # failed clusters and their blocks
        pattern_of = np.searchsorted(np.array(starts), np.arange(total), side="right") - 1
        failed = [st for st in steps if st[2] < 0]
        failed_at = [st[0] for st in failed]
        care_bytes = np.packbits(care[failed_at], axis=1, bitorder="little").astype(np.int64)
        value_bytes = np.packbits(value[failed_at], axis=1, bitorder="little").astype(np.int64)
        block_keys = [[] for _ in segment_starts]
        failed_blocks = {}
        for n, (position, s, _, _) in enumerate(failed):
            p = pattern_of[position]
            widths = cluster_widths(patterns[p].chain_count)
            width = widths[(position - starts[p]) % len(widths)]
            blocks = -(-width // BLOCK_BITS)
            keys = (care_bytes[n, :blocks] << 8 | value_bytes[n, :blocks]).tolist()
            failed_blocks[position] = keys
            block_keys[s].extend(keys)

        # profiles, one per segment
        profiles = []
        symbol_maps = []
        for s, first in enumerate(segment_starts):
            dictionary = choose_dictionary(np.array(block_keys[s], dtype=np.int64), self.max_blocks)
            segment_steps = [st for st in steps if st[1] == s]
            cell_uses = {}
            length_uses = {}
            for _, _, cell, log2_len in segment_steps:
                cell_uses[cell] = cell_uses.get(cell, 0) + 1
                if cell >= 0:
                    length_uses[log2_len] = length_uses.get(log2_len, 0) + 1
            cell_uses.setdefault(-1, 0)

            block_choice = {}
            block_uses = {-1: 0}
            for key in block_keys[s]:
                if key not in block_choice:
                    care_bits, value_bits = key >> 8, key & 0xFF
                    block_choice[key] = next((v for v in dictionary if (v ^ value_bits) & care_bits == 0), -1)
                choice = block_choice[key]
                block_uses[choice] = block_uses.get(choice, 0) + 1

            def ranked(uses):
                return sorted(uses, key=lambda k: (-uses[k], k))

            cells, lengths, blocks = ranked(cell_uses), ranked(length_uses), ranked(block_uses)
            count = max(len(cells), len(lengths), len(blocks), 2)
            weights = []
            for i in range(count):
                weight = 0
                weight += cell_uses[cells[i]] if i < len(cells) else 0
                weight += length_uses[lengths[i]] if i < len(lengths) else 0
                weight += block_uses[blocks[i]] if i < len(blocks) else 0
                weights.append(weight)
            code_lengths = limited_lengths(weights, self.max_code_length)
            rows = sorted(range(count), key=lambda i: (code_lengths[i], i))

            profile_cells, log2_lens, dict_bytes = [], [], []
            cell_index, length_index, block_index = {}, {}, {}
            for index, row in enumerate(rows):
                cell = cells[row] if row < len(cells) else None
                if cell is not None:
                    cell_index[cell] = index
                profile_cells.append((cell % prpg.WIDTH, cell // prpg.WIDTH) if cell not in (None, -1) else (0, 0))
                length = lengths[row] if row < len(lengths) else None
                if length is not None:
                    length_index[length] = index
                log2_lens.append(length if length is not None else 0)
                block = blocks[row] if row < len(blocks) else None
                if block is not None:
                    block_index[block] = index
                dict_bytes.append(block if block not in (None, -1) else 0)
            geometry = patterns[first]
            profile = Profile(len_count=len_count_of(sorted(code_lengths)), cells=profile_cells,
                              fail_cluster=cell_index[-1], log2_len=log2_lens, dictionary=dict_bytes,
                              fail_block=block_index[-1], chain_count=geometry.chain_count,
                              chain_length=geometry.chain_length)
            profile.check()
            profiles.append(profile)
            symbol_maps.append((cell_index, length_index, block_index, block_choice))

        # cluster values as the decoder will rebuild them
        clusters = np.zeros((total, CLUSTER_WIDTH), dtype=np.uint8)
        failed_words = np.zeros((len(failed), BLOCK_BITS), dtype=np.uint8)
        for n, (position, s, _, _) in enumerate(failed):
            for b, key in enumerate(failed_blocks[position]):
                choice = symbol_maps[s][3][key]
                failed_words[n, b] = choice if choice >= 0 else key & 0xFF
        for position, s, cell, log2_len in steps:
            if cell >= 0:
                stop = min(position + (1 << log2_len), total)
                tap, inverted = cell % prpg.WIDTH, cell // prpg.WIDTH
                clusters[position:stop] = base[position:stop] ^ (bits[position:stop, tap:tap + 1] ^ inverted).astype(bool)
        if failed:
            positions = [st[0] for st in failed]
            clusters[positions] = np.unpackbits(failed_words, axis=1, bitorder="little")
        slices = []
        for i, p in enumerate(patterns):
            rows = clusters[starts[i]:starts[i + 1]].reshape(p.chain_length, -1)
            full = np.zeros((p.chain_length, 256), dtype=np.uint8)
            full[:, :p.chain_count] = rows[:, :p.chain_count]
            slices.append(full)

        # expect sections
        expect_words = []
        for i, p in enumerate(patterns):
            if p.compare:
                assert expect is not None, "compare patterns need expected responses"
                words = list(expect(i, slices[i]))
                assert len(words) == p.unload_shifts
                expect_words.append(words)
            else:
                expect_words.append([])

        # stream
        writer = BitWriter()
        headers = []
        header_positions = []
        expect_positions = []
        step_index = 0
        counts = dict(cell=0, length=0, block=0, raw_block=0, failed_cluster=0, group=0)
        for i, p in enumerate(patterns):
            s = segment_of[i]
            code = profiles[s].code()
            cell_index, length_index, block_index, block_choice = symbol_maps[s]
            header = Header(seq=i & 0xFF, capture_code=p.capture_code, mask_mode=p.mask_mode,
                            swap=p.swap and i > 0, compare=p.compare, last=i == len(patterns) - 1,
                            diagnose=p.diagnose, tp_entry=p.tp_entry)
            headers.append(header)
            header_positions.append(len(writer))
            writer.raw(header.word(), 32)
            if p.mask_mode == 1:
                writer.raw(p.mask, 256)
            while step_index < len(steps) and steps[step_index][0] < starts[i + 1]:
                position, _, cell, log2_len = steps[step_index]
                step_index += 1
                writer.codeword(*code.codeword(cell_index[cell]))
                counts["cell"] += 1
                if cell >= 0:
                    writer.codeword(*code.codeword(length_index[log2_len]))
                    counts["length"] += 1
                    counts["group"] += 1
                    continue
                counts["failed_cluster"] += 1
                for key in failed_blocks[position]:
                    choice = block_choice[key]
                    writer.codeword(*code.codeword(block_index[choice]))
                    counts["block"] += 1
                    if choice < 0:
                        writer.raw(key & 0xFF, BLOCK_BITS)
                        counts["raw_block"] += 1
            expect_positions.append(len(writer))
            for word in expect_words[i]:
                writer.raw(word, 32)
        counts["codewords"] = counts["cell"] + counts["length"] + counts["block"]
        counts["bits"] = len(writer)
        return Encoding(bits=writer.array(), profiles=profiles, headers=headers, slices=slices,
                        expect=expect_words, counts=counts, header_positions=header_positions,
                        expect_positions=expect_positions)


def encode(patterns, stream_seed, expect=None, **options):
    return Encoder(patterns, stream_seed, **options).encode(expect=expect)
