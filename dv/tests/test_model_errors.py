import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cubes
from lnl_model.bits import BitWriter
from lnl_model.decoder import COND_COMMAND, COND_ERROR, NO_COMMAND, FramingError, decode
from lnl_model.profile import Header, Profile
from lnl_model.session import SessionConfig, build_stream, run_session

STREAM_SEED, _ = cubes.seeds()


def tiny_profile():
    # codewords 0 and 10, so 11 matches nothing
    len_count = [0, 1, 1] + [0] * 14
    return Profile(len_count=len_count, cells=[(3, 1), (0, 0)], fail_cluster=1, log2_len=[0, 0],
                   dictionary=[0x5A, 0], fail_block=1, chain_count=64, chain_length=2)


def test_invalid_codeword_seen_with_padding():
    writer = BitWriter()
    writer.raw(Header(seq=0, last=True).word(), 32)
    writer.codeword(0b0, 1)
    writer.codeword(0b0, 1)
    writer.codeword(0b11, 2)
    writer.raw(0, 14)
    bits = writer.array()
    with pytest.raises(FramingError):
        decode(bits, [tiny_profile()], STREAM_SEED)
    decoded = decode(bits, [tiny_profile()], STREAM_SEED, report_errors=True)
    assert decoded.error[0] == 1 and decoded.error[2] == len(decoded.actions) - 1
    assert decoded.actions[-1] == (2, COND_ERROR, NO_COMMAND, 0, 0)


def test_group_past_last_pattern():
    profile = tiny_profile()
    profile.log2_len = [2, 0]
    writer = BitWriter()
    writer.raw(Header(seq=0, last=True).word(), 32)
    writer.codeword(0b0, 1)
    writer.codeword(0b0, 1)
    decoded = decode(writer.array(), [profile], STREAM_SEED, report_errors=True)
    # the part that fits is still pushed
    assert decoded.error[0] == 1 and decoded.actions[-1] == (1, COND_COMMAND, 2, 0, 0)


def test_continuation_past_last_pattern():
    profile = tiny_profile()
    profile.log2_len = [3, 0]
    writer = BitWriter()
    writer.raw(Header(seq=0).word(), 32)
    writer.codeword(0b0, 1)
    writer.codeword(0b0, 1)
    writer.raw(Header(seq=1, last=True).word(), 32)
    decoded = decode(writer.array(), [profile], STREAM_SEED, report_errors=True)
    assert decoded.error[0] == 1 and decoded.actions[-1] == (0, COND_COMMAND, 2, 0, 0)
    assert len(decoded.records) == 1


def error_session(kind, lbist=0):
    stream = cubes.cube_set("uniform", 4, 256, 32)
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_patterns=lbist, lbist_seed=5, hold=9, setup=5)
    encoding = build_stream(stream, config)
    header = encoding.headers[2]
    if kind == "swap":
        header.swap = True
        word = header.word()
    else:
        word = header.word() ^ 1 << 17
    position = encoding.header_positions[2]
    encoding.bits[position:position + 32] = [(word >> i) & 1 for i in range(32)]
    return run_session(config, encoding.bits, encoding.profiles, report_errors=True)


@pytest.mark.parametrize("kind,code", [("header", 1), ("swap", 2)])
@pytest.mark.parametrize("lbist", [0, 2])
def test_error_stops_the_session(kind, code, lbist):
    result = error_session(kind, lbist)
    timing = result.timing
    assert result.decoded.error[0] == code
    assert len(result.decoded.records) == 2
    error = timing.error_cycle
    assert timing.done_cycle == error + 2
    pulses = [s[0] for s in timing.shifts] + [c[1] for c in timing.captures]
    assert max(pulses) <= error + 1
    low_from = max(error + 2, max(pulses) + result.config.hold)
    assert timing.scan_enable[-1] == (low_from, 0)
    assert timing.gates_open == low_from + 1
    assert all(p < lbist + 2 for _, p, _, _, _ in result.chan_out)
