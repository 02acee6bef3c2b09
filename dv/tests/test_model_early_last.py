"""An early last bit in a stream header, with and without a group that runs past it."""

import json
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dv.top_infield import lnl_tb_infield_cases  # noqa: E402
from lnl_model import cases, decoder  # noqa: E402
from lnl_model.bits import BitWriter  # noqa: E402
from lnl_model.cubes import seeds  # noqa: E402
from lnl_model.profile import Header, Profile  # noqa: E402
from lnl_model.session import SessionConfig, run_session  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_early_last.json").read_text())


def run_tester(spec):
    argv = ["top", "--capture", "standin", "--out", "unused"]
    for key, value in spec.items():
        argv += ["--" + key.replace("_", "-"), str(value)]
    args = cases.case_parser().parse_args(argv)
    _, config, encoding, capture = cases.make_session(args)
    return encoding, run_session(config, encoding.bits, encoding.profiles, capture=capture, report_errors=True)


def run_infield(spec):
    _, encoding, setup, _, _, result, _ = lnl_tb_infield_cases.predict_case({**spec, "capture": "standin"})
    return encoding, setup, result


# Decoder

def test_partial_pattern_kept_after_its_group_runs_past():
    # codewords 0 and 10, one cell and group lengths 1 and 4
    profile = Profile(len_count=[0, 1, 1] + [0] * 14, cells=[(3, 1), (0, 0)], fail_cluster=1, log2_len=[0, 2],
                      dictionary=[0x5A, 0], fail_block=1, chain_count=64, chain_length=2)
    writer = BitWriter()
    writer.raw(Header(seq=0).word(), 32)
    for _ in range(2):
        writer.codeword(0b0, 1)
        writer.codeword(0b0, 1)
    writer.raw(Header(seq=1, last=True).word(), 32)
    writer.codeword(0b0, 1)
    writer.codeword(0b0, 1)
    writer.codeword(0b0, 1)
    writer.codeword(0b10, 2)
    decoded = decoder.decode(writer.array(), [profile], seeds()[0], report_errors=True)
    assert decoded.error[0] == decoder.ERROR_FRAMING
    assert decoded.actions[-1] == decoder.Action(decoder.LENGTH, 2, 1, error=decoder.ERROR_FRAMING)
    assert len(decoded.records) == len(decoded.slices) == len(decoded.expect) == 1
    partial = decoded.partial
    assert partial.seq == 1 and partial.last and partial.clusters == (2, 3)
    assert decoded.partial_slices.shape == (1, 256)

    # the header was read, so the pattern command and the record reach the core
    result = run_session(SessionConfig(stream_seed=seeds()[0]), writer.array(), [profile], report_errors=True)
    assert [p.complete for p in result.patterns] == [True, False]
    assert result.timing.error_code == decoder.ERROR_FRAMING


# Session of the case file, overrun

def check_overrun(spec, result):
    timing = result.timing
    error = timing.error_cycle
    stream_pattern = spec["error_pattern"]
    decoded = result.decoded

    # framing error at the Length codeword whose group runs past the last pattern
    assert decoded.error[:2] == (decoder.ERROR_FRAMING, "group runs past the last pattern")
    assert decoded.actions[-1].kind == decoder.LENGTH and decoded.actions[-1].error
    assert timing.error_code == decoder.ERROR_FRAMING
    assert timing.detect_cycle == timing.action_cycles[-1] == error - 1
    assert timing.done_cycle == error + 2 and timing.registers["CYCLES"] == error

    # the pattern with the early last bit is in the session, but never whole
    partial = spec["lbist"] + stream_pattern
    assert len(result.patterns) == partial + 1
    pattern = result.patterns[partial]
    assert pattern.last and not pattern.complete
    assert decoded.partial.seq == stream_pattern
    begin, end = decoded.partial.clusters
    assert end - begin < pattern.length * pattern.per_slice
    assert decoded.partial_slices.shape[0] < pattern.length

    # it loads up to the stop, overlapping the unload of the pattern before it
    loads = [(pulse, unload) for pulse, load, unload in timing.shifts if load and load[0] == partial]
    assert 2 <= len(loads) < pattern.length
    assert all(unload and unload[0] == partial - 1 for _, unload in loads)
    assert all(pulse <= error + 1 for pulse, _, _ in timing.shifts)
    assert not any(p == partial for p, _, _ in timing.captures)
    assert timing.registers["SHIFTS"] == len(timing.shifts)
    assert timing.registers["PATTERNS"] == partial - 1 + (len(loads) == result.patterns[partial - 1].unloads)
    assert [unload for _, p, unload, _, _ in result.chan_out if p == partial - 1] == list(range(len(loads)))

    # its vector shows from the cycle after its first load decision to the stop
    first = dict((p, cycle) for cycle, p in timing.first_loads)[partial]
    vector = result.tp_vectors[partial]
    assert vector and (first + 1, vector) in [(c, v) for c, v, _ in result.tp_changes]
    assert result.tp_changes[-1] == (error + 1, 0, 0)

    # scan enable falls and the gates open by the stop rules
    last = max(pulse for pulse, _, _ in timing.shifts)
    assert timing.scan_enable[-1] == (max(error + 2 + timing.pipe, last + result.config.hold), 0)
    assert timing.gates_open == max(error + 2, last + result.config.hold) + 1


def test_tester_overrun():
    spec = CASES["tester"]["overrun"]
    encoding, result = run_tester(spec)
    check_overrun(spec, result)

    # the tester sends the words that hold the bits up to the error codeword
    words = -(-result.decoded.bits_used // 16)
    assert len(result.timing.taken_ticks) == words < len(encoding.bits) // 16


def test_infield_overrun():
    spec = CASES["infield"]["overrun"]
    encoding, setup, result = run_infield(spec)
    check_overrun(spec, result.session)
    assert result.error_code == decoder.ERROR_FRAMING and not result.passed and not result.failed
    # no word moves in the error cycle or after it
    assert all(cycle < result.error_cycle for cycle in result.ingress_log["word_cycles"])
    assert result.delivered < setup.words


# Session of the case file, clean end

def check_clean_end(spec, encoding, result):
    timing = result.timing
    stream_pattern = spec["error_pattern"]
    decoded = result.decoded

    # the session ends with the pattern that has the last bit, and the
    # headers after it are never read
    assert decoded.error is None and decoded.partial is None and not timing.error_code
    assert len(decoded.records) == stream_pattern + 1 and decoded.records[-1].last
    assert decoded.bits_used == encoding.header_positions[stream_pattern + 1]
    patterns = spec["lbist"] + stream_pattern + 1
    assert len(result.patterns) == patterns and timing.registers["PATTERNS"] == patterns

    # the final compare two cycles after the last flush shift
    flush = [pulse for pulse, _, unload in timing.shifts if unload == (patterns - 1, result.patterns[-1].length - 1)]
    assert timing.final_cycle == flush[0] + 2 == timing.registers["CYCLES"]
    assert timing.done_cycle == timing.final_cycle + 1
    assert result.passed and not result.expect_mismatches


def test_tester_clean_end():
    spec = CASES["tester"]["clean_end"]
    encoding, result = run_tester(spec)
    check_clean_end(spec, encoding, result)
    assert len(result.timing.taken_ticks) == -(-result.decoded.bits_used // 16)


def test_infield_clean_end():
    spec = CASES["infield"]["clean_end"]
    encoding, setup, result = run_infield(spec)
    check_clean_end(spec, encoding, result.session)
    assert result.passed and not result.error_code
    # the reader stops delivering once the window is full past the last pattern
    assert result.delivered < setup.words


@pytest.mark.parametrize("build", ["tester", "infield"])
def test_overrun_and_clean_end_share_the_stream_up_to_the_plant(build):
    spec = CASES[build]["overrun"]
    clean = {k: v for k, v in spec.items() if k not in ("error", "error_pattern")}
    if build == "tester":
        encoding, planted = run_tester(spec)
        _, whole = run_tester(clean)
    else:
        encoding, _, planted = run_infield(spec)
        _, _, whole = run_infield(clean)
        planted, whole = planted.session, whole.session
    # the shifts before the error are those of the session without the plant
    error = planted.timing.error_cycle
    assert planted.timing.shifts == [s for s in whole.timing.shifts if s[0] <= error + 1]
