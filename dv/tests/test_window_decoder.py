"""Bit window and row decoder against a cycle model of the decode row.

Each case draws two canonical codes and a stream of raw fields and steps on a
fixed seed. A small controller model walks the stream cycle by cycle, and the
row rule of the specification gives the decoder's outcome, so every cycle's
inputs and expected outputs go to a vector file that the unit testbench
replays and checks.
"""

import json
import random

import pytest

from dv import sim
from dv.model.lnl_model.code import CanonicalCode

CODE_BITS = 16
# Longest code of the loop block's layout runs
REDUCED_CODE_BITS = 7
VIEW_BITS = 64
WINDOW_BITS = 128
BLOCK_BITS = 8
ROW_BLOCKS = 4
SLOTS = 5
INDEX_MOD = 32

OP_NONE, OP_STEP, OP_RAW32, OP_RAW64 = 0, 1, 2, 3
MODE_CELL, MODE_LENGTH, MODE_BLOCK = 0, 1, 2
CTL_RESET, CTL_START, CTL_BANK, CTL_LOAD, CTL_JUNK, CTL_HOLD = 1, 2, 4, 8, 16, 32
CHECK_LOG2, CHECK_RAW, CHECK_COUNT = 1, 2, 4

REDUCED_CASES = json.loads(
    (sim.ROOT / "dv" / "tests" / "cases" / "window_decoder_reduced_code.json").read_text())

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
    "rtl/chk/lnl_bit_window_formal_chk.sv",
    "rtl/chk/lnl_huffman_decoder_formal_chk.sv",
    "dv/unit/window_decoder/lnl_window_decoder_tb.sv",
]


def build_tb(word_w, lanes, code_bits=CODE_BITS):
    name = f"window_decoder_w{word_w}"
    extra = ["--timescale", "1ns/1ps", f"-GWORD_W={word_w}", f"-GWORD_LANES={lanes}"]
    if code_bits != CODE_BITS:
        name += f"_code{code_bits}"
        extra.append(f"-GCODE_BITS={code_bits}")
    return sim.build(name, "lnl_window_decoder_tb", [str(sim.ROOT / s) for s in SOURCES],
                     extra=extra)


@pytest.fixture(scope="module")
def tb16():
    return build_tb(16, 4)


@pytest.fixture(scope="module")
def tb64():
    return build_tb(64, 1)


@pytest.fixture(scope="module")
def tb64_reduced():
    return build_tb(64, 1, REDUCED_CODE_BITS)


def field(bits):
    return sum(b << i for i, b in enumerate(bits))


# Codes

def random_lengths(rng, symbols, complete, deep, code_bits=CODE_BITS):
    """Codeword lengths of a random prefix code of at most code_bits, grown by splitting leaves."""
    leaves = [0]
    target = symbols if complete else symbols + rng.randint(1, 3)
    while len(leaves) < target:
        open_leaves = [i for i, d in enumerate(leaves) if d < code_bits]
        if rng.random() < deep:
            pick = max(open_leaves, key=lambda i: leaves[i])
        else:
            pick = rng.choice(open_leaves)
        depth = leaves.pop(pick)
        leaves += [depth + 1, depth + 1]
    if not complete:
        rng.shuffle(leaves)
        leaves = leaves[:symbols]
    return sorted(max(1, d) for d in leaves)


class Profile:
    """A code with its fail indices and group lengths."""

    def __init__(self, rng, symbols, complete, deep, code_bits=CODE_BITS):
        len_count = [0] * (CODE_BITS + 1)
        for length in random_lengths(rng, symbols, complete, deep, code_bits):
            len_count[length] += 1
        self.code = CanonicalCode(len_count)
        self.symbols = self.code.symbols
        self.complete = self.code.limit[CODE_BITS] == 1 << CODE_BITS
        self.fail_cluster = rng.randrange(self.symbols)
        self.fail_block = rng.randrange(self.symbols)
        self.log2_len = [rng.randrange(13) for _ in range(INDEX_MOD)]

    @property
    def longest(self):
        return max(l for l in range(1, CODE_BITS + 1) if self.code.len_count[l])

    def bits(self, index):
        value, length = self.code.codeword(index)
        return [(value >> (length - 1 - i)) & 1 for i in range(length)]

    def decode(self, bits):
        """(index, length) of the codeword at the front of a bit list, or None.

        Bits past the end of the list read as zero.
        """
        w = sum(b << (CODE_BITS - 1 - i) for i, b in enumerate(bits[:CODE_BITS]))
        return self.code.decode(w)

    def invalid_bits(self, rng):
        w = rng.randrange(self.code.limit[CODE_BITS], 1 << CODE_BITS)
        return [(w >> (CODE_BITS - 1 - i)) & 1 for i in range(CODE_BITS)]

    def table_words(self):
        first, base, limit = self.code.first, self.code.base, self.code.limit
        words = [limit[l] for l in range(1, CODE_BITS + 1)]
        words += [(base[l] - first[l]) % INDEX_MOD for l in range(1, CODE_BITS + 1)]
        for index in (self.fail_cluster, self.fail_block):
            value, length = self.code.codeword(index)
            shift = CODE_BITS - length
            words += [value << shift, ((1 << length) - 1) << shift, length]
        words += self.log2_len
        words += [self.code.len_count[l] for l in range(1, CODE_BITS + 1)]
        return words + [self.fail_cluster, self.fail_block]


# Row rule of the specification (Decoder actions)

def decode_row(view, profile, mode, blocks_left, room):
    """Slots taken, invalid flag, completion and why the row stopped.

    view holds the V valid bits at the window front.
    """
    slots = []
    offset = 0
    state = mode
    blocks = blocks_left
    row_blocks = 0
    for _ in range(SLOTS):
        if state == MODE_BLOCK and row_blocks == ROW_BLOCKS:
            return slots, False, False, "cap"
        completes = state == MODE_LENGTH or (state == MODE_BLOCK and blocks == 1)
        if completes and not room:
            return slots, False, False, "room"
        decoded = profile.decode(view[offset:offset + CODE_BITS])
        if decoded is None:
            return slots, True, False, "invalid"
        index, length = decoded
        fail_block = state == MODE_BLOCK and index == profile.fail_block
        end = offset + length + (BLOCK_BITS if fail_block else 0)
        if end > len(view):
            return slots, False, False, "edge"
        slots.append({"index": index, "offset": offset, "end": end, "mode": state,
                      "fail_block": fail_block,
                      "raw": field(view[offset + length:end]) if fail_block else 0})
        offset = end
        if state == MODE_CELL:
            if index == profile.fail_cluster:
                state = MODE_BLOCK
                blocks = blocks_left
            else:
                state = MODE_LENGTH
        elif state == MODE_LENGTH:
            return slots, False, True, "complete"
        else:
            blocks -= 1
            row_blocks += 1
            if blocks == 0:
                return slots, False, True, "complete"
    return slots, False, False, "cap"


# Stream items

class Step:
    """A group (Cell, Length) or a failed cluster (Cell, then b Blocks)."""

    def __init__(self, failed, codes, blocks, next_blocks):
        self.failed = failed
        self.codes = codes
        self.blocks = blocks
        self.next_blocks = next_blocks
        self.start = 0


def make_items(rng, profile, count, fail_share, raw_share, invalid_share):
    items = []
    cells = [i for i in range(profile.symbols) if i != profile.fail_cluster]
    for _ in range(count):
        if rng.random() < raw_share or not cells:
            width = rng.choice([32, 64])
            items.append(["raw", width, [rng.getrandbits(1) for _ in range(width)]])
            continue
        failed = rng.random() < fail_share
        blocks = rng.randint(1, 8)
        if failed:
            codes = [profile.bits(profile.fail_cluster)]
            for _ in range(blocks):
                index = profile.fail_block if rng.random() < 0.4 else rng.randrange(profile.symbols)
                raw = [rng.getrandbits(1) for _ in range(BLOCK_BITS)]
                codes.append(profile.bits(index) + (raw if index == profile.fail_block else []))
        else:
            codes = [profile.bits(rng.choice(cells)),
                     profile.bits(rng.randrange(profile.symbols))]
        broken = invalid_share and rng.random() < invalid_share
        if broken:
            codes = codes[:rng.randrange(len(codes))] + [profile.invalid_bits(rng)]
        items.append(["step", Step(failed, codes, blocks, blocks if failed else rng.randint(1, 8))])
        if broken:
            # After the framing error the bad bits are read away as a raw field
            items.append(["raw", 32, [rng.getrandbits(1) for _ in range(32 - CODE_BITS)]])
    return items


def lay_out(items):
    bits = []
    for item in items:
        if item[0] == "step":
            item[1].start = len(bits)
            for code in item[1].codes:
                bits += code
        else:
            bits += item[2]
    return bits


class Case:
    """Stream, stimulus and expected outputs of one testbench run."""

    def __init__(self, name, seed, word_w=16, lanes=4, count=400, symbols=None, complete=None,
                 deep=0.3, fail_share=0.4, raw_share=0.1, invalid_share=0.0, go_low=0.1,
                 room_low=0.1, none_share=0.03, supply=(0, 4), swaps=0, restart=None,
                 junk_in_reset=False, hold_share=0.0, code_bits=CODE_BITS):
        self.name = name
        self.rng = rng = random.Random(seed)
        self.word_w = word_w
        self.lanes = lanes
        self.go_low = go_low
        self.room_low = room_low
        self.none_share = none_share
        self.supply = supply
        self.restart = restart
        self.junk_in_reset = junk_in_reset
        self.hold_share = hold_share
        if invalid_share:
            complete = False
        elif complete is None:
            complete = rng.random() < 0.5
        self.profiles = [Profile(rng, symbols or rng.randint(2, 32), complete, deep, code_bits)
                         for _ in range(2)]
        self.stats = {}

        # One segment per session start; header items with the swap bit flip the bank
        self.segments = []
        for _ in range(2 if restart else 1):
            items = []
            for chunk in range(swaps + 1):
                if chunk:
                    items.append(["swap", 32, [rng.getrandbits(1) for _ in range(32)]])
                items += make_items(rng, self.profiles[chunk % 2], max(8, count // (swaps + 1)),
                                    fail_share, raw_share, invalid_share)
            self.segments.append(items)
        self.words = []
        self.vectors = []
        self.build_stream()
        self.simulate()

    def bump(self, key, by=1):
        self.stats[key] = self.stats.get(key, 0) + by

    def build_stream(self):
        rng = self.rng
        bits = []
        self.starts = []
        for items in self.segments:
            self.starts.append(len(bits))
            segment = lay_out(items)
            for item in items:
                if item[0] == "step":
                    item[1].start += len(bits)
            bits += segment
            while len(bits) % self.word_w:
                bits.append(rng.getrandbits(1))
            bits += [rng.getrandbits(1) for _ in range(2 * self.word_w)]
        self.starts.append(len(bits))
        self.stream = bits
        self.words = [field(bits[i:i + self.word_w]) for i in range(0, len(bits), self.word_w)]

    def request(self, item, sub):
        """Controller request for the current item: op, mode, blocks_left, go, room."""
        rng = self.rng
        room = int(rng.random() >= self.room_low)
        go = int(rng.random() >= self.go_low)
        mode = rng.randrange(3)
        blocks_left = rng.randint(1, 8)
        if item is None or rng.random() < self.none_share:
            return OP_NONE, mode, blocks_left, go if item else 0, room
        if item[0] != "step":
            return (OP_RAW32 if item[1] == 32 else OP_RAW64), mode, blocks_left, go, room
        step = item[1]
        if sub == 0:
            return OP_STEP, MODE_CELL, step.next_blocks, go, room
        if not step.failed:
            return OP_STEP, MODE_LENGTH, rng.randint(0, 8), go, room
        return OP_STEP, MODE_BLOCK, step.blocks - (sub - 1), go, room

    def simulate(self):
        rng = self.rng
        word_w = self.word_w
        segment = 0
        items = self.segments[0]
        item_ptr = 0
        sub = 0
        bank = 0
        src = 0
        src_end = self.starts[1] // word_w
        front = 0
        window = []
        count_known = False
        reset_left = 4 if self.junk_in_reset else 2

        while True:
            ctl = CTL_RESET if reset_left else 0
            load = 0
            if not reset_left and item_ptr == len(items):
                if segment + 1 == len(self.segments):
                    break
                segment += 1
                items = self.segments[segment]
                item_ptr = 0
                sub = 0
                ctl |= CTL_LOAD | (CTL_RESET if self.restart == "reset" else CTL_START)
                reset_left = 3 if self.restart == "reset" else 0
                load = self.starts[segment] // word_w
            if bank:
                ctl |= CTL_BANK
            quiet = bool(ctl & (CTL_RESET | CTL_START))
            junk = self.junk_in_reset and bool(ctl & CTL_RESET)
            if junk:
                ctl |= CTL_JUNK
            # A held decode error: the controller asks for nothing and the
            # window offers no room
            held = not quiet and self.hold_share and rng.random() < self.hold_share
            if held:
                ctl |= CTL_HOLD
            item = None if quiet else items[item_ptr]
            profile = self.profiles[bank]

            room_words = 0 if quiet or held else min(self.lanes,
                                                     (WINDOW_BITS - len(window)) // word_w)
            avail = 0 if ctl & CTL_RESET else min(rng.randint(*self.supply), self.lanes,
                                                  src_end - src)
            op, mode, blocks_left, go, room = self.request(item, sub)
            if held:
                go = 0
                self.bump("held_with_words" if avail and
                          (WINDOW_BITS - len(window)) // word_w else "held")
            if junk:
                # The testbench drives random tables in this cycle and checks only word room
                op, go = rng.randrange(4), 1

            exp = {"take": 0, "taken": 0, "invalid": 0, "complete": 0, "fc": 0, "log2": 0,
                   "bt": 0, "consume": 0, "starved": 0, "index": [0] * SLOTS, "fb": 0,
                   "raw_block": [0] * SLOTS, "raw": 0, "check": CHECK_COUNT if count_known else 0}
            if junk:
                pass
            elif go and op in (OP_RAW32, OP_RAW64):
                width = 32 if op == OP_RAW32 else 64
                exp["raw"] = field(window[:width])
                exp["check"] |= CHECK_RAW
                if len(window) >= width:
                    exp["take"] = 1
                    exp["consume"] = width
                    self.bump("raw_read")
                else:
                    exp["starved"] = 1
                    self.bump("raw_starved")
            elif go and op == OP_STEP:
                view = window[:VIEW_BITS]
                slots, invalid, complete, stop = decode_row(view, profile, mode, blocks_left,
                                                            room)
                exp["taken"] = (1 << len(slots)) - 1
                exp["take"] = int(bool(slots))
                exp["invalid"] = int(invalid)
                exp["complete"] = int(complete)
                exp["consume"] = slots[-1]["end"] if slots else 0
                exp["fc"] = int(bool(slots) and mode == MODE_CELL
                                and slots[0]["index"] == profile.fail_cluster)
                exp["bt"] = sum(1 for s in slots if s["mode"] == MODE_BLOCK)
                for k, s in enumerate(slots):
                    exp["index"][k] = s["index"] % INDEX_MOD
                    if s["fail_block"]:
                        exp["fb"] |= 1 << k
                        exp["raw_block"][k] = s["raw"]
                        start = front + s["end"] - BLOCK_BITS
                        if start // word_w != (start + BLOCK_BITS - 1) // word_w:
                            self.bump("raw_block_straddles")
                    if s["mode"] == MODE_LENGTH:
                        exp["log2"] = profile.log2_len[s["index"]]
                        exp["check"] |= CHECK_LOG2
                waits_for_room = stop == "room" and not slots
                exp["starved"] = int(not slots and not invalid and not waits_for_room)
                self.note_row(slots, invalid, stop, mode, blocks_left, len(window))

            moved = min(avail, room_words)
            self.vectors.append((ctl, load, avail, op, go, mode, blocks_left, room, room_words,
                                 len(window), exp))

            # End of the cycle
            if ctl & (CTL_RESET | CTL_START):
                window = []
                count_known = True
                reset_left = max(0, reset_left - 1)
            else:
                window = window[exp["consume"]:]
                window += self.stream[src * word_w:(src + moved) * word_w]
                front += exp["consume"]
                src += moved
                if moved:
                    self.bump(f"words_moved_{moved}")
            if ctl & CTL_LOAD:
                src = load
                src_end = self.starts[segment + 1] // word_w
                front = load * word_w

            if item is not None and (exp["take"] or exp["invalid"]):
                if item[0] == "swap":
                    bank ^= 1
                    self.bump("swaps")
                    following = items[item_ptr + 1] if item_ptr + 1 < len(items) else None
                    if moved and following is not None and following[0] == "step":
                        end = following[1].start + len(following[1].codes[0])
                        if (src - moved) * word_w < end <= src * word_w:
                            self.bump("swap_codeword_arrives")
                    item_ptr += 1
                elif item[0] == "raw":
                    item_ptr += 1
                else:
                    sub += exp["taken"].bit_length()
                    if exp["invalid"] or sub == len(item[1].codes):
                        item_ptr += 1
                        sub = 0
            if len(self.vectors) > 400000:
                raise RuntimeError("case does not finish")

    def note_row(self, slots, invalid, stop, mode, blocks_left, count):
        """Row shapes and corner cases, counted from the model."""
        if invalid:
            self.bump(f"invalid_slot_{len(slots)}")
        if not slots:
            self.bump("starved" if stop == "edge" else "row_waits")
            return
        modes = [s["mode"] for s in slots]
        blocks = modes.count(MODE_BLOCK)
        if modes == [MODE_CELL, MODE_LENGTH]:
            self.bump("shape_cell_length")
        elif modes[0] == MODE_CELL and blocks:
            self.bump(f"shape_fail_cluster_{blocks}")
        elif modes[0] == MODE_BLOCK:
            self.bump(f"shape_blocks_{blocks}")
        elif modes == [MODE_LENGTH]:
            self.bump("shape_length")
        else:
            self.bump("shape_cell")
        if MODE_BLOCK in modes:
            self.bump(f"blocks_left_{blocks_left}")
        if stop == "room":
            self.bump("cut_by_room")
        elif stop == "edge":
            self.bump("cut_by_window_edge" if count < VIEW_BITS else "cut_by_view_edge")

    def write(self):
        folder = sim.BUILD_ROOT / "window_decoder" / self.name
        folder.mkdir(parents=True, exist_ok=True)
        tables = self.profiles[0].table_words() + self.profiles[1].table_words()
        (folder / "tables.hex").write_text("".join(f"{v:08x}\n" for v in tables))
        (folder / "stream.hex").write_text("".join(
            f"{v:0{self.word_w // 4}x}\n" for v in self.words))
        lines = []
        for ctl, load, avail, op, go, mode, bl, room, room_words, count, exp in self.vectors:
            index = sum(v << (5 * k) for k, v in enumerate(exp["index"]))
            raw_block = sum(v << (8 * k) for k, v in enumerate(exp["raw_block"]))
            values = [ctl, load, avail, op, go, mode, bl, room, room_words, count, exp["take"],
                      exp["taken"], exp["invalid"], exp["complete"], exp["fc"], exp["log2"],
                      exp["bt"], exp["consume"], exp["starved"], index, exp["fb"], raw_block,
                      exp["raw"], exp["check"]]
            lines.append(" ".join(f"{v:x}" for v in values) + "\n")
        (folder / "vectors.txt").write_text("".join(lines))
        return [f"+tables={folder / 'tables.hex'}", f"+stream={folder / 'stream.hex'}",
                f"+vectors={folder / 'vectors.txt'}", f"+words={len(self.words)}",
                f"+cycles={len(self.vectors)}"]


def run_case(binary, case, seed):
    out = sim.run(binary, case.write(), seed=seed)
    checked = [line for line in out.splitlines() if line.startswith("CHECKED")]
    assert checked and int(checked[-1].split()[1]) == len(case.vectors), out[-2000:]
    return case.stats


# Tests

@pytest.mark.parametrize("seed", [11, 12, 13, 14, 15, 16])
def test_random_codes(tb16, seed):
    case = Case(f"random_{seed}", seed)
    stats = run_case(tb16, case, seed)
    assert stats.get("shape_cell_length", 0) > 0


@pytest.mark.parametrize("seed", [21, 22])
def test_random_codes_wide_words(tb64, seed):
    case = Case(f"wide_{seed}", seed, word_w=64, lanes=1, supply=(0, 1))
    stats = run_case(tb64, case, seed)
    assert stats.get("words_moved_1", 0) > 0


def test_every_row_shape(tb16):
    case = Case("shapes", 31, fail_share=0.7, supply=(1, 4), room_low=0.15)
    stats = run_case(tb16, case, 31)
    shapes = ["shape_cell_length", "shape_length", "shape_cell"]
    shapes += [f"shape_fail_cluster_{n}" for n in range(1, ROW_BLOCKS + 1)]
    shapes += [f"shape_blocks_{n}" for n in range(1, ROW_BLOCKS + 1)]
    assert all(stats.get(name, 0) > 0 for name in shapes), stats


def test_blocks_left_every_count(tb16):
    case = Case("blocks_left", 32, fail_share=0.9, supply=(2, 4))
    stats = run_case(tb16, case, 32)
    assert all(stats.get(f"blocks_left_{n}", 0) > 0 for n in range(1, 9)), stats


def test_full_rate(tb16):
    case = Case("full_rate", 33, go_low=0.0, room_low=0.0, none_share=0.0, supply=(4, 4))
    stats = run_case(tb16, case, 33)
    assert stats.get("words_moved_4", 0) > 0


def test_raw_blocks_straddle_words(tb16):
    case = Case("raw_block_straddle", 41, fail_share=0.9, count=800)
    stats = run_case(tb16, case, 41)
    assert stats.get("raw_block_straddles", 0) > 50


def test_raw_blocks_straddle_wide_words(tb64):
    case = Case("raw_block_straddle_wide", 42, word_w=64, lanes=1, fail_share=0.9, count=800,
                supply=(0, 1))
    stats = run_case(tb64, case, 42)
    assert stats.get("raw_block_straddles", 0) > 5


def test_rows_cut_by_window_edge(tb16):
    # Sparse words, so rows often find only part of a step in the window
    case = Case("window_edge", 43, supply=(0, 1), go_low=0.0, deep=0.7)
    stats = run_case(tb16, case, 43)
    assert stats.get("cut_by_window_edge", 0) > 20 and stats.get("starved", 0) > 20


def test_rows_cut_by_view_edge(tb16):
    # Long codes and a full window, so rows run into the 64-bit view edge
    case = Case("view_edge", 44, symbols=32, deep=0.95, complete=False, supply=(4, 4),
                fail_share=0.8, go_low=0.3)
    stats = run_case(tb16, case, 44)
    assert stats.get("cut_by_view_edge", 0) > 20


def test_room_low_mid_row(tb16):
    case = Case("room_low", 45, room_low=0.5, fail_share=0.6, supply=(2, 4))
    stats = run_case(tb16, case, 45)
    assert stats.get("cut_by_room", 0) > 20 and stats.get("row_waits", 0) > 20


@pytest.mark.parametrize("seed", [51, 52, 53])
def test_invalid_codeword_at_every_slot(tb16, seed):
    case = Case(f"invalid_{seed}", seed, invalid_share=0.2, fail_share=0.7, count=600,
                supply=(1, 4))
    stats = run_case(tb16, case, seed)
    assert all(stats.get(f"invalid_slot_{k}", 0) > 0 for k in range(SLOTS)), stats


def test_longest_codes(tb16):
    case = Case("longest", 61, symbols=32, deep=1.0, complete=False)
    run_case(tb16, case, 61)
    assert case.profiles[0].longest == CODE_BITS


def test_single_codeword(tb16):
    case = Case("single", 62, symbols=1, complete=False)
    run_case(tb16, case, 62)


def test_profile_swap_with_codeword_arriving(tb16):
    case = Case("swap", 71, swaps=40, supply=(0, 1), go_low=0.0)
    stats = run_case(tb16, case, 71)
    assert stats.get("swaps", 0) == 40 and stats.get("swap_codeword_arrives", 0) > 0, stats


def test_session_start_clears_window(tb16):
    case = Case("restart_start", 72, restart="start")
    run_case(tb16, case, 72)


def test_reset_mid_stream(tb16):
    case = Case("restart_reset", 73, restart="reset")
    run_case(tb16, case, 73)


@pytest.mark.parametrize("seed", [74, 75, 76])
def test_checkers_quiet_in_reset(tb16, seed):
    # Random tables and requests while in reset, at the start and in mid-stream
    case = Case(f"junk_in_reset_{seed}", seed, restart="reset", junk_in_reset=True)
    run_case(tb16, case, seed)


def test_held_error_takes_no_word(tb16):
    # Cycles with a registered decode error, where the window must offer no room
    case = Case("held_error", 81, hold_share=0.1, supply=(2, 4))
    stats = run_case(tb16, case, 81)
    assert stats.get("held_with_words", 0) > 20, stats


def test_held_error_takes_no_word_wide(tb64):
    case = Case("held_error_wide", 82, word_w=64, lanes=1, hold_share=0.2, supply=(1, 1),
                count=800)
    stats = run_case(tb64, case, 82)
    assert stats.get("held_with_words", 0) > 20, stats


# The decoder at the loop block's reduced code length, on codes of at most 7 bits.
# These cases take the in-field block's 64-bit window, which the decode-chain
# test runs only free, without the predicted schedule.

@pytest.mark.parametrize("name", sorted(REDUCED_CASES))
def test_reduced_code_length(tb64_reduced, name):
    case_file = REDUCED_CASES[name]
    case = Case(name, case_file["seed"], word_w=64, lanes=1, code_bits=REDUCED_CODE_BITS,
                **case_file["options"])
    stats = run_case(tb64_reduced, case, case_file["seed"])
    used = case.profiles if case_file["options"].get("swaps") else case.profiles[:1]
    assert [profile.longest for profile in used] == [REDUCED_CODE_BITS] * len(used)
    assert all(stats.get(key, 0) >= least for key, least in case_file["reach"].items()), stats
