"""Decode controller against token streams and pushes written from the stream rules."""

import json
import random
import sys

import pytest

from dv import sim

ROOT = sim.ROOT
sys.path.insert(0, str(ROOT / "dv" / "unit" / "decode"))

import controller_stream as stream  # noqa: E402

SOURCES = [
    "rtl/lnl_pkg.sv",
    "rtl/lnl_session_if.sv",
    "rtl/lnl_dec_if.sv",
    "rtl/lnl_profile_if.sv",
    "rtl/lnl_cmd_if.sv",
    "rtl/lnl_record_if.sv",
    "rtl/lnl_expect_if.sv",
    "rtl/lnl_storage.sv",
    "rtl/lnl_fifo.sv",
    "rtl/fakeregfile_64x64.sv",
    "rtl/lnl_rf_storage.sv",
    "rtl/lnl_rf_fifo.sv",
    "rtl/lnl_decode_queues.sv",
    "rtl/lnl_decode_controller.sv",
    "rtl/lnl_command_former.sv",
    "rtl/chk/lnl_decode_queues_chk.sv",
    "rtl/chk/lnl_rf_fifo_chk.sv",
    "rtl/chk/lnl_decode_controller_chk.sv",
    "rtl/chk/lnl_decode_queues_formal_chk.sv",
    "dv/unit/common/lnl_unit_decode_queues.sv",
    "dv/unit/decode/tb_decode_controller.sv",
]

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "decode_controller.json").read_text())
SCRATCH = sim.BUILD_ROOT / "decode"
RUN_KEYS = ("avail", "cmd_pop", "rec_pop", "exp_pop", "reset_at")


@pytest.fixture(scope="module")
def binary():
    return sim.build("decode_controller", "tb_decode_controller",
                     [str(ROOT / s) for s in SOURCES])


def make_case(name, case, **overrides):
    case = {**case, **overrides}
    rng = random.Random(case["seed"])
    first_log2 = case.get("first_log2", -1)
    profiles = []
    for chains, length in zip(case["chains"], case["length"]):
        profile = stream.random_profile(rng, chains, length,
                                        short_codes=case.get("short_codes", False))
        if first_log2 >= 0:
            profile.log2_len[1] = first_log2
        if case.get("error", "").startswith("overrun"):
            profile.log2_len[2] = 12
        profiles.append(profile)
    opts = stream.Options(
        patterns=case["patterns"],
        lbist=case.get("lbist", 0),
        fail_rate=case.get("fail_rate", 0.3),
        compare_rate=case.get("compare_rate", 0.3),
        swap_rate=case.get("swap_rate", 0.0),
        swap_rearm=case.get("swap_rearm", True),
        error=case.get("error", ""),
        first_log2=first_log2,
        last_pos_fail=case.get("last_pos_fail", False),
        swap_at=tuple(case.get("swap_at", ())),
        diagnose_rate=case.get("diagnose_rate", 0.0),
        diagnose_at=tuple(case.get("diagnose_at", ())),
        compare_at=tuple(case.get("compare_at", ())),
        reserved_bit=case.get("reserved_bit", -1),
        tp_entry=case.get("tp_entry", -1),
        flipped_bit=case.get("flipped_bit", -1),
    )
    directory = SCRATCH / name
    expected = stream.write_case(directory, case["seed"], profiles, opts)
    return directory, expected


def run_case(binary, name, case, directory, expected):
    error = case.get("error", "")
    if error == "swap_without_shadow" or name == "swap_without_shadow":
        assert expected.error_code == stream.PROFILE
    elif error:
        assert expected.error_code == stream.FRAMING, "case does not reach its error"
    else:
        assert expected.error_code == 0
    args = [f"+case={directory}"]
    args += [f"+{key}={case[key]}" for key in RUN_KEYS if key in case]
    if case.get("restart") == "mask":
        # stop and start again between two words of a new mask
        roles = [t[0] for t in expected.tokens]
        points = [k for k in range(1, len(roles))
                  if roles[k] == stream.MASK and roles[k - 1] == stream.MASK]
        assert points, "case has no new mask"
        args.append(f"+restart_at={points[len(points) // 2]}")
    for key in ("restart", "reset"):
        if case.get(key) == "diagnosis_pass":
            # stop and start again, or reset, after the first pass of a diagnosis section
            points = later_pass_words(expected)
            assert points, "case has no second diagnosis pass"
            args.append(f"+{key}_at={points[len(points) // 2]}")
    sim.run(binary, args, seed=case["seed"])


def later_pass_words(expected):
    """Token positions of expect words past the first pass of a diagnosis pattern."""
    points = []
    record = -1
    words = 0
    for k, token in enumerate(expected.tokens):
        if token[0] == stream.HEADER:
            record += 1
            words = 0
        elif token[0] == stream.EXPECT:
            _, _, _, _, diagnose, _, _, chain_length, _, _ = expected.records[record]
            if diagnose and words > chain_length:
                points.append(k)
            words += 1
    return points


@pytest.mark.parametrize("name", sorted(CASES))
def test_decode_controller(binary, name):
    case = CASES[name]
    directory, expected = make_case(name, case)
    run_case(binary, name, case, directory, expected)


@pytest.mark.parametrize("bit", stream.RESERVED_BITS)
def test_reserved_bit_refused(binary, bit):
    """Every reserved header bit gives a framing error, with or without the diagnose bit and
    beside any test-point entry."""
    name = f"reserved_bit_{bit}"
    case = CASES["reserved_bits"]
    diagnose_at = [4] if bit % 2 else []
    entry = bit % 8
    directory, expected = make_case(name, case, reserved_bit=bit, diagnose_at=diagnose_at,
                                    tp_entry=entry)
    header = expected.tokens[expected.error_token][1]
    assert header >> 21 & 0x7F == 1 << (bit - 21)
    assert header >> 18 & 7 == entry
    assert header >> 17 & 1 == bit % 2
    run_case(binary, name, case, directory, expected)


@pytest.mark.parametrize("entry", range(8))
def test_tp_entry_in_record(binary, entry):
    """Header bits 20:18 are no error and reach the record's test-point entry unchanged."""
    name = f"tp_entry_{entry}"
    case = CASES["random_small"]
    directory, expected = make_case(name, case, tp_entry=entry)
    headers = [t[1] for t in expected.tokens if t[0] == stream.HEADER]
    assert headers and all(h >> 18 & 7 == entry and h >> 21 & 0x7F == 0 for h in headers)
    assert [r[9] for r in expected.records] == [entry] * len(headers)
    run_case(binary, name, case, directory, expected)


@pytest.mark.parametrize("bit", stream.TP_ENTRY_BITS)
def test_check_covers_tp_entry(binary, bit):
    """A test-point entry bit flipped after the check nibble was formed is a framing error."""
    name = f"flipped_entry_bit_{bit}"
    case = CASES["bad_check"]
    directory, expected = make_case(name, case, error="flipped_bit", flipped_bit=bit)
    header = expected.tokens[expected.error_token][1]
    assert stream.header_check(header & 0x0FFFFFFF) != header >> 28
    assert stream.header_check((header ^ 1 << bit) & 0x0FFFFFFF) == header >> 28
    run_case(binary, name, case, directory, expected)


def test_cases_carry_every_tp_entry():
    """The drawn test-point entries of the named cases take every value of the field."""
    entries = set()
    for name in ("random_small", "random_mixed_swaps", "diagnose_chains_1_16"):
        _, expected = make_case(name, CASES[name])
        entries.update(r[9] for r in expected.records)
    assert entries == set(range(8))


def expect_sections(expected):
    """Expect tokens after each header, with that pattern's record."""
    sections = []
    for token in expected.tokens:
        if token[0] == stream.HEADER:
            sections.append(0)
        elif token[0] == stream.EXPECT:
            sections[-1] += 1
    return list(zip(expected.records, sections))


def spec_expect_words(chain_count, chain_length, compare, diagnose):
    """L words per compare pattern, G x L with G = ceil(chain_count / 16) when diagnosed."""
    if not compare:
        return 0
    passes = (chain_count + 15) // 16 if diagnose else 1
    return passes * chain_length


DIAGNOSIS_CASES = sorted(n for n in CASES if n.startswith("diagnose"))


@pytest.mark.parametrize("name", DIAGNOSIS_CASES)
def test_diagnosis_case_sections(name):
    """The diagnosis cases hold G x L expect words after a diagnosis compare pattern."""
    _, expected = make_case(name, CASES[name])
    sections = expect_sections(expected)
    assert len(sections) == CASES[name]["patterns"]
    for record, words in sections:
        _, _, _, compare, diagnose, _, chain_count, chain_length, _, _ = record
        assert words == spec_expect_words(chain_count, chain_length, compare, diagnose)
    assert any(r[3] and r[4] for r, _ in sections)
    assert any(r[3] and not r[4] for r, _ in sections)


def test_diagnosis_geometries():
    """The diagnosis cases reach every chain count the feature needs, and 16,384 words."""
    counts = set()
    longest = 0
    for name in DIAGNOSIS_CASES:
        _, expected = make_case(name, CASES[name])
        for record, words in expect_sections(expected):
            if record[3] and record[4]:
                counts.add(record[6])
                longest = max(longest, words)
    assert {1, 16, 17, 200, 256} <= counts
    assert longest == 16384


def test_group_spans_patterns():
    """The long-group case really carries one group over many patterns."""
    _, expected = make_case("long_group_one_slice_patterns",
                            CASES["long_group_one_slice_patterns"])
    roles = [t[0] for t in expected.tokens]
    assert roles.count(stream.CONTINUE) >= 1000


def test_overrun_by_continuation():
    """The group-past-last case fails on a continuation, not on a Length codeword."""
    _, expected = make_case("group_past_last_by_continuation",
                            CASES["group_past_last_by_continuation"])
    assert expected.tokens[expected.error_token][0] == stream.CONTINUE


def failed_block_counts(tokens):
    """Block codewords of every failed cluster, in stream order."""
    counts = []
    for n, token in enumerate(tokens):
        if token[0] == stream.CELL and token[3] & stream.FAIL:
            blocks = 0
            while n + 1 + blocks < len(tokens) and tokens[n + 1 + blocks][0] == stream.BLOCK:
                blocks += 1
            counts.append(blocks)
    return counts


def test_last_position_blocks():
    """A failed last cluster at 193 and 65 chains carries one Block codeword."""
    _, expected = make_case("last_position_failed", CASES["last_position_failed"])
    assert 1 in failed_block_counts(expected.tokens)


def test_split_then_swap_reaches_swap():
    """A group split at a pattern boundary continues after a swapping header."""
    _, expected = make_case("split_group_then_swap", CASES["split_group_then_swap"])
    tokens = expected.tokens
    assert any(tokens[k][0] == stream.HEADER and (tokens[k][1] >> 14) & 1
               and tokens[k + 1][0] == stream.CONTINUE for k in range(len(tokens) - 1))


def test_dense_failed_clusters_span_rows():
    """Full-width failed clusters need more Block codewords than one row holds."""
    _, expected = make_case("literal_two_rows", CASES["literal_two_rows"])
    assert max(failed_block_counts(expected.tokens)) == 8
