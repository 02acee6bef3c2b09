"""Whole tester-build session: stream, LBIST, capture, unload, MISR and timing."""

from dataclasses import dataclass, field

import numpy as np

from . import compactor, prpg
from .capture import standin_capture
from .decoder import Decoded, decode, mask_above
from .encoder import encode
from .predictor import SessionPattern, capture_schedule, predict
from .profile import DEFAULT_DESCRIPTOR, MAX_CHAINS, Descriptor, clusters_per_slice

DOMAIN_CHAINS = 64


@dataclass
class SessionConfig:
    stream_seed: int
    lbist_seed: int = 0
    lbist_patterns: int = 0
    lbist_cell: tuple = (0, 0)
    lbist_capture: int = 0
    setup: int = 4
    hold: int = 4
    pipe: int = 0
    descriptors: list = field(default_factory=lambda: [DEFAULT_DESCRIPTOR] * 16)
    static_mask: int = 0
    watchdog: int = 0
    lbist_only: bool = False


@dataclass
class SessionResult:
    config: SessionConfig
    profiles: list
    decoded: object
    patterns: list
    loaded: list
    captured: list
    unload_words: list
    unload_x: list
    compare_enables: list
    timing: object
    chan_out: list
    misr_final: int
    misr_lbist: int
    x_violations: list
    expect_mismatches: list
    loaded_chain_counts: list

    @property
    def error_code(self):
        return self.timing.error_code

    @property
    def passed(self):
        return not self.expect_mismatches


def iter_lbist_slices(config, chain_count, chain_length):
    """LBIST patterns one at a time, so that long sessions stay small."""
    per_slice = clusters_per_slice(chain_count)
    count = chain_length * per_slice
    tap, inverted = config.lbist_cell
    state = config.lbist_seed & prpg.MASK
    for _ in range(config.lbist_patterns):
        states = prpg.lfsr_states(state, count)
        state = prpg.lfsr_step(int(states[-1]))
        rows = prpg.clusters(states, np.full(count, tap), np.full(count, inverted)).reshape(chain_length, -1)
        full = np.zeros((chain_length, MAX_CHAINS), dtype=np.uint8)
        full[:, :chain_count] = rows[:, :chain_count]
        yield full


def lbist_slices(config, chain_count, chain_length):
    return list(iter_lbist_slices(config, chain_count, chain_length))


def apply_capture(capture, slices, descriptor, chain_count=MAX_CHAINS):
    """Captured values and X flags of a loaded pattern (rows in slice order).

    Chains at or above the chain count are not part of the partition and read
    as zero in every capture cycle.
    """
    values = slices.astype(bool)
    unknown = np.zeros_like(values)
    _, pulses, _ = capture_schedule(descriptor, 0, 4, 4)
    by_cycle = {}
    for cycle, domain in pulses:
        by_cycle.setdefault(cycle, []).append(domain)
    for cycle in sorted(by_cycle):
        new_values, new_unknown = capture(values, unknown)
        values, unknown = values.copy(), unknown.copy()
        for domain in by_cycle[cycle]:
            chains = slice(DOMAIN_CHAINS * domain, DOMAIN_CHAINS * (domain + 1))
            values[:, chains] = new_values[:, chains]
            unknown[:, chains] = new_unknown[:, chains]
        values[:, chain_count:] = False
        unknown[:, chain_count:] = False
    return values, unknown


def effective_masks(cubes, static_mask):
    masks = []
    last_new = 0
    for cube in cubes:
        if cube.mask_mode == 1:
            last_new = cube.mask
        mask = {0: 0, 1: last_new, 2: last_new, 3: static_mask}[cube.mask_mode]
        masks.append(mask | mask_above(cube.chain_count))
    return masks


def expect_words(words, x_words):
    return [int(w) & 0xFFFF | (~int(x) & 0xFFFF) << 16 for w, x in zip(words, x_words)]


def build_stream(cubes, config, capture=standin_capture, **options):
    """Encode cubes, with expect sections from the capture function."""
    masks = effective_masks(cubes, config.static_mask)

    def expect(index, slices):
        cube = cubes[index]
        descriptor = Descriptor.parse(config.descriptors[cube.capture_code])
        values, unknown = apply_capture(capture, slices, descriptor, cube.chain_count)
        words, x_words = compactor.compact(values, masks[index], unknown)
        return expect_words(words, x_words)

    return encode(cubes, config.stream_seed, expect=expect, **options)


def run_session(config, bits, profiles, capture=standin_capture, report_errors=False, keep=True,
                ingress=None, abort_cycle=None):
    """Decode, predict and respond. Without keep, the LBIST slices, captured
    values and per-shift events are not kept, which long LBIST sessions need.
    ingress replaces the tester build's, and abort_cycle is the cycle in which
    the core sees CTRL.abort."""
    if config.lbist_only:
        assert config.lbist_patterns >= 1, "an LBIST-only session needs LBIST patterns"
        decoded = Decoded(records=[], slices=[], expect=[], actions=[], counts={})
    else:
        decoded = decode(bits, profiles, config.stream_seed, static_mask=config.static_mask,
                         report_errors=report_errors)
    lbist_geometry = profiles[0]

    # session patterns
    patterns, loaded, masks, compares, counts = [], [], [], [], []
    if config.lbist_patterns:
        descriptor = Descriptor.parse(config.descriptors[config.lbist_capture])
        per_slice = clusters_per_slice(lbist_geometry.chain_count)
        lbist = iter_lbist_slices(config, lbist_geometry.chain_count, lbist_geometry.chain_length)
        for n in range(config.lbist_patterns):
            last = config.lbist_only and n == config.lbist_patterns - 1
            patterns.append(SessionPattern(lbist_geometry.chain_length, per_slice, False, last, False, descriptor))
            loaded.append(next(lbist) if keep else None)
            masks.append(config.static_mask | mask_above(lbist_geometry.chain_count))
            counts.append(lbist_geometry.chain_count)
            compares.append(None)
    for record, slices, words in zip(decoded.records, decoded.slices, decoded.expect):
        descriptor = Descriptor.parse(config.descriptors[record.capture_code])
        patterns.append(SessionPattern(record.chain_length, clusters_per_slice(record.chain_count),
                                       record.compare, record.last, True, descriptor))
        loaded.append(slices)
        masks.append(record.mask)
        counts.append(record.chain_count)
        compares.append(words if record.compare else None)

    stream_words = -(-decoded.bits_used // 16)
    timing = predict(decoded.actions, patterns, config.setup, config.hold, stream_words,
                     lbist_patterns=config.lbist_patterns, keep_shifts=keep, ingress=ingress,
                     watchdog=config.watchdog, abort_cycle=abort_cycle, pipe=config.pipe)

    # Unloads run in pattern and shift order, so the shifts that pulsed are a
    # prefix of that order. After an error it ends with the last shift that
    # pulsed by e + 1, and no later shift reaches the MISR or the failure log.
    left = timing.unload_ticks
    unloaded = []
    for pattern in patterns:
        unloaded.append(min(pattern.length, left))
        left -= unloaded[-1]
    if keep:
        pulsed = [unload for _, _, unload in timing.shifts if unload is not None]
        assert pulsed == [(p, j) for p, count in enumerate(unloaded) for j in range(count)]

    # responses
    captured, unload_words, unload_x, enables = [], [], [], []
    x_violations, mismatches = [], []
    misr_state = 0
    misr_lbist = 0
    for index, pattern in enumerate(patterns):
        rows = loaded[index] if loaded[index] is not None else next(lbist)
        values, unknown = apply_capture(capture, rows, pattern.descriptor, counts[index])
        words, x_words = compactor.compact(values, masks[index], unknown)
        if keep:
            captured.append((values, unknown))
        unload_words.append(words)
        unload_x.append(x_words)
        shifted = unloaded[index]
        if compares[index] is not None:
            enable = np.array([w >> 16 for w in compares[index]], dtype=np.int64)
            expected = np.array([w & 0xFFFF for w in compares[index]], dtype=np.int64)
            bad = ((expected ^ words) & enable) | (x_words & enable)
            mismatches.extend((index, j, int(b)) for j, b in enumerate(bad[:shifted]) if b)
            misr_input = words & enable
        else:
            enable = (~x_words) & 0xFFFF
            x_violations.extend((index, j) for j, x in enumerate(x_words[:shifted]) if x)
            misr_input = words
        enables.append(enable)
        for j in range(shifted):
            misr_state = prpg.misr_step(misr_state, int(misr_input[j]))
        if index == config.lbist_patterns - 1 and shifted == pattern.length:
            misr_lbist = misr_state

    chan_out = []
    for pulse, _, unload in timing.shifts:
        if unload is not None:
            p, j = unload
            chan_out.append((pulse + 1, p, j, int(unload_words[p][j]), int(enables[p][j])))

    return SessionResult(config=config, profiles=profiles, decoded=decoded, patterns=patterns, loaded=loaded,
                         captured=captured, unload_words=unload_words, unload_x=unload_x,
                         compare_enables=enables, timing=timing, chan_out=chan_out,
                         misr_final=misr_state, misr_lbist=misr_lbist, x_violations=x_violations,
                         expect_mismatches=mismatches, loaded_chain_counts=counts)
