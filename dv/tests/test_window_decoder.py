"""Bit window and Huffman decoder against a Python model of the canonical code.

Each case draws a canonical code and an operation list on a fixed seed, writes
the derived tables, the stream words and the expected decisions under build/,
and runs the unit testbench, which checks every cycle.
"""

import random

import pytest

from dv import sim

CODE_BITS = 16
INDEX_MOD = 32
OP_CODE, OP_BLOCK, OP_RAW32, OP_RAW64 = 1, 2, 3, 4
BLOCK_BITS = 8

SOURCES = [
    "rtl/lnl_pkg.sv",
    "rtl/lnl_session_if.sv",
    "rtl/lnl_word_if.sv",
    "rtl/lnl_window_if.sv",
    "rtl/lnl_dec_if.sv",
    "rtl/lnl_profile_if.sv",
    "rtl/lnl_bit_window.sv",
    "rtl/lnl_huffman_decoder.sv",
    "rtl/chk/lnl_bit_window_chk.sv",
    "rtl/chk/lnl_huffman_decoder_chk.sv",
    "dv/unit/window_decoder/lnl_window_decoder_tb.sv",
]

WORK = sim.ROOT / "build" / "ingress"


def build_tb(word_w):
    return sim.build(f"ingress_window_decoder_w{word_w}", "lnl_window_decoder_tb",
                     [str(sim.ROOT / s) for s in SOURCES],
                     extra=["--timescale", "1ns/1ps", f"-GWORD_W={word_w}"])


@pytest.fixture(scope="module")
def tb16():
    return build_tb(16)


@pytest.fixture(scope="module")
def tb64():
    return build_tb(64)


# Canonical code model

def random_lengths(rng, symbols, complete, deep):
    """Codeword lengths of a random prefix code, grown by splitting leaves."""
    leaves = [0]
    target = symbols if complete else symbols + rng.randint(1, 3)
    while len(leaves) < target:
        open_leaves = [i for i, d in enumerate(leaves) if d < CODE_BITS]
        if rng.random() < deep:
            pick = max(open_leaves, key=lambda i: leaves[i])
        else:
            pick = rng.choice(open_leaves)
        depth = leaves.pop(pick)
        leaves += [depth + 1, depth + 1]
    if not complete:
        rng.shuffle(leaves)
        leaves = leaves[:symbols]
    return sorted(leaves)


class CanonicalCode:
    """The code as the specification defines it from the length counts."""

    def __init__(self, lengths):
        self.len_count = [0] * (CODE_BITS + 1)
        for length in lengths:
            self.len_count[length] += 1
        self.symbols = len(lengths)
        self.first = [0] * (CODE_BITS + 1)
        self.base = [0] * (CODE_BITS + 1)
        code = 0
        below = 0
        for length in range(1, CODE_BITS + 1):
            self.first[length] = code
            self.base[length] = below
            code = (self.first[length] + self.len_count[length]) * 2
            below += self.len_count[length]
        self.limit = [(self.first[l] + self.len_count[l]) << (CODE_BITS - l)
                      for l in range(1, CODE_BITS + 1)]
        self.delta = [(self.base[l] - self.first[l]) % INDEX_MOD for l in range(1, CODE_BITS + 1)]

    def codeword(self, index):
        for length in range(1, CODE_BITS + 1):
            if self.base[length] <= index < self.base[length] + self.len_count[length]:
                return length, self.first[length] + index - self.base[length]
        raise ValueError(index)

    def matches(self, w):
        return any(w < limit for limit in self.limit)

    def left_justified(self, index):
        length, value = self.codeword(index)
        shift = CODE_BITS - length
        return value << shift, ((1 << length) - 1) << shift, length


def bits_msb_first(value, length):
    return [(value >> (length - 1 - i)) & 1 for i in range(length)]


def field(bits):
    return sum(b << i for i, b in enumerate(bits))


# Case generation

def make_case(name, seed, word_w=16, ops=600, symbols=None, complete=None, deep=0.3,
              weights=(50, 30, 10, 10), fail_block_share=0.3, invalid_share=0.0, gap=30,
              stall=30, restart=None):
    rng = random.Random(seed)
    if symbols is None:
        symbols = rng.randint(2, 32)
    if complete is None:
        complete = rng.random() < 0.5
    if invalid_share > 0:
        complete = False
    code = CanonicalCode(random_lengths(rng, symbols, complete, deep))
    fail_cluster = rng.randrange(code.symbols)
    fail_block = rng.randrange(code.symbols)
    max_limit = code.limit[-1]
    assert max_limit <= 1 << CODE_BITS
    if invalid_share > 0:
        assert max_limit < 1 << CODE_BITS, "incomplete code expected"

    stream = []
    entries = []

    def entry(op, need, consume, index=0, raw=0, raw_block=0, invalid=0, fc=0, fb=0, straddle=0):
        entries.append((raw | raw_block << 64 | index << 72 | need << 80 | consume << 88
                        | op << 96 | invalid << 100 | fc << 101 | fb << 102 | straddle << 103))

    def crosses(start, end):
        return start // word_w != (end - 1) // word_w

    for _ in range(ops):
        roll = rng.random()
        if roll < invalid_share:
            w = rng.randrange(max_limit, 1 << CODE_BITS)
            reveal = next(c for c in range(CODE_BITS + 1)
                          if not code.matches((w >> (CODE_BITS - c)) << (CODE_BITS - c)))
            entry(rng.choice([OP_CODE, OP_BLOCK]), reveal, 0, invalid=1)
            tail = [rng.getrandbits(1) for _ in range(16)]
            bits = bits_msb_first(w, CODE_BITS) + tail
            entry(OP_RAW32, 32, 32, raw=field(bits), straddle=int(crosses(len(stream), len(stream) + 32)))
            stream += bits
            continue
        op = rng.choices([OP_CODE, OP_BLOCK, OP_RAW32, OP_RAW64], weights=weights)[0]
        if op in (OP_RAW32, OP_RAW64):
            width = 32 if op == OP_RAW32 else 64
            bits = [rng.getrandbits(1) for _ in range(width)]
            entry(op, width, width, raw=field(bits),
                  straddle=int(crosses(len(stream), len(stream) + width)))
            stream += bits
            continue
        if op == OP_BLOCK and rng.random() < fail_block_share:
            index = fail_block
        else:
            index = rng.randrange(code.symbols)
        length, value = code.codeword(index)
        bits = bits_msb_first(value, length)
        fb = int(op == OP_BLOCK and index == fail_block)
        fc = int(index == fail_cluster)
        if fb:
            raw = [rng.getrandbits(1) for _ in range(BLOCK_BITS)]
            start = len(stream) + length
            entry(op, length + BLOCK_BITS, length + BLOCK_BITS, index=index, raw_block=field(raw),
                  fc=fc, fb=1, straddle=int(crosses(start, start + BLOCK_BITS)))
            bits += raw
        else:
            entry(op, length, length, index=index, fc=fc)
        stream += bits

    # Pad the stream to whole words plus some trailing junk
    while len(stream) % word_w or len(stream) < 1:
        stream.append(rng.getrandbits(1))
    stream += [rng.getrandbits(1) for _ in range(2 * word_w)]
    words = [field(stream[i:i + word_w]) for i in range(0, len(stream), word_w)]

    folder = WORK / name
    folder.mkdir(parents=True, exist_ok=True)
    fc_code, fc_mask, fc_len = code.left_justified(fail_cluster)
    fb_code, fb_mask, fb_len = code.left_justified(fail_block)
    table = code.limit + code.delta + [fc_code, fc_mask, fc_len, fb_code, fb_mask, fb_len]
    (folder / "tables.hex").write_text("".join(f"{v:08x}\n" for v in table))
    (folder / "stream.hex").write_text("".join(f"{v:0{word_w // 4}x}\n" for v in words))
    (folder / "ops.hex").write_text("".join(f"{v:032x}\n" for v in entries))
    args = [f"+tables={folder / 'tables.hex'}", f"+stream={folder / 'stream.hex'}",
            f"+ops={folder / 'ops.hex'}", f"+words={len(words)}", f"+op_count={len(entries)}",
            f"+gap={gap}", f"+stall={stall}", f"+seed={seed}"]
    if restart is not None:
        at, kind = restart
        args.append(f"+restart_at={at}")
        if kind == "reset":
            args.append("+restart_reset")
    stats = {
        "straddled_blocks": sum(1 for e in entries if e >> 102 & 1 and e >> 103 & 1),
        "invalid": sum(1 for e in entries if e >> 100 & 1),
        "straddled_raw": sum(1 for e in entries if (e >> 96 & 7) in (OP_RAW32, OP_RAW64)
                             and e >> 103 & 1),
        "max_len": max(l for l in range(1, CODE_BITS + 1) if code.len_count[l]),
    }
    return args, stats


def run_case(binary, args, seed):
    out = sim.run(binary, args, seed=seed)
    cover = {}
    for line in out.splitlines():
        if line.startswith("COVER"):
            cover.update(dict(item.split("=") for item in line.split()[1:]))
    assert cover, out[-2000:]
    return {k: int(v) for k, v in cover.items()}


# Tests

@pytest.mark.parametrize("seed", [11, 12, 13, 14, 15, 16])
def test_random_codes(tb16, seed):
    args, _ = make_case(f"random_{seed}", seed)
    cover = run_case(tb16, args, seed)
    assert cover["go_low"] > 0 and cover["ready_low"] > 0


@pytest.mark.parametrize("seed", [21, 22])
def test_random_codes_wide_words(tb64, seed):
    args, _ = make_case(f"wide_{seed}", seed, word_w=64)
    run_case(tb64, args, seed)


def test_full_rate_no_gaps(tb16):
    args, _ = make_case("full_rate", 31, gap=0, stall=0)
    cover = run_case(tb16, args, 31)
    assert cover["takes"] == 600


def test_raw_block_straddles_words(tb16):
    args, stats = make_case("raw_block_straddle", 41, weights=(10, 90, 0, 0),
                            fail_block_share=0.7, ops=1500)
    assert stats["straddled_blocks"] > 50
    cover = run_case(tb16, args, 41)
    assert cover["straddled_blocks"] == stats["straddled_blocks"]


def test_raw_block_straddles_wide_words(tb64):
    args, stats = make_case("raw_block_straddle_wide", 42, word_w=64, weights=(10, 90, 0, 0),
                            fail_block_share=0.7, ops=1500)
    assert stats["straddled_blocks"] > 10
    cover = run_case(tb64, args, 42)
    assert cover["straddled_blocks"] == stats["straddled_blocks"]


def test_raw_reads_straddle_words(tb16):
    args, stats = make_case("raw_straddle", 43, weights=(40, 0, 30, 30))
    assert stats["straddled_raw"] > 50
    cover = run_case(tb16, args, 43)
    assert cover["straddled_raw"] == stats["straddled_raw"]


@pytest.mark.parametrize("seed", [51, 52, 53])
def test_invalid_codewords_of_incomplete_code(tb16, seed):
    args, stats = make_case(f"invalid_{seed}", seed, invalid_share=0.15)
    assert stats["invalid"] > 20
    cover = run_case(tb16, args, seed)
    assert cover["invalid"] == stats["invalid"]


def test_codeword_taken_when_last_bit_arrives(tb16):
    # Sparse words and a controller that always asks, so most operations wait
    # for the word carrying their last bit
    args, stats = make_case("last_bit", 61, deep=0.9, gap=90, stall=0,
                            weights=(40, 40, 10, 10), fail_block_share=0.5)
    assert stats["max_len"] >= 10
    cover = run_case(tb16, args, 61)
    assert cover["waited_takes"] > 100


def test_longest_codes(tb16):
    args, stats = make_case("longest", 62, symbols=32, deep=1.0, complete=False)
    assert stats["max_len"] == CODE_BITS
    run_case(tb16, args, 62)


def test_single_codeword(tb16):
    args, _ = make_case("single", 63, symbols=1, complete=False)
    run_case(tb16, args, 63)


def test_session_start_clears_window(tb16):
    args, _ = make_case("restart_start", 71, restart=(300, "start"))
    cover = run_case(tb16, args, 71)
    assert cover["first_intake"] == 2


def test_reset_mid_stream(tb16):
    args, _ = make_case("restart_reset", 72, restart=(250, "reset"))
    cover = run_case(tb16, args, 72)
    assert cover["first_intake"] == 2
