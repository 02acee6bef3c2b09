"""Decode chain (window, decoder, profile tables, controller, queues, assembler) against the model."""

import json
import sys

import pytest

from dv import sim

ROOT = sim.ROOT
sys.path.insert(0, str(ROOT / "dv" / "unit" / "decode_chain"))

import chain_cases  # noqa: E402
import controller_stream as stream  # noqa: E402

SOURCES = [
    "rtl/lnl_pkg.sv",
    "rtl/lnl_session_if.sv",
    "rtl/lnl_word_if.sv",
    "rtl/lnl_window_if.sv",
    "rtl/lnl_dec_if.sv",
    "rtl/lnl_profile_if.sv",
    "rtl/lnl_profile_cfg_if.sv",
    "rtl/lnl_cmd_if.sv",
    "rtl/lnl_record_if.sv",
    "rtl/lnl_expect_if.sv",
    "rtl/lnl_slice_if.sv",
    "rtl/lnl_storage.sv",
    "rtl/lnl_fifo.sv",
    "rtl/fakeregfile_64x64.sv",
    "rtl/lnl_rf_storage.sv",
    "rtl/lnl_rf_fifo.sv",
    "rtl/lnl_bit_window.sv",
    "rtl/lnl_huffman_decoder.sv",
    "rtl/lnl_profile_tables.sv",
    "rtl/lnl_prpg.sv",
    "rtl/lnl_slice_assembler.sv",
    "rtl/lnl_decode_queues.sv",
    "rtl/lnl_decode_controller.sv",
    "rtl/lnl_decode_loop.sv",
    "rtl/lnl_command_former.sv",
    "rtl/chk/lnl_bit_window_chk.sv",
    "rtl/chk/lnl_huffman_decoder_chk.sv",
    "rtl/chk/lnl_huffman_decoder_bind.sv",
    "rtl/chk/lnl_profile_tables_chk.sv",
    "rtl/chk/lnl_prpg_chk.sv",
    "rtl/chk/lnl_slice_assembler_chk.sv",
    "rtl/chk/lnl_decode_queues_chk.sv",
    "rtl/chk/lnl_rf_fifo_chk.sv",
    "rtl/chk/lnl_decode_controller_chk.sv",
    "rtl/chk/lnl_decode_queues_formal_chk.sv",
    "rtl/chk/lnl_slice_assembler_formal_chk.sv",
    "dv/unit/common/lnl_unit_decode_queues.sv",
    "dv/unit/decode_chain/tb_decode_chain.sv",
]

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "decode_chain.json").read_text())
SCRATCH = sim.BUILD_ROOT / "decode" / "chain"
RUN_KEYS = ("word_pct", "take_pct", "rec_pop", "exp_pop", "reset_at")


# Longest code of the loop block in its reduced layout run
REDUCED_CODE_BITS = 7
ROLES = {"cell": stream.CELL, "length": stream.LENGTH, "block": stream.BLOCK}

# Stream word width and lanes of each loop block: the tester's, and the
# in-field block's single 64-bit lane
TESTER_WORDS = (16, 4)
INFIELD_WORDS = (64, 1)


@pytest.fixture(scope="module")
def binary():
    return sim.build("decode_chain", "tb_decode_chain", [str(ROOT / s) for s in SOURCES])


@pytest.fixture(scope="module")
def binary_reduced():
    return sim.build(f"decode_chain_code{REDUCED_CODE_BITS}", "tb_decode_chain",
                     [str(ROOT / s) for s in SOURCES],
                     extra=[f"-GCODE_BITS={REDUCED_CODE_BITS}"])


@pytest.fixture(scope="module")
def binary_infield_reduced():
    word_w, lanes = INFIELD_WORDS
    return sim.build(f"decode_chain_w{word_w}_code{REDUCED_CODE_BITS}", "tb_decode_chain",
                     [str(ROOT / s) for s in SOURCES],
                     extra=[f"-GCODE_BITS={REDUCED_CODE_BITS}", f"-GWORD_W={word_w}",
                            f"-GWORD_LANES={lanes}"])


def run_case(binary, directory, case, timed=True, commands=False):
    """Cases with their own takers or a reset run free, the others on the predicted schedule.

    The predicted schedule is the tester ingress's, so a bench with other
    stream words runs every case free. Crafted cases also check the hold and
    block mask of every command at the FIFO head.
    """
    args = [f"+case={directory}"]
    if commands:
        args.append("+commands")
    args += [f"+{key}={case[key]}" for key in RUN_KEYS if key in case]
    if timed and not any(key in case for key in RUN_KEYS) and "error" not in case:
        args.append("+timed")
    return sim.run(binary, args, seed=case["seed"])


def model_case(name, case, word_bits=TESTER_WORDS[0]):
    directory = SCRATCH / name
    summary = chain_cases.model_case(
        directory, case["seed"], case["chains"], case["length"], case["patterns"],
        lbist=case.get("lbist", 0), swap=case.get("swap", False),
        fail_last=case.get("fail_last", False), compare=case.get("compare", False),
        code_bits=case.get("code_bits"), dense_fail=case.get("dense_fail"), word_bits=word_bits)
    return directory, summary


def crafted_case(name, case, word_bits=TESTER_WORDS[0]):
    opts = stream.Options(
        patterns=case["patterns"],
        fail_rate=case.get("fail_rate", 0.3),
        compare_rate=case.get("compare_rate", 0.3),
        error=case.get("error", ""),
        first_log2=case.get("first_log2", -1),
        swap_at=tuple(case.get("swap_at", ())),
        swap_ready=True,
        swap_rearm=False,
        last_pos_fail=case.get("last_pos_fail", False),
        exact_end=case.get("exact_end", False),
    )
    directory = SCRATCH / name
    codes = tuple(case.get("codes", ("flat", "flat")))
    result = chain_cases.crafted_case(directory, case["seed"], case["chains"], case["length"],
                                      opts, codes=codes, last_cell=case.get("last_cell", False),
                                      word_bits=word_bits, hold_cells=case.get("hold_cells", 0.0),
                                      hold_block=case.get("hold_block", 0))
    return directory, result


@pytest.mark.parametrize("name", sorted(CASES["model"]))
def test_model_stream(binary, name):
    case = CASES["model"][name]
    directory, summary = model_case(name, case)
    assert summary["codewords"] > 0
    run_case(binary, directory, case)


@pytest.mark.parametrize("name", sorted(chain_cases.named_chain_cases()))
def test_named_model_case(binary, name):
    """The reference model's own named chain cases, on the predicted schedule."""
    directory = SCRATCH / name
    summary = chain_cases.named_case(directory, name)
    assert summary["codewords"] > 0
    run_case(binary, directory, {"seed": summary["seed"]})


@pytest.mark.parametrize("count", sorted(CASES["last_cluster_width"], key=int))
def test_last_cluster_width(binary, count):
    """Failed clusters in the last slice position at chain counts around multiples of 64."""
    case = {"seed": CASES["last_cluster_width"][count], "chains": int(count), "length": 16,
            "patterns": 4, "fail_last": True}
    directory, summary = model_case(f"last_cluster_width_{count}", case)
    assert summary["codeword_counts"]["failed_cluster"] > 0
    run_case(binary, directory, case)


@pytest.mark.parametrize("name", sorted(CASES["crafted"]))
def test_crafted_stream(binary, name):
    case = CASES["crafted"][name]
    directory, (expected, ser, decoded) = crafted_case(name, case)
    tokens = expected.tokens
    roles = [t[0] for t in tokens]
    if "error" in case:
        wanted = stream.PROFILE if case["error"] == "profile" else stream.FRAMING
        assert expected.error_code == wanted, "case does not reach its error"
    else:
        assert expected.error_code == 0 and decoded is not None
    if name == "group_crosses_slice_and_pattern":
        assert roles.count(stream.CONTINUE) > 0
    if name == "group_4096_one_slice_patterns":
        assert roles.count(stream.CONTINUE) >= 1000
    if name == "swap_codeword_in_swap_cycle":
        # A Cell codeword follows the swap header and is predicted in the very
        # next cycle, so its bits sit in the window while the banks swap
        cycles = [int(line, 16) for line in (directory / "actions.txt").read_text().split()]
        swaps = [k for k, t in enumerate(tokens) if t[0] == stream.HEADER and (t[1] >> 14) & 1]
        assert swaps and all(roles[k + 1] == stream.CELL and cycles[k + 1] == cycles[k] + 1
                             for k in swaps)
    if name.startswith("exact_end") or name.startswith("short_fail_after_group"):
        # every pattern ends on its own last codeword, never with a carried group
        assert stream.CONTINUE not in roles
        ends = [k - 1 for k in range(1, len(roles)) if roles[k] == stream.HEADER]
        assert ends and all(roles[k] in (stream.LENGTH, stream.BLOCK) for k in ends)
    if name == "short_fail_after_group_200":
        assert any(roles[k] == stream.LENGTH and roles[k + 1] == stream.CELL
                   and tokens[k + 1][3] & stream.FAIL and roles[k + 2] == stream.BLOCK
                   and tokens[k + 2][5] == 1 for k in range(len(roles) - 2))
    if name == "split_group_then_swap":
        after_header = [r for r in roles if r != stream.MASK]
        swaps = [t for t in tokens if t[0] == stream.HEADER]
        headers = [k for k, r in enumerate(after_header) if r == stream.HEADER]
        assert any((swaps[n][1] >> 14) & 1 and after_header[k + 1] == stream.CONTINUE
                   for n, k in enumerate(headers))
    if name == "last_cell_inverted":
        assert any(t[0] == stream.CELL and t[2] == 31 for t in tokens)
    if name == "raw_blocks_straddling_words":
        assert any(p // 16 != (p + 7) // 16 for p in ser.raw_block_positions)
    run_case(binary, directory, case, commands=True)


def longest_code(len_count):
    return max(length for length, count in enumerate(len_count) if count)


# Benches of the reduced-length cases: the tester's loop block at the reduced
# length and at full size, and the in-field block's geometry at the reduced length
SIZES = {
    "reduced": ("binary_reduced", TESTER_WORDS),
    "full": ("binary", TESTER_WORDS),
    "infield_reduced": ("binary_infield_reduced", INFIELD_WORDS),
}


@pytest.mark.parametrize("size", SIZES)
@pytest.mark.parametrize("name", sorted(CASES["reduced_code"]))
def test_reduced_code_length(request, name, size):
    """Codes of at most 7 bits through the loop block at the layout's reduced size and at full size.

    Crafted cases take fixed codes, the longest of them exactly 7 bits, and
    encoder cases take the model's own codes, each limited to exactly 7 bits.
    The tester's geometry runs on the predicted schedule. The in-field
    geometry runs free with random takers, so its slices, records, expect
    words, codeword counts and errors are checked but not its cycles.
    """
    fixture, (word_w, _) = SIZES[size]
    binary = request.getfixturevalue(fixture)
    case = CASES["reduced_code"][name]
    if "codes" in case:
        assert max(longest_code(chain_cases.CODES[code]) for code in case["codes"]) \
            == REDUCED_CODE_BITS
        directory, (expected, ser, decoded) = crafted_case(f"{name}_{size}", case, word_w)
        if "error" in case:
            assert expected.error_code == stream.FRAMING, "case does not reach its error"
        else:
            assert expected.error_code == 0 and decoded is not None
        if "invalid_role" in case:
            assert [t[2] for t in expected.tokens if t[0] == stream.INVALID] == \
                [ROLES[case["invalid_role"]]]
        straddling = sum(p // word_w != (p + 7) // word_w for p in ser.raw_block_positions)
        assert straddling >= case.get("straddling_raw_blocks", {}).get(str(word_w), 0)
    else:
        directory, summary = model_case(f"{name}_{size}", {**case, "code_bits": REDUCED_CODE_BITS},
                                        word_w)
        assert [longest_code(p["len_count"]) for p in summary["profiles"]] == \
            [REDUCED_CODE_BITS] * len(summary["profiles"])
    if "rows" in case:
        shapes = json.loads((directory / "row_shapes.json").read_text())
        assert all(shapes.get(row, 0) > 0 for row in case["rows"]), shapes
    run_case(binary, directory, case, timed=word_w == TESTER_WORDS[0], commands="codes" in case)


def read_commands(directory):
    lines = (directory / "commands.txt").read_text().split("\n")
    return [tuple(int(v, 16) for v in line.split()) for line in lines[1:] if line]


@pytest.mark.parametrize("name", sorted(CASES["hold"]))
def test_hold_stream(binary, name):
    """Hold groups, their continuations and hold blocks, commands and slices on the schedule.

    Each case must reach what it is named for: a held group continued into the
    next pattern, hold blocks in failed clusters of each listed block count,
    and a hold block beside a raw block in one cluster.
    """
    case = CASES["hold"][name]
    directory, (expected, _, decoded) = crafted_case(name, case)
    assert expected.error_code == 0 and decoded is not None
    commands = read_commands(directory)
    kinds = [c[0] for c in commands]
    assert kinds == [c[0] for c in expected.cmds]
    if case.get("hold_cells", 0) > 0:
        groups = [c for c in commands if c[0] == stream.KIND_GROUP]
        assert any(c[1] for c in groups) and not all(c[1] for c in groups)
    if case.get("continued"):
        roles = [t[0] for t in expected.tokens if t[3] & stream.COMMAND]
        assert any(role == stream.CONTINUE and c[1] for role, c in zip(roles, commands))
    literals = [c for c in commands if c[0] == stream.KIND_LITERAL]
    clusters = chain_cases.failed_clusters(expected.tokens)
    assert len(clusters) == len(literals)
    if case.get("hold_block"):
        held = {len(blocks) for (_, blocks), c in zip(clusters, literals) if c[2]}
        assert set(case["held_block_counts"]) <= held, held
        assert any(c[2] and any(raw for _, raw in blocks)
                   for (_, blocks), c in zip(clusters, literals))
    else:
        assert all(c[2] == 0 for c in literals)
    run_case(binary, directory, case, commands=True)
