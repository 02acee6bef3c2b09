"""Toggle-aware encoder: hold groups, hold blocks, load toggles and the budget."""

import hashlib
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cubes, prpg
from lnl_model.bits import BitReader
from lnl_model.decoder import CONTINUATION, decode
from lnl_model.encoder import Encoder, load_toggles
from lnl_model.profile import MAX_CHAINS, Header, cluster_widths, diagnosis_passes
from lnl_model.session import SessionConfig, run_session

STREAM_SEED, _ = cubes.seeds()
CLUSTER_BITS = 64
BLOCK_BITS = 8


def mixed_geometry():
    first = cubes.uniform_cubes(2, 64, 16, seed=41, care_fraction=0.04)
    wide = cubes.cone_cubes(2, 200, 24, seed=42)
    tiny = cubes.uniform_cubes(1, 1, 50, seed=43, care_fraction=0.3)
    wide[0].swap = True
    tiny[0].swap = True
    forced = np.zeros((24, 4), dtype=bool)
    forced[3, 1] = forced[10, 3] = True
    wide[1].forced_failures = forced
    return first + wide + tiny


def compared(patterns):
    for p in patterns:
        p.compare = True
    return patterns


CASES = {
    "two_cells_5pct": (lambda: cubes.uniform_cubes(4, 128, 32, seed=31, care_fraction=0.05), dict(max_cells=2)),
    "uniform_100_chains": (lambda: cubes.uniform_cubes(3, 100, 40, seed=32, care_fraction=0.03), {}),
    "cone_256_chains": (lambda: cubes.cone_cubes(2, 256, 64, seed=33), {}),
    "mixed_geometry": (mixed_geometry, {}),
    "short_code": (lambda: cubes.uniform_cubes(2, 65, 30, seed=34, care_fraction=0.05), dict(max_code_length=9)),
}

# Digests of the release 1.3 encoder's streams, profile registers and slices
RELEASE_13_DIGESTS = {
    "two_cells_5pct": "679c92847f8cfe68",
    "uniform_100_chains": "4c68a00ef560db50",
    "cone_256_chains": "04f3e5ae29cbb2f4",
    "mixed_geometry": "5c7cee28b98196bb",
    "short_code": "08f529eb0ca4e674",
}


def digest(encoding):
    h = hashlib.sha256()
    h.update(np.packbits(encoding.bits).tobytes())
    h.update(repr([p.registers() for p in encoding.profiles]).encode())
    for s in encoding.slices:
        h.update(np.packbits(s).tobytes())
    return h.hexdigest()[:16]


def expect_of(patterns):
    """Stand-in expect words: the parity of each chain's loaded column, so the sections have content."""
    def expect(index, slices):
        parity = slices.sum(axis=0) & 1
        word = int(sum(int(b) << (c % 16) for c, b in enumerate(parity))) & 0xFFFF
        return [(word + shift) & 0xFFFF | 0xFFFF << 16 for shift in range(patterns[index].unload_shifts)]
    return expect


class HeldDecoder:
    """A plain reading of the stream with the hold merge, cluster by cluster."""

    def __init__(self, encoding, seed):
        self.reader = BitReader(encoding.bits)
        self.profiles = encoding.profiles
        self.state = seed & prpg.MASK
        self.held = np.zeros(MAX_CHAINS, dtype=np.uint8)
        self.failed = []

    def codeword(self, code):
        index, length = code.decode(self.reader.peek16())
        self.reader.pos += length
        return index

    def place(self, generated, mask, per_slice, widths):
        slot = self.placed % per_slice
        width = widths[slot]
        chains = slice(CLUSTER_BITS * slot, CLUSTER_BITS * slot + width)
        held = np.repeat(np.array([(mask >> b) & 1 for b in range(8)], dtype=bool), BLOCK_BITS)[:width]
        merged = np.where(held, self.held[chains], generated[:width])
        self.row.append(merged)
        self.held[chains] = merged
        self.state = prpg.lfsr_step(self.state)
        self.placed += 1
        if slot == per_slice - 1:
            row = np.zeros(MAX_CHAINS, dtype=np.uint8)
            cells = np.concatenate(self.row)
            row[:len(cells)] = cells
            self.rows.append(row)
            self.row = []

    def generated(self, tap, inverted):
        word = prpg.cluster(self.state, tap, inverted)
        return np.array([(word >> j) & 1 for j in range(CLUSTER_BITS)], dtype=np.uint8)

    def run(self):
        slices = []
        bank, leftover, leftover_cell = 0, 0, None
        profile = self.profiles[0]
        while True:
            header, valid = Header.parse(self.reader.raw(32))
            assert valid and header.seq == len(slices) & 0xFF
            if header.swap:
                bank += 1
                profile = self.profiles[bank]
            if header.mask_mode == 1:
                self.reader.raw(256)
            code = profile.code()
            widths = cluster_widths(profile.chain_count)
            per_slice = len(widths)
            total = per_slice * profile.chain_length
            self.rows, self.row, self.placed = [], [], 0
            if leftover:
                run = min(leftover, total)
                for _ in range(run):
                    self.place(self.generated(*leftover_cell[:2]), 0xFF if leftover_cell[2] else 0, per_slice,
                               widths)
                leftover -= run
            while self.placed < total:
                index = self.codeword(code)
                width = widths[self.placed % per_slice]
                if index == profile.fail_cluster:
                    word, mask, kinds = 0, 0, []
                    for b in range(-(-width // BLOCK_BITS)):
                        block = self.codeword(code)
                        if block == profile.fail_block:
                            word |= self.reader.raw(BLOCK_BITS) << (BLOCK_BITS * b)
                            kinds.append("raw")
                        elif profile.hold_block_enable and block == profile.hold_block:
                            mask |= 1 << b
                            kinds.append("hold")
                        else:
                            word |= profile.dictionary[block] << (BLOCK_BITS * b)
                            kinds.append("dictionary")
                    slot = self.placed % per_slice
                    before = self.held[CLUSTER_BITS * slot:CLUSTER_BITS * slot + width].copy()
                    self.failed.append((len(slices), self.placed, kinds, before, word))
                    literal = np.array([(word >> j) & 1 for j in range(CLUSTER_BITS)], dtype=np.uint8)
                    self.place(literal, mask, per_slice, widths)
                    continue
                tap, inverted = profile.cells[index][:2]
                hold = bool(profile.hold[index])
                size = 1 << profile.log2_len[self.codeword(code)]
                run = min(size, total - self.placed)
                for _ in range(run):
                    self.place(self.generated(tap, inverted), 0xFF if hold else 0, per_slice, widths)
                leftover, leftover_cell = size - run, (tap, inverted, hold)
            if header.compare:
                passes = diagnosis_passes(profile.chain_count) if header.diagnose else 1
                self.reader.pos += 32 * passes * profile.chain_length
            slices.append(np.array(self.rows, dtype=np.uint8))
            if header.last:
                assert leftover == 0
                return slices


@pytest.mark.parametrize("name", sorted(CASES))
def test_toggle_off_is_release_13(name):
    make, options = CASES[name]
    assert digest(Encoder(make(), STREAM_SEED, **options).encode()) == RELEASE_13_DIGESTS[name]
    assert digest(Encoder(make(), STREAM_SEED, toggle_aware=False, **options).encode()) == RELEASE_13_DIGESTS[name]


@pytest.fixture(scope="module", params=sorted(CASES))
def toggled(request):
    make, options = CASES[request.param]
    patterns = make()
    if request.param == "uniform_100_chains":
        compared(patterns)
    encoding = Encoder(patterns, STREAM_SEED, toggle_aware=True, **options).encode(expect=expect_of(patterns))
    decoder = HeldDecoder(encoding, STREAM_SEED)
    return patterns, encoding, decoder.run(), decoder


def test_round_trip_with_holds(toggled):
    patterns, encoding, decoded, _ = toggled
    assert len(decoded) == len(patterns)
    for p, seen, placed in zip(patterns, decoded, encoding.slices):
        assert np.array_equal(seen, placed)
        wrong = (seen[:, :p.chain_count] ^ p.value) & p.care
        assert not wrong.any(), f"{int(wrong.sum())} care bits lost"


def test_one_hold_entry_and_an_enabled_hold_block(toggled):
    _, encoding, _, _ = toggled
    for profile in encoding.profiles:
        assert sum(bool(h) for h in profile.hold) == 1
        assert not profile.hold[profile.fail_cluster]
        assert profile.hold_block_enable and profile.hold_block != profile.fail_block
    assert encoding.counts["hold_group"] > 0
    assert encoding.counts["hold_block"] > 0


def test_failed_blocks_hold_or_carry_held_bits(toggled):
    patterns, _, _, decoder = toggled
    for pattern, position, kinds, before, word in decoder.failed:
        p = patterns[pattern]
        per_slice = len(cluster_widths(p.chain_count))
        row, slot = divmod(position, per_slice)
        chains = slice(CLUSTER_BITS * slot, CLUSTER_BITS * slot + len(before))
        care, value = p.care[row, chains], p.value[row, chains]
        literal = np.array([(word >> j) & 1 for j in range(len(before))], dtype=np.uint8)
        for b, kind in enumerate(kinds):
            bits = slice(BLOCK_BITS * b, BLOCK_BITS * (b + 1))
            if not care[bits].any() or not ((before[bits] ^ value[bits]) & care[bits]).any():
                assert kind == "hold", f"block {b} of cluster {position} in pattern {pattern} is {kind}"
            if kind == "raw":
                x = care[bits] == 0
                assert np.array_equal(literal[bits][x], before[bits][x])


def test_load_power_counts(toggled):
    patterns, encoding, decoded, _ = toggled
    power = encoding.power
    for i, (p, rows) in enumerate(zip(patterns, decoded)):
        rows = rows[:, :p.chain_count]
        assert power.pairs[i] == (p.chain_length - 1) * p.chain_count
        assert power.toggles[i] == load_toggles(rows, p.chain_count)
        forced = (p.care[1:] & (p.value[1:] ^ rows[:-1])).sum()
        assert power.forced[i] == forced


def test_fewer_load_toggles_than_pseudorandom_fill():
    patterns = cubes.uniform_cubes(3, 256, 64, seed=35)
    plain = Encoder(patterns, STREAM_SEED).encode()
    toggled = Encoder(patterns, STREAM_SEED, toggle_aware=True).encode()
    before = sum(load_toggles(s, 256) for s in plain.slices)
    after = sum(load_toggles(s, 256) for s in toggled.slices)
    assert after < 0.8 * before


def test_same_seed_same_stream():
    patterns = cubes.cone_cubes(2, 130, 48, seed=36)
    first = Encoder(patterns, STREAM_SEED, toggle_aware=True).encode()
    second = Encoder(cubes.cone_cubes(2, 130, 48, seed=36), STREAM_SEED, toggle_aware=True).encode()
    assert np.array_equal(first.bits, second.bits)
    assert digest(first) == digest(second)


def test_round_trip_through_the_model_decoder(toggled):
    patterns, encoding, _, _ = toggled
    decoded = decode(encoding.bits, encoding.profiles, STREAM_SEED)
    assert len(decoded.slices) == len(patterns)
    for seen, placed in zip(decoded.slices, encoding.slices):
        assert np.array_equal(seen, placed)
    assert decoded.expect == encoding.expect


def all_failed(count, chain_count, chain_length, care_fraction, seed):
    """Cubes whose every cluster is sent as a failed cluster."""
    patterns = cubes.uniform_cubes(count, chain_count, chain_length, seed=seed, care_fraction=care_fraction)
    for p in patterns:
        p.forced_failures = np.ones((chain_length, -(-chain_count // CLUSTER_BITS)), dtype=bool)
    return patterns


def forced_minimum(p, rows):
    """Care bits of slices 1 on that differ from the chain's bit in the slice before."""
    rows = rows[:, :p.chain_count]
    return int((p.care[1:] & (p.value[1:] ^ rows[:-1])).sum())


def never_stalls(encoding):
    return 0.0


@pytest.mark.parametrize("make", [
    lambda: all_failed(2, 64, 32, 0.3, seed=51),
    lambda: all_failed(2, 200, 24, 0.1, seed=53),
    lambda: cubes.uniform_cubes(2, 128, 48, seed=52, care_fraction=0.05),
], ids=["failed_64_chains", "failed_200_chains", "uniform_128_chains"])
def test_refill_to_the_forced_minimum(make):
    patterns = make()
    plain = Encoder(make(), STREAM_SEED, toggle_aware=True).encode()
    refilled = Encoder(patterns, STREAM_SEED, budget=0.0, stall_of=never_stalls).encode()
    decoded = HeldDecoder(refilled, STREAM_SEED).run()
    for i, (p, rows) in enumerate(zip(patterns, decoded)):
        assert not ((rows[:, :p.chain_count] ^ p.value) & p.care).any()
        forced = forced_minimum(p, rows)
        assert refilled.power.forced[i] == forced
        assert load_toggles(rows, p.chain_count) == forced
        assert plain.power.toggles[i] > plain.power.forced[i]
    assert refilled.power.refills > 0
    assert refilled.power.over_budget == [i for i, f in enumerate(refilled.power.forced) if f > 0]


def test_refilled_failed_clusters_carry_held_bits():
    patterns = all_failed(2, 64, 32, 0.3, seed=51)
    encoding = Encoder(patterns, STREAM_SEED, budget=0.0, stall_of=never_stalls).encode()
    decoder = HeldDecoder(encoding, STREAM_SEED)
    decoder.run()
    kinds_seen = set()
    for pattern, row, kinds, before, word in decoder.failed:
        p = patterns[pattern]
        care, value = p.care[row], p.value[row]
        literal = np.array([(word >> j) & 1 for j in range(len(before))], dtype=np.uint8)
        for b, kind in enumerate(kinds):
            kinds_seen.add(kind)
            bits = slice(BLOCK_BITS * b, BLOCK_BITS * (b + 1))
            if kind == "raw":
                x = care[bits] == 0
                assert np.array_equal(literal[bits][x], before[bits][x])
            elif kind == "dictionary" and row > 0:
                assert np.array_equal(literal[bits], np.where(care[bits], value[bits], before[bits]))
    assert {"raw", "hold"} <= kinds_seen


def bit_stall(limit):
    """A stand-in predictor whose stall grows with the stream bits and reaches the target at limit bits."""
    def stall(encoding):
        return 0.20 * encoding.counts["bits"] / limit
    return stall


@pytest.fixture(scope="module")
def budgeted():
    make = lambda: cubes.uniform_cubes(2, 128, 64, seed=54, care_fraction=0.03)
    base = Encoder(make(), STREAM_SEED, toggle_aware=True).encode()
    unlimited = Encoder(make(), STREAM_SEED, budget=0.05, stall_of=never_stalls).encode()
    limit = (base.counts["bits"] + unlimited.counts["bits"]) // 2
    limited = Encoder(make(), STREAM_SEED, budget=0.05, stall_of=bit_stall(limit)).encode()
    return make, base, unlimited, limited, limit


def test_stall_check_stops_the_spending(budgeted):
    _, base, unlimited, limited, limit = budgeted
    assert base.counts["bits"] < limit < unlimited.counts["bits"]
    assert limited.counts["bits"] <= limit
    assert limited.power.stall <= 0.20 and limited.power.stall_limited
    assert 0 < limited.power.refills < unlimited.power.refills
    assert sum(limited.power.toggles) < sum(base.power.toggles)
    assert limited.power.over_budget


def test_no_spending_when_the_stream_already_stalls_too_much():
    patterns = cubes.uniform_cubes(2, 128, 64, seed=54, care_fraction=0.03)
    base = Encoder(patterns, STREAM_SEED, toggle_aware=True).encode()
    encoding = Encoder(patterns, STREAM_SEED, budget=0.05, stall_of=lambda e: 0.25).encode()
    assert np.array_equal(encoding.bits, base.bits)
    assert encoding.power.refills == 0 and encoding.power.stall_limited
    assert encoding.power.over_budget == [0, 1]


def test_over_budget_report(budgeted):
    make, _, unlimited, limited, _ = budgeted
    patterns = make()
    for encoding in (unlimited, limited):
        power = encoding.power
        decoded = HeldDecoder(encoding, STREAM_SEED).run()
        over = []
        for i, (p, rows) in enumerate(zip(patterns, decoded)):
            toggles = load_toggles(rows, p.chain_count)
            assert power.toggles[i] == toggles
            assert power.forced[i] == forced_minimum(p, rows) <= toggles
            if toggles > int(0.05 * power.pairs[i]):
                over.append(i)
        assert power.over_budget == over


def test_budget_within_the_predicted_stall():
    patterns = cubes.uniform_cubes(2, 128, 128, seed=55, care_fraction=0.02)
    encoding = Encoder(patterns, STREAM_SEED, budget=0.10).encode()
    config = SessionConfig(stream_seed=STREAM_SEED)
    timing = run_session(config, encoding.bits, encoding.profiles, keep=False).timing
    assert timing.stall_ticks / timing.shift_ticks <= 0.20
    assert encoding.power.stall == timing.stall_ticks / timing.shift_ticks
    assert encoding.power.refills > 0


def test_same_seed_same_budgeted_stream(budgeted):
    make, _, _, limited, limit = budgeted
    again = Encoder(make(), STREAM_SEED, budget=0.05, stall_of=bit_stall(limit)).encode()
    assert digest(again) == digest(limited)
    assert again.power == limited.power


def test_hold_group_continues_into_the_next_pattern():
    patterns = cubes.uniform_cubes(3, 64, 100, seed=56, care_fraction=0.05)
    for p in patterns:
        p.value[:] = 0
    encoding = Encoder(patterns, STREAM_SEED, toggle_aware=True).encode()
    decoded = decode(encoding.bits, encoding.profiles, STREAM_SEED)
    assert encoding.counts["group"] == encoding.counts["hold_group"] > 0
    assert encoding.counts["failed_cluster"] == 0
    assert any(action.kind == CONTINUATION for action in decoded.actions)
    for seen in decoded.slices:
        assert not seen.any()
    assert encoding.power.toggles == [0, 0, 0]
