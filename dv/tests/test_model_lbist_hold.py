import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model.decoder import decode
from lnl_model.session import SessionConfig, lbist_slices, run_session
from test_model_holds import (LBIST_SEED, STREAM_SEED, HoldStream, clusters_of, lfsr_step, make_profile,
                              phase_shifter, reference_slices, without_holds)

LBIST_CELL = (61, 1)


def reference_lbist(seed, cell, hold, patterns, chain_count, chain_length):
    """LBIST loads one bit at a time: block b of a cluster refreshes when state
    cells 40 + b, 48 + b and 56 + b, the first k of them, are all 1."""
    register = [0] * 256
    state = seed
    loads = []
    for _ in range(patterns):
        slices = np.zeros((chain_length, 256), dtype=np.uint8)
        for row in range(chain_length):
            for position in range(clusters_of(chain_count)):
                generated = phase_shifter(state, *cell)
                refresh = [all(state >> (40 + 8 * i + b) & 1 for i in range(hold)) for b in range(8)]
                for j in range(min(64, chain_count - 64 * position)):
                    chain = 64 * position + j
                    bit = generated[j] if refresh[j // 8] else register[chain]
                    slices[row, chain] = bit
                    register[chain] = bit
                state = lfsr_step(state)
        loads.append(slices)
    return loads


def lbist_config(patterns, hold, **options):
    return SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=patterns,
                         lbist_cell=LBIST_CELL, lbist_hold=hold, **options)


@pytest.mark.parametrize("hold", range(4))
@pytest.mark.parametrize("chain_count", [40, 64, 100, 256])
def test_lbist_loads_match_reference(hold, chain_count):
    config = lbist_config(3, hold, lbist_only=True)
    expected = reference_lbist(LBIST_SEED, LBIST_CELL, hold, 3, chain_count, 6)
    seen = lbist_slices(config, chain_count, 6)
    for pattern in range(3):
        assert np.array_equal(seen[pattern], expected[pattern])

    result = run_session(config, None, [make_profile(chain_count, 6)])
    for pattern in range(3):
        assert np.array_equal(result.slices[pattern], expected[pattern])


def test_hold_rate_zero_is_release_13():
    # Signatures and cycle count of this LBIST-only session as the model of
    # release 1.3 gives them
    config = SessionConfig(stream_seed=0x123456789ABCDEF1, lbist_seed=0x0F1E2D3C4B5A6978, lbist_patterns=5,
                           lbist_cell=(2, 0), lbist_only=True)
    result = run_session(config, None, [without_holds(make_profile(256, 32))])
    assert result.misr_lbist == result.misr_final == 0x70FB29695A949C10
    assert result.timing.final_cycle == 853


def load_toggle_rate(slices, chain_count):
    loads = np.asarray(slices)[:, :, :chain_count]
    return np.mean(loads[:, 1:] != loads[:, :-1])


@pytest.mark.parametrize("hold", range(4))
def test_load_toggle_rate_follows_hold_rate(hold):
    rate = load_toggle_rate(lbist_slices(lbist_config(8, hold), 256, 128), 256)
    assert abs(rate - 2.0 ** -(hold + 1)) < 0.1 * 2.0 ** -(hold + 1)


@pytest.mark.parametrize("hold", range(1, 4))
def test_hold_rate_changes_signatures_and_goldens_follow(hold):
    profile = make_profile(100, 16)
    stream = HoldStream([profile])
    stream.random_pattern(np.random.default_rng(hold), last=True)
    base = run_session(lbist_config(3, 0), stream.bits(), [profile])
    held = run_session(lbist_config(3, hold), stream.bits(), [profile])
    assert held.misr_lbist != base.misr_lbist
    assert held.golden_lbist == held.misr_lbist and held.golden_final == held.misr_final
    assert held.passed
    assert held.timing.shifts == base.timing.shifts
    assert held.timing.final_cycle == base.timing.final_cycle


def test_lbist_word_carries_hold_rate():
    for hold in range(4):
        config = SessionConfig(stream_seed=0, lbist_patterns=0x1234, lbist_cell=(45, 1), lbist_capture=9,
                               lbist_hold=hold)
        assert config.lbist_word() == 0x1234 | 45 << 16 | 1 << 22 | 9 << 24 | hold << 28
    assert SessionConfig(stream_seed=0, lbist_patterns=1, lbist_only=True).lbist_word() == 1 | 1 << 31


def test_hold_rate_out_of_range_is_refused():
    with pytest.raises(AssertionError):
        lbist_slices(lbist_config(1, 4), 64, 2)


# The stream phase never sees the LBIST phase's last slice

def held_stream():
    profiles = [make_profile(100, 8, hold=(6, 11), hold_block=3), make_profile(200, 6, hold=(6,), hold_block=3)]
    stream = HoldStream(profiles)
    stream.header()
    stream.group(6, 3)
    rng = np.random.default_rng(34)
    while stream.left > 0:
        stream.random_step(rng)
    stream.random_pattern(rng, swap=True)
    stream.random_pattern(rng, last=True)
    return stream, profiles


@pytest.mark.parametrize("patterns, hold", [(1, 0), (1, 3), (3, 2), (2, 1), (4, 3)])
def test_stream_loads_do_not_depend_on_lbist_phase(patterns, hold):
    stream, profiles = held_stream()
    alone = run_session(lbist_config(0, 0), stream.bits(), profiles)
    after = run_session(lbist_config(patterns, hold), stream.bits(), profiles)

    expected = reference_slices(stream, STREAM_SEED)
    assert not expected[0][0, :100].any()
    assert len(alone.slices) == len(expected) and len(after.slices) == patterns + len(expected)
    for index, wanted in enumerate(expected):
        assert np.array_equal(alone.slices[index], wanted)
        assert np.array_equal(after.slices[patterns + index], wanted)
        assert np.array_equal(after.captured[patterns + index][0], alone.captured[index][0])
        assert np.array_equal(after.unload_words[patterns + index], alone.unload_words[index])


def test_stream_slices_match_decoder_alone():
    stream, profiles = held_stream()
    decoded = decode(stream.bits(), profiles, STREAM_SEED)
    result = run_session(lbist_config(2, 3), stream.bits(), profiles)
    for seen, wanted in zip(result.slices[2:], decoded.slices):
        assert np.array_equal(seen, wanted)
