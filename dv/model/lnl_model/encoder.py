"""Multilevel-Huffman encoder: cell selection, groups, failed clusters, holds and code."""

from dataclasses import dataclass, field

import numpy as np

from . import prpg
from .bits import BitWriter
from .code import MAX_LENGTH, MAX_SYMBOLS, len_count_of, limited_lengths
from .profile import CLUSTER_WIDTH, MAX_CHAINS, Header, Profile, cluster_widths, clusters_per_slice, diagnosis_passes

MAX_LOG2_LEN = 12
MAX_GROUP = 1 << MAX_LOG2_LEN
BLOCK_BITS = 8
CELL_COUNT = 2 * prpg.WIDTH
SLOTS = MAX_CHAINS // CLUSTER_WIDTH
STALL_TARGET = 0.20
ALL_ONES = np.uint64(0xFFFF_FFFF_FFFF_FFFF)

# Symbol keys beside the LFSR cells (tap + 64 * inverted) and dictionary bytes
FAIL_CELL = -1
HOLD_CELL = CELL_COUNT
RAW_BLOCK = -1
HOLD_BLOCK = 256

# Budget refill rounds, each re-ranked after the held values have moved
REFILL_ROUNDS = 4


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
class LoadPower:
    """Load toggles of a toggle-aware encoding, per pattern.

    toggles counts the differing neighbouring load pairs, and forced the part
    that the care bits alone force against the held values."""
    pairs: list
    toggles: list
    forced: list
    budget: float = None
    over_budget: list = field(default_factory=list)
    refills: int = 0
    # predicted stall of the stream, None where no budget was spent
    stall: float = None
    stall_limited: bool = False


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
    power: LoadPower = None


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
    if len(keys) == 0 or limit <= 0:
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


POPCOUNT = np.array([bin(v).count("1") for v in range(256)], dtype=np.int64)


class Layout:
    """Clusters of the cube set in placement order, and their compatibility with every cell."""

    def __init__(self, patterns, seed):
        starts = [0]
        for p in patterns:
            starts.append(starts[-1] + p.chain_length * clusters_per_slice(p.chain_count))
        self.starts = starts
        self.total = total = starts[-1]
        care = np.concatenate([cluster_rows(p.care, p.chain_count) for p in patterns]).astype(bool)
        value = np.concatenate([cluster_rows(p.value, p.chain_count) for p in patterns]).astype(bool)
        value &= care
        self.care, self.value = care, value

        # compatibility with the two clusters of each state
        states = prpg.lfsr_states(seed, total)
        self.bits = bits = prpg.state_bits(states)
        self.base = base = prpg.phase_shift_bits(bits).astype(bool)
        diff = (base ^ value) & care
        self.fits_plain = ~diff.any(axis=1)
        self.fits_flipped = ~(care & ~diff).any(axis=1)
        self.has_care = care.any(axis=1)

        # clusters the caller wants sent as failed clusters
        self.forced_fail = np.zeros(total, dtype=bool)
        for i, p in enumerate(patterns):
            if p.forced_failures is not None:
                forced = np.flatnonzero(np.asarray(p.forced_failures, dtype=bool).ravel()) + starts[i]
                self.fits_plain[forced] = False
                self.fits_flipped[forced] = False
                self.forced_fail[forced] = True

        # segments between profile swaps
        self.segment_starts = [i for i, p in enumerate(patterns) if i == 0 or p.swap]
        self.segment_of = np.zeros(len(patterns), dtype=int)
        for s, first in enumerate(self.segment_starts):
            self.segment_of[first:] = s
        self.bounds = [starts[i] for i in self.segment_starts] + [total]
        self.pattern_of = np.searchsorted(np.array(starts), np.arange(total), side="right") - 1

    def add_geometry(self, patterns):
        """Slice position, in-range bits and first-slice flag of every cluster, and the clusters as
        64-bit words (bit j is chain 64k + j), for the held values."""
        total = self.total
        self.slot = np.zeros(total, dtype=np.int64)
        self.per_slice = np.zeros(total, dtype=np.int64)
        self.width = np.zeros(total, dtype=np.int64)
        self.first_slice = np.zeros(total, dtype=bool)
        self.geometry_end = np.zeros(total, dtype=np.int64)
        end = total
        for i in reversed(range(len(patterns))):
            p = patterns[i]
            begin, stop = self.starts[i], self.starts[i + 1]
            per_slice = clusters_per_slice(p.chain_count)
            widths = np.array(cluster_widths(p.chain_count))
            slots = np.arange(stop - begin) % per_slice
            self.slot[begin:stop] = slots
            self.per_slice[begin:stop] = per_slice
            self.width[begin:stop] = widths[slots]
            self.first_slice[begin:begin + per_slice] = True
            if i + 1 < len(patterns) and patterns[i + 1].chain_count != p.chain_count:
                end = stop
            self.geometry_end[begin:stop] = end
        self.inrange = np.where(self.width >= CLUSTER_WIDTH, ALL_ONES,
                                (np.uint64(1) << self.width.astype(np.uint64)) - np.uint64(1))
        self.care_words = words_of(self.care)
        self.value_words = words_of(self.value)
        self.base_words = words_of(self.base)

    def chosen_cells(self, segment, limit):
        """Cells of a segment ranked by hit count, the clusters with care bits that each generates."""
        begin, end = self.bounds[segment], self.bounds[segment + 1]
        state_bits = self.bits[begin:end].astype(bool)
        counted = self.has_care[begin:end, None]
        plain = np.where(state_bits, self.fits_flipped[begin:end, None], self.fits_plain[begin:end, None])
        flipped = np.where(state_bits, self.fits_plain[begin:end, None], self.fits_flipped[begin:end, None])
        hits = np.concatenate([(plain & counted).sum(axis=0), (flipped & counted).sum(axis=0)])
        order = sorted(range(CELL_COUNT), key=lambda c: (-hits[c], c))
        return [c for c in order[:limit] if hits[c] > 0] or [order[0]]

    def cell_runs(self, chosen, position, blocked=None):
        """Best chosen cell and its compatible run from every cluster at or after position."""
        tail = slice(position, self.total)
        runs = np.zeros((self.total - position, len(chosen)), dtype=np.int16)
        for k, cell in enumerate(chosen):
            tap, inverted = cell % prpg.WIDTH, cell // prpg.WIDTH
            extra = self.bits[tail, tap].astype(bool) ^ bool(inverted)
            compatible = np.where(extra, self.fits_flipped[tail], self.fits_plain[tail])
            if blocked is not None:
                compatible &= ~blocked[tail]
            runs[:, k] = run_lengths(compatible, MAX_GROUP)
        return runs.argmax(axis=1).tolist(), runs.max(axis=1).tolist()

    def generated(self, cell, start, stop):
        tap, inverted = cell % prpg.WIDTH, cell // prpg.WIDTH
        return self.base[start:stop] ^ (self.bits[start:stop, tap:tap + 1] ^ inverted).astype(bool)

    def generated_words(self, cell, start, stop):
        tap, inverted = cell % prpg.WIDTH, cell // prpg.WIDTH
        extra = (self.bits[start:stop, tap] ^ inverted).astype(bool)
        return self.base_words[start:stop] ^ np.where(extra, ALL_ONES, np.uint64(0))


class HeldPlacement:
    """The last-slice register and every placed cluster of one toggle-aware pass, as 64-bit words."""

    def __init__(self, layout):
        self.layout = layout
        self.held = np.zeros(SLOTS, dtype=np.uint64)
        self.placed = np.zeros(layout.total, dtype=np.uint64)
        self.toggles = np.zeros(layout.total, dtype=np.int64)
        self.forced = np.zeros(layout.total, dtype=np.int64)

    def hold_run(self, position):
        """Clusters in a row from position whose care bits equal the held values."""
        layout = self.layout
        limit = min(MAX_GROUP, int(layout.geometry_end[position]) - position)
        run, step = 0, CLUSTER_WIDTH
        while run < limit:
            count = min(step, limit - run)
            window = slice(position + run, position + run + count)
            held = self.held[layout.slot[window]]
            bad = (layout.care_words[window] & (layout.value_words[window] ^ held)) != 0
            bad |= layout.forced_fail[window]
            if bad.any():
                return run + int(bad.argmax())
            run += count
            step *= 4
        return run

    def place(self, position, words):
        """Place clusters from position on, counting each one's toggles and forced minimum."""
        layout = self.layout
        stop = position + len(words)
        start = position
        while start < stop:
            end = min(stop, int(layout.geometry_end[start]))
            per_slice = int(layout.per_slice[start])
            inrange = layout.inrange[start:end]
            chunk = words[start - position:end - position] & inrange
            count = end - start
            first = min(per_slice, count)
            previous = np.empty_like(chunk)
            previous[:first] = self.held[layout.slot[start:start + first]]
            previous[first:] = chunk[:count - first]
            self.toggles[start:end] = np.bitwise_count((chunk ^ previous) & inrange)
            self.forced[start:end] = np.bitwise_count(
                layout.care_words[start:end] & (layout.value_words[start:end] ^ previous))
            self.placed[start:end] = chunk
            last = slice(end - first, end)
            slots = layout.slot[last]
            self.held[slots] = chunk[count - first:] | (self.held[slots] & ~layout.inrange[last])
            start = end

    def held_words(self, position, count):
        return self.held[self.layout.slot[position:position + count]]

    def placed_bits(self):
        return bits_of(self.placed)


def words_of(bits):
    """(n, 64) bits to n 64-bit words, bit j of a word from column j."""
    packed = np.packbits(np.asarray(bits, dtype=bool), axis=1, bitorder="little")
    return np.ascontiguousarray(packed).view("<u8").ravel().astype(np.uint64)


def bits_of(words):
    return np.unpackbits(np.ascontiguousarray(words, dtype="<u8").view(np.uint8).reshape(-1, 8), axis=1,
                         bitorder="little")


def failed_blocks(layout, held, position, dictionary, refill):
    """Block symbols and bytes of a failed cluster against its held word.

    A block whose care bits equal the held byte is a hold block. Another block
    takes the first dictionary byte that fits its care bits, as without holds,
    or goes raw with the held values in its X bits. A refilled cluster takes
    the fitting dictionary byte with the fewest toggles only when it toggles no
    more than the raw block would.
    """
    width = int(layout.width[position])
    held = int(held)
    care_word = int(layout.care_words[position])
    value_word = int(layout.value_words[position])
    blocks = []
    for b in range(-(-width // BLOCK_BITS)):
        shift = BLOCK_BITS * b
        care = care_word >> shift & 0xFF
        value = value_word >> shift & 0xFF
        prior = held >> shift & 0xFF
        if (prior ^ value) & care == 0:
            blocks.append((HOLD_BLOCK, prior))
            continue
        in_range = (1 << min(BLOCK_BITS, width - shift)) - 1
        filled = (prior & ~care | value) & 0xFF
        minimum = POPCOUNT[(filled ^ prior) & in_range]
        fitting = [byte for byte in dictionary if (byte ^ value) & care == 0]
        if fitting and refill:
            fewest = min(fitting, key=lambda byte: POPCOUNT[(byte ^ prior) & in_range])
            fitting = [fewest] if POPCOUNT[(fewest ^ prior) & in_range] <= minimum else []
        if fitting:
            blocks.append((fitting[0], fitting[0]))
        else:
            blocks.append((RAW_BLOCK, filled))
    return blocks


def block_word(blocks):
    return sum(byte << (BLOCK_BITS * b) for b, (_, byte) in enumerate(blocks))


def block_bits(blocks):
    return np.unpackbits(np.array([byte for _, byte in blocks] + [0] * (8 - len(blocks)), dtype=np.uint8),
                         bitorder="little").astype(bool)


class Encoder:
    """toggle_aware gives every profile a hold entry and an enabled hold block,
    and prefers a hold wherever it covers as long a group as a cell. A budget
    (a fraction of each pattern's neighbouring load pairs) implies it, and
    refills clusters of patterns over the budget while stall_of, or by default
    the cycle predictor of a default tester session, keeps the stall within
    stall_target."""

    def __init__(self, patterns, stream_seed, max_cells=MAX_SYMBOLS - 1, max_blocks=MAX_SYMBOLS - 1,
                 max_code_length=MAX_LENGTH, toggle_aware=False, budget=None, stall_target=STALL_TARGET,
                 stall_of=None):
        self.patterns = patterns
        self.seed = stream_seed
        self.max_cells = max_cells
        self.max_blocks = max_blocks
        self.max_code_length = max_code_length
        self.toggle_aware = toggle_aware or budget is not None
        self.budget = budget
        self.stall_target = stall_target
        self.stall_of = stall_of

    def encode(self, expect=None):
        patterns = self.patterns
        assert patterns, "the stream needs at least one pattern"
        layout = Layout(patterns, self.seed)
        if not self.toggle_aware:
            steps, blocks, clusters = self.plain_steps(layout)
            return self.assemble(layout, steps, blocks, clusters, expect)

        layout.add_geometry(patterns)
        dictionaries = self.toggle_dictionaries(layout)
        refilled = np.zeros(layout.total, dtype=bool)
        steps, blocks, placement = self.toggle_steps(layout, dictionaries, refilled)
        power = self.load_power(layout, placement)
        if self.budget is not None:
            steps, blocks, placement, power = self.spend_budget(layout, dictionaries, steps, blocks, placement,
                                                                power)
        encoding = self.assemble(layout, steps, blocks, placement.placed_bits(), expect)
        encoding.power = power
        return encoding

    def plain_steps(self, layout):
        """Greedy groups of the longest compatible run, and failed clusters with dictionary blocks."""
        total = layout.total
        steps = []
        position = 0
        for s in range(len(layout.segment_starts)):
            end = layout.bounds[s + 1]
            chosen = layout.chosen_cells(s, self.max_cells)
            tail_start = position
            best_cell, best_run = layout.cell_runs(chosen, position)
            while position < end:
                run = best_run[position - tail_start]
                if run == 0:
                    steps.append((position, s, FAIL_CELL, 0))
                    position += 1
                else:
                    log2_len = run.bit_length() - 1
                    steps.append((position, s, chosen[best_cell[position - tail_start]], log2_len))
                    position += 1 << log2_len

        # failed clusters and their blocks
        failed = [st for st in steps if st[2] == FAIL_CELL]
        failed_at = [st[0] for st in failed]
        care_bytes = np.packbits(layout.care[failed_at], axis=1, bitorder="little").astype(np.int64)
        value_bytes = np.packbits(layout.value[failed_at], axis=1, bitorder="little").astype(np.int64)
        block_keys = [[] for _ in layout.segment_starts]
        keys_at = {}
        for n, (position, s, _, _) in enumerate(failed):
            p = layout.pattern_of[position]
            widths = cluster_widths(self.patterns[p].chain_count)
            width = widths[(position - layout.starts[p]) % len(widths)]
            count = -(-width // BLOCK_BITS)
            keys = (care_bytes[n, :count] << 8 | value_bytes[n, :count]).tolist()
            keys_at[position] = keys
            block_keys[s].extend(keys)
        blocks = {}
        for s in range(len(layout.segment_starts)):
            dictionary = choose_dictionary(np.array(block_keys[s], dtype=np.int64), self.max_blocks)
            choice = {}
            for key in block_keys[s]:
                if key not in choice:
                    care, value = key >> 8, key & 0xFF
                    choice[key] = next((v for v in dictionary if (v ^ value) & care == 0), RAW_BLOCK)
            for position, _, _, _ in (st for st in failed if st[1] == s):
                blocks[position] = [(choice[key], choice[key] if choice[key] >= 0 else key & 0xFF)
                                    for key in keys_at[position]]

        # cluster values as the decoder will rebuild them
        clusters = np.zeros((total, CLUSTER_WIDTH), dtype=np.uint8)
        for position, _, cell, log2_len in steps:
            if cell != FAIL_CELL:
                stop = min(position + (1 << log2_len), total)
                clusters[position:stop] = layout.generated(cell, position, stop)
        if failed:
            clusters[failed_at] = np.array([block_bits(blocks[position]) for position in failed_at])
        return steps, blocks, clusters

    def toggle_dictionaries(self, layout):
        """Dictionaries from a first pass with every care block raw, less one entry for the hold block."""
        empty = [[] for _ in layout.segment_starts]
        steps, blocks, _ = self.toggle_steps(layout, empty, np.zeros(layout.total, dtype=bool))
        keys = [[] for _ in layout.segment_starts]
        for position, s, cell, _ in steps:
            if cell == FAIL_CELL:
                for b, (choice, _) in enumerate(blocks[position]):
                    if choice == RAW_BLOCK:
                        shift = BLOCK_BITS * b
                        care = int(layout.care_words[position]) >> shift & 0xFF
                        keys[s].append(care << 8 | int(layout.value_words[position]) >> shift & 0xFF)
        return [choose_dictionary(np.array(k, dtype=np.int64), self.max_blocks - 1) for k in keys]

    def toggle_steps(self, layout, dictionaries, refilled):
        """Greedy groups with the hold entry as one more cell, preferred on equal group length.

        Refilled clusters are never left to a generated group. They are held, or
        sent as failed clusters at their forced minimum."""
        total = layout.total
        placement = HeldPlacement(layout)
        steps = []
        blocks = {}
        position = 0
        for s in range(len(layout.segment_starts)):
            end = layout.bounds[s + 1]
            chosen = layout.chosen_cells(s, self.max_cells - 1)
            tail_start = position
            best_cell, best_run = layout.cell_runs(chosen, position, refilled)
            while position < end:
                run = best_run[position - tail_start]
                hold = placement.hold_run(position)
                if run == 0 and hold == 0:
                    steps.append((position, s, FAIL_CELL, 0))
                    held = placement.held[layout.slot[position]]
                    blocks[position] = failed_blocks(layout, held, position, dictionaries[s], refilled[position])
                    placement.place(position, np.array([block_word(blocks[position])], dtype=np.uint64))
                    position += 1
                elif hold and hold.bit_length() >= run.bit_length():
                    log2_len = hold.bit_length() - 1
                    count = 1 << log2_len
                    steps.append((position, s, HOLD_CELL, log2_len))
                    placement.place(position, placement.held_words(position, count))
                    position += count
                else:
                    log2_len = run.bit_length() - 1
                    cell = chosen[best_cell[position - tail_start]]
                    steps.append((position, s, cell, log2_len))
                    stop = min(position + (1 << log2_len), total)
                    placement.place(position, layout.generated_words(cell, position, stop))
                    position += 1 << log2_len
        return steps, blocks, placement

    def load_power(self, layout, placement):
        counted = ~layout.first_slice
        count = len(self.patterns)
        toggles = np.bincount(layout.pattern_of[counted], placement.toggles[counted], minlength=count)
        forced = np.bincount(layout.pattern_of[counted], placement.forced[counted], minlength=count)
        pairs = [(p.chain_length - 1) * p.chain_count for p in self.patterns]
        power = LoadPower(pairs=pairs, toggles=[int(t) for t in toggles], forced=[int(f) for f in forced],
                          budget=self.budget)
        if self.budget is not None:
            power.over_budget = [i for i in range(count) if power.toggles[i] > self.allowed(pairs[i])]
        return power

    def allowed(self, pairs):
        return int(self.budget * pairs)

    def spend_budget(self, layout, dictionaries, steps, blocks, placement, power):
        """Refill clusters of patterns over budget while the predicted stall stays within its target."""
        refilled = np.zeros(layout.total, dtype=bool)
        stall = self.predicted_stall(layout, steps, blocks, placement)
        power.stall = stall
        if stall > self.stall_target:
            power.stall_limited = True
            return steps, blocks, placement, power

        for _ in range(REFILL_ROUNDS):
            if not power.over_budget:
                break
            order = self.refill_order(layout, steps, blocks, placement, power, dictionaries)
            if not order:
                break

            def trial(count):
                trial_refilled = refilled.copy()
                trial_refilled[order[:count]] = True
                result = self.toggle_steps(layout, dictionaries, trial_refilled)
                return trial_refilled, result, self.predicted_stall(layout, *result)

            # largest prefix of the order that keeps the stall within target
            candidate = trial(len(order))
            limited = candidate[2] > self.stall_target
            if limited:
                low, high, best = 0, len(order), None
                while high - low > 1:
                    middle = (low + high) // 2
                    attempt = trial(middle)
                    if attempt[2] <= self.stall_target:
                        low, best = middle, attempt
                    else:
                        high = middle
                if best is None:
                    power.stall_limited = True
                    break
                candidate = best
            refilled, (steps, blocks, placement), stall = candidate
            power = self.load_power(layout, placement)
            power.stall = stall
            power.refills = int(refilled.sum())
            if limited:
                power.stall_limited = True
                break
        power.refills = int(refilled.sum())
        return steps, blocks, placement, power

    def refill_order(self, layout, steps, blocks, placement, power, dictionaries):
        """Clusters above their forced minimum in patterns over budget, most toggles saved per added
        stream bit first, then by position, cut where every such pattern would meet the budget."""
        profiles, symbol_maps, _ = self.build_profiles(layout, steps, blocks)
        costs = [self.symbol_costs(profile, maps) for profile, maps in zip(profiles, symbol_maps)]
        over = set(power.over_budget)
        candidates = []
        for position, s, cell, log2_len in steps:
            count = min(1 << log2_len, layout.total - position)
            if cell == HOLD_CELL:
                continue
            span = np.arange(position, position + count)
            span = span[(placement.toggles[span] > placement.forced[span]) & ~layout.first_slice[span]]
            span = span[np.isin(layout.pattern_of[span], list(over))]
            if len(span) == 0:
                continue
            cost = costs[s]
            if cell == FAIL_CELL:
                refill = failed_blocks(layout, placement.placed[position - layout.per_slice[position]],
                                       position, dictionaries[s], True)
                added = sum(cost["block"](c) for c, _ in refill) - sum(cost["block"](c) for c, _ in blocks[position])
                saved = placement.toggles[position] - placement.forced[position]
                candidates.append((saved / max(added, 0.5), position, saved))
                continue
            group_bits = cost["cell"](cell) + cost["length"]
            for q in span.tolist():
                pieces = bin(q - position).count("1") + bin(position + count - q - 1).count("1")
                previous = placement.placed[q - layout.per_slice[q]]
                if placement.forced[q] == 0:
                    own = cost["cell"](HOLD_CELL) + cost["length"]
                else:
                    own = cost["cell"](FAIL_CELL) + sum(
                        cost["block"](c) for c, _ in failed_blocks(layout, previous, q, dictionaries[s], True))
                added = (pieces - 1) * group_bits + own
                saved = placement.toggles[q] - placement.forced[q]
                candidates.append((saved / max(added, 0.5), q, saved))
        candidates.sort(key=lambda c: (-c[0], c[1]))

        excess = {i: power.toggles[i] - self.allowed(power.pairs[i]) for i in over}
        order = []
        for _, q, saved in candidates:
            pattern = int(layout.pattern_of[q])
            if excess[pattern] > 0:
                order.append(q)
                excess[pattern] -= saved
        return order

    @staticmethod
    def symbol_costs(profile, maps):
        code = profile.code()
        cell_index, length_index, block_index = maps[:3]
        mean_length = np.mean([code.codeword(i)[1] for i in length_index.values()]) if length_index else 0

        def cell(key):
            return code.codeword(cell_index[key])[1] if key in cell_index else MAX_LENGTH

        def block(key):
            bits = code.codeword(block_index[key])[1] if key in block_index else MAX_LENGTH
            return bits + (BLOCK_BITS if key == RAW_BLOCK else 0)

        return {"cell": cell, "block": block, "length": mean_length}

    def predicted_stall(self, layout, steps, blocks, placement):
        """Stall fraction of the stream from the cycle predictor (expect sections sized, not filled)."""
        encoding = self.assemble(layout, steps, blocks, placement.placed_bits(), sized_expect(self.patterns))
        if self.stall_of is not None:
            return self.stall_of(encoding)
        return default_stall(encoding, self.seed)

    def build_profiles(self, layout, steps, blocks):
        """One profile per segment, with its symbol indices."""
        profiles = []
        symbol_maps = []
        segment_steps = [[] for _ in layout.segment_starts]
        for step in steps:
            segment_steps[step[1]].append(step)
        for s, first in enumerate(layout.segment_starts):
            cell_uses = {}
            length_uses = {}
            block_uses = {RAW_BLOCK: 0}
            for position, _, cell, log2_len in segment_steps[s]:
                cell_uses[cell] = cell_uses.get(cell, 0) + 1
                if cell != FAIL_CELL:
                    length_uses[log2_len] = length_uses.get(log2_len, 0) + 1
                else:
                    for choice, _ in blocks[position]:
                        block_uses[choice] = block_uses.get(choice, 0) + 1
            cell_uses.setdefault(FAIL_CELL, 0)
            if self.toggle_aware:
                cell_uses.setdefault(HOLD_CELL, 0)
                block_uses.setdefault(HOLD_BLOCK, 0)

            def ranked(uses):
                return sorted(uses, key=lambda k: (-uses[k], k))

            cells, lengths, dict_blocks = ranked(cell_uses), ranked(length_uses), ranked(block_uses)
            count = max(len(cells), len(lengths), len(dict_blocks), 2)
            weights = []
            for i in range(count):
                weight = 0
                weight += cell_uses[cells[i]] if i < len(cells) else 0
                weight += length_uses[lengths[i]] if i < len(lengths) else 0
                weight += block_uses[dict_blocks[i]] if i < len(dict_blocks) else 0
                weights.append(weight)
            code_lengths = limited_lengths(weights, self.max_code_length)
            rows = sorted(range(count), key=lambda i: (code_lengths[i], i))

            profile_cells, hold_flags, log2_lens, dict_bytes = [], [], [], []
            cell_index, length_index, block_index = {}, {}, {}
            for index, row in enumerate(rows):
                cell = cells[row] if row < len(cells) else None
                if cell is not None:
                    cell_index[cell] = index
                generated = cell not in (None, FAIL_CELL, HOLD_CELL)
                profile_cells.append((cell % prpg.WIDTH, cell // prpg.WIDTH) if generated else (0, 0))
                hold_flags.append(cell == HOLD_CELL)
                length = lengths[row] if row < len(lengths) else None
                if length is not None:
                    length_index[length] = index
                log2_lens.append(length if length is not None else 0)
                block = dict_blocks[row] if row < len(dict_blocks) else None
                if block is not None:
                    block_index[block] = index
                dict_bytes.append(block if block not in (None, RAW_BLOCK, HOLD_BLOCK) else 0)
            geometry = self.patterns[first]
            profile = Profile(len_count=len_count_of(sorted(code_lengths)), cells=profile_cells,
                              fail_cluster=cell_index[FAIL_CELL], log2_len=log2_lens, dictionary=dict_bytes,
                              fail_block=block_index[RAW_BLOCK], chain_count=geometry.chain_count,
                              chain_length=geometry.chain_length)
            if self.toggle_aware:
                profile.hold = hold_flags + [False] * (MAX_SYMBOLS - len(hold_flags))
                profile.hold_block = block_index[HOLD_BLOCK]
                profile.hold_block_enable = True
            profile.check()
            profiles.append(profile)
            symbol_maps.append((cell_index, length_index, block_index))
        return profiles, symbol_maps, segment_steps

    def assemble(self, layout, steps, blocks, clusters, expect):
        """Profiles, slices, expect sections and the stream of a chosen encoding."""
        patterns = self.patterns
        starts = layout.starts
        profiles, symbol_maps, _ = self.build_profiles(layout, steps, blocks)

        slices = []
        for i, p in enumerate(patterns):
            rows = clusters[starts[i]:starts[i + 1]].reshape(p.chain_length, -1)
            full = np.zeros((p.chain_length, MAX_CHAINS), dtype=np.uint8)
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
        if self.toggle_aware:
            counts.update(hold_group=0, hold_block=0)
        for i, p in enumerate(patterns):
            s = layout.segment_of[i]
            code = profiles[s].code()
            cell_index, length_index, block_index = symbol_maps[s]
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
                if cell != FAIL_CELL:
                    writer.codeword(*code.codeword(length_index[log2_len]))
                    counts["length"] += 1
                    counts["group"] += 1
                    if cell == HOLD_CELL:
                        counts["hold_group"] += 1
                    continue
                counts["failed_cluster"] += 1
                for choice, byte in blocks[position]:
                    writer.codeword(*code.codeword(block_index[choice]))
                    counts["block"] += 1
                    if choice == RAW_BLOCK:
                        writer.raw(byte, BLOCK_BITS)
                        counts["raw_block"] += 1
                    elif choice == HOLD_BLOCK:
                        counts["hold_block"] += 1
            expect_positions.append(len(writer))
            for word in expect_words[i]:
                writer.raw(word, 32)
        counts["codewords"] = counts["cell"] + counts["length"] + counts["block"]
        counts["bits"] = len(writer)
        return Encoding(bits=writer.array(), profiles=profiles, headers=headers, slices=slices,
                        expect=expect_words, counts=counts, header_positions=header_positions,
                        expect_positions=expect_positions)


def sized_expect(patterns):
    def expect(index, slices):
        return [0] * patterns[index].unload_shifts
    return expect


def default_stall(encoding, stream_seed):
    """Stall of the stream in a default tester session, from the cycle predictor."""
    from .session import SessionConfig, run_session

    result = run_session(SessionConfig(stream_seed=stream_seed), encoding.bits, encoding.profiles, keep=False)
    return result.timing.stall_ticks / result.timing.shift_ticks


def load_toggles(slices, chain_count):
    """Differing neighbouring load pairs of one pattern's slices."""
    rows = np.asarray(slices, dtype=bool)[:, :chain_count]
    return int((rows[1:] != rows[:-1]).sum())


def encode(patterns, stream_seed, expect=None, **options):
    return Encoder(patterns, stream_seed, **options).encode(expect=expect)
