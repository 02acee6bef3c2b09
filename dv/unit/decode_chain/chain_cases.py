"""Case files for the decode-chain testbench.

Model cases come straight from lnl_model.cases. Crafted cases take a token
stream from controller_stream, write it with a known code, and get their
expected slices, records and expect words from the model's decoder.
"""

import contextlib
import io
import json
import pathlib
import random
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
MODEL = ROOT / "dv" / "model"
sys.path.insert(0, str(MODEL))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "decode"))

import controller_stream as stream  # noqa: E402
from lnl_model import cases as model_cases  # noqa: E402
from lnl_model import decoder as model_decoder  # noqa: E402
from lnl_model import profile as model_profile  # noqa: E402
from lnl_model import session as model_session  # noqa: E402
from lnl_model.bits import WORD_BITS, from_words, to_words  # noqa: E402
from lnl_model.code import CanonicalCode  # noqa: E402

# Codes of the crafted profiles, len_count[l] for l = 0 to 16
CODES = {
    "flat": [0] * 5 + [32] + [0] * 11,
    "skewed": [0] * 4 + [8, 0, 24] + [0] * 10,
    # Lengths 2 to 7, for the loop block at its reduced code length, with
    # room left for codewords that match nothing
    "deep7": [0, 0, 1, 1, 1, 2, 4, 23] + [0] * 9,
}


def slice_hex(row):
    value = 0
    for chain in np.flatnonzero(row):
        value |= 1 << int(chain)
    return f"{value:064x}"


def write_lines(path, lines):
    path.write_text("".join(line + "\n" for line in lines))


def write_meta(out, meta):
    keys = ("slices", "records", "expects", "codewords", "raw_blocks", "error_code",
            "error_takes", "regs", "words", "actions", "pops")
    write_lines(out / "meta.txt", [f"{meta[k]:x}" for k in keys])


def row_shapes(result):
    """Decoder rows and raw reads of a session, counted by shape from the predicted cycles."""
    rows = {}
    for cycle, action in zip(result.timing.action_cycles, result.decoded.actions):
        rows.setdefault(cycle, []).append(action.kind)
    shapes = {}
    for kinds in rows.values():
        blocks = sum(kind in model_decoder.BLOCK_KINDS for kind in kinds)
        if kinds[0] in (model_decoder.HEADER, model_decoder.MASK_WORD, model_decoder.EXPECT_WORD):
            name = "raw_read"
        elif kinds[0] == model_decoder.CONTINUATION:
            name = "continuation"
        elif kinds == [model_decoder.CELL, model_decoder.LENGTH]:
            name = "cell_length"
        elif kinds == [model_decoder.CELL]:
            name = "cell"
        elif kinds == [model_decoder.LENGTH]:
            name = "length"
        elif kinds[0] == model_decoder.FAIL_CELL:
            name = f"fail_cluster_{blocks}"
        else:
            name = f"blocks_{blocks}"
        shapes[name] = shapes.get(name, 0) + 1
    return shapes


def write_timing(out, result, lbist):
    """Stream bits consumed per cycle and the sequencer's pops, counted from the start cycle."""
    timing = result.timing
    consumed = {}
    for cycle, action in zip(timing.action_cycles, result.decoded.actions):
        consumed[cycle] = consumed.get(cycle, 0) + action.bits
    write_lines(out / "consume.txt", [f"{c:x} {b:x}" for c, b in sorted(consumed.items()) if b])
    write_lines(out / "actions.txt", [f"{c:x}" for c in timing.action_cycles])
    compare = [r.compare for r in result.decoded.records]
    pops = []
    for pulse, load, unload in timing.shifts:
        slice_pop = load is not None
        record_pop = load is not None and load[1] == 0 and load[0] >= lbist
        expect_pop = unload is not None and unload[0] >= lbist and compare[unload[0] - lbist]
        if slice_pop or record_pop or expect_pop:
            pops.append(f"{pulse - 2:x} {int(slice_pop)} {int(record_pop)} {int(expect_pop)}")
    write_lines(out / "pops.txt", pops)
    (out / "row_shapes.json").write_text(json.dumps(row_shapes(result), sort_keys=True) + "\n")
    return sum(1 for b in consumed.values() if b), len(pops)


def write_stream(out, words, word_bits):
    write_lines(out / "stream.hex", [f"{w:0{word_bits // 4}x}" for w in words])


def run_model(out, argv, word_bits=WORD_BITS):
    """Run the model's own command line; return its summary with the meta and timing written.

    The command writes 16-bit stream words, which are regrouped for a wider bench.
    """
    out = pathlib.Path(out)
    kept = {}
    writer = model_cases.write_chain

    # Keep the session result of the case writer for the timing
    def keep(args):
        kept["result"] = writer(args)
        return kept["result"]

    model_cases.write_chain = keep
    try:
        with contextlib.redirect_stdout(io.StringIO()):
            model_cases.main(list(argv) + ["--out", str(out)])
    finally:
        model_cases.write_chain = writer
    result = kept["result"]
    summary = json.loads((out / "summary.json").read_text())
    if word_bits != WORD_BITS:
        bits = from_words([int(w, 16) for w in (out / "stream.hex").read_text().split()])
        write_stream(out, to_words(bits, word_bits), word_bits)
    actions, pops = write_timing(out, result, summary["lbist_patterns"])

    def count(name):
        return len((out / name).read_text().split("\n")) - 1

    write_meta(out, {
        "slices": count("slices.hex"),
        "records": count("records.txt"),
        "expects": count("expect.hex"),
        "codewords": summary["codewords"],
        "raw_blocks": summary["codeword_counts"]["raw_block"],
        "error_code": 0,
        "error_takes": 0,
        "regs": count("regs.txt"),
        "words": count("stream.hex"),
        "actions": actions,
        "pops": pops,
    })
    return summary


def model_case(out, seed, chains, length, patterns, lbist=0, swap=False, fail_last=False,
               compare=False, code_bits=None, dense_fail=None, word_bits=WORD_BITS):
    argv = ["chain", "--seed", str(seed), "--chains", str(chains), "--length", str(length),
            "--patterns", str(patterns), "--lbist", str(lbist)]
    argv += [f"--{flag}={value}" for flag, value in (("code-bits", code_bits),
                                                      ("dense-fail", dense_fail)) if value]
    argv += [flag for flag, on in (("--swap", swap), ("--fail-last", fail_last),
                                   ("--compare", compare)) if on]
    return run_model(out, argv, word_bits)


def named_chain_cases():
    """The model's own named chain cases."""
    return {name: argv for name, argv in model_cases.named_cases().items() if argv[0] == "chain"}


def named_case(out, name):
    return run_model(out, named_chain_cases()[name])


def model_profile_of(prof, code):
    return model_profile.Profile(
        len_count=list(CODES[code]), cells=list(prof.cells), fail_cluster=prof.fail_cluster,
        log2_len=list(prof.log2_len), dictionary=list(prof.dictionary),
        fail_block=prof.fail_block, chain_count=prof.chain_count,
        chain_length=prof.chain_length)


class Serialized:
    def __init__(self):
        self.bits = []
        self.raw_block_positions = []
        self.swap_positions = []

    def raw(self, value, width):
        self.bits.extend((value >> i) & 1 for i in range(width))

    def codeword(self, value, length):
        self.bits.extend((value >> (length - 1 - i)) & 1 for i in range(length))


def serialize(tokens, codes, error_code):
    """Stream bits of a token list; codes[bank] is the code of each bank."""
    out = Serialized()
    bank = 0
    for n, (role, a, b, flags, _, _) in enumerate(tokens):
        code = CanonicalCode(CODES[codes[bank]])
        if role in (stream.HEADER, stream.EXPECT):
            out.raw(a, 32)
            last_token = error_code and n == len(tokens) - 1
            if role == stream.HEADER and (a >> 14) & 1 and not last_token:
                bank ^= 1
                out.swap_positions.append(len(out.bits))
        elif role == stream.MASK:
            out.raw(a, 64)
        elif role in (stream.CELL, stream.LENGTH, stream.BLOCK):
            out.codeword(*code.codeword(b))
            if role == stream.BLOCK and flags & stream.FAIL:
                out.raw_block_positions.append(len(out.bits))
                out.raw(a, 8)
        elif role == stream.INVALID:
            out.codeword(code.limit[16], 16)
    return out


class Holds:
    """Hold entries and hold block of one bank."""

    def __init__(self, cells=(), block=0, enable=0):
        self.cells = set(cells)
        self.block = block
        self.enable = enable

    def patch(self, writes):
        """Profile register writes with the hold fields added."""
        out = []
        for address, data in writes:
            if model_profile.REG_CELL <= address < model_profile.REG_CELL + 8:
                for b in range(4):
                    if 4 * (address - model_profile.REG_CELL) + b in self.cells:
                        data |= 0x80 << (8 * b)
            elif address == model_profile.REG_FAIL:
                data |= self.block << 16 | self.enable << 24
            out.append((address, data))
        return out


def token_banks(tokens):
    """Active bank of every token, the swap header already in its new bank."""
    bank = 0
    banks = []
    for role, a, *_ in tokens:
        if role == stream.HEADER and (a >> 14) & 1:
            bank ^= 1
        banks.append(bank)
    return banks


def failed_clusters(tokens):
    """(bank, [(index, raw), ...]) of every failed cluster, blocks in order."""
    clusters = []
    for (role, _, b, flags, _, _), bank in zip(tokens, token_banks(tokens)):
        if role == stream.CELL and flags & stream.FAIL:
            clusters.append((bank, []))
        elif role == stream.BLOCK:
            clusters[-1][1].append((b, bool(flags & stream.FAIL)))
    return clusters


def choose_holds(seed, tokens, profiles, cell_rate, block_enable):
    """Hold fields for both banks, picked after the stream because holds change no decoding.

    Each bank holds a random share of its cells, its fail_cluster entry (never
    read) and the cell of the first group that continues into a later pattern.
    Its hold block is the dictionary index seen most in its smallest failed
    clusters, so that short clusters get hold blocks too.
    """
    rng = random.Random(f"holds {seed}")
    holds = []
    for bank, prof in enumerate(profiles):
        cells = {i for i in range(32) if rng.random() < cell_rate} | {prof.fail_cluster}
        seen = {}
        for cluster_bank, blocks in failed_clusters(tokens):
            if cluster_bank == bank:
                for index, raw in blocks:
                    if not raw:
                        seen.setdefault(len(blocks), []).append(index)
        block = (prof.fail_block + 1) % 32
        if seen:
            smallest = seen[min(seen)]
            block = max(sorted(set(smallest)), key=smallest.count)
        holds.append(Holds(cells, block, block_enable))
    group = None
    for (role, _, b, flags, _, _), bank in zip(tokens, token_banks(tokens)):
        if role == stream.CELL and not flags & stream.FAIL:
            group = (bank, b)
        elif role == stream.CONTINUE and group:
            if cell_rate > 0:
                holds[group[0]].cells.add(group[1])
            break
    return holds


def hold_commands(tokens, holds):
    """(kind, hold, block_mask) of every command in push order."""
    commands = []
    group = (0, 0)
    literal = 0
    block = 0
    cell_hold = 0
    for (role, a, b, flags, _, _), bank in zip(tokens, token_banks(tokens)):
        h = holds[bank]
        if role == stream.HEADER:
            commands.append((stream.KIND_PATTERN, 0, 0))
        elif role == stream.CELL and flags & stream.FAIL:
            literal, block = 0, 0
        elif role == stream.CELL:
            cell_hold = int(b in h.cells)
        elif role == stream.LENGTH:
            group = (stream.KIND_GROUP, cell_hold, 0xFF if cell_hold else 0)
            commands.append(group)
        elif role == stream.CONTINUE:
            commands.append(group)
        elif role == stream.BLOCK:
            if h.enable and b == h.block:
                literal |= 1 << block
            block += 1
            if flags & stream.COMMAND:
                commands.append((stream.KIND_LITERAL, 0, literal))
    return commands


def held_slices(rows, commands, counts):
    """Slices with the holds applied to the generated ones by the rule of Holds.

    rows are the slices without holds, pattern by pattern, commands carry
    their cluster count last, and counts is the chain count of each pattern.
    The last-slice register starts at zero.
    """
    last = np.zeros(256, dtype=np.uint8)
    expanded = expand_masks(commands)
    out = []
    for pattern, count in zip(rows, counts):
        clusters = -(-count // 64)
        placed = []
        for row in pattern:
            row = np.array(row, dtype=np.uint8)
            for k in range(clusters):
                width = min(64, count - 64 * k)
                mask = next(expanded)
                for j in range(width):
                    chain = 64 * k + j
                    if (mask >> (j // 8)) & 1:
                        row[chain] = last[chain]
                    last[chain] = row[chain]
            placed.append(row)
        out.append(placed)
    return out


def expand_masks(commands):
    """One block mask per placed cluster; a group command gives its count of them."""
    for kind, _, mask, count in commands:
        if kind == stream.KIND_GROUP:
            yield from [mask] * count
        elif kind == stream.KIND_LITERAL:
            yield mask


def crafted_case(out, seed, chains, lengths, opts, codes=("flat", "flat"), last_cell=False,
                 word_bits=WORD_BITS, hold_cells=0.0, hold_block=0):
    """Write a crafted case; return the token stream, serialization and decode.

    Without hold cells and with the hold block disabled the profiles are
    those of release 1.3, and every command must carry no hold.
    """
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(seed)
    profiles = []
    for count, length, code in zip(chains, lengths, codes):
        prof = stream.random_profile(rng, count, length)
        if opts.first_log2 >= 0:
            prof.log2_len[1] = opts.first_log2
        if opts.error.startswith("overrun"):
            prof.log2_len[2] = 12
        if last_cell:
            prof.cells[31] = (63, 1)
            if prof.fail_cluster == 31:
                prof.fail_cluster = 30
        profiles.append(prof)
    static_mask = rng.getrandbits(256)
    stream_seed = rng.getrandbits(63) | 1
    expected = stream.generate(seed, profiles, opts, static_mask)
    ser = serialize(expected.tokens, codes, expected.error_code)
    bits = np.array(ser.bits, dtype=np.uint8)
    words = to_words(bits, word_bits)

    models = [model_profile_of(p, c) for p, c in zip(profiles, codes)]
    holds = [Holds(), Holds()]
    if not expected.error_code:
        holds = choose_holds(seed, expected.tokens, profiles, hold_cells, hold_block)
    writes = holds[0].patch(models[0].registers())
    writes += [(model_profile.REG_PROFILE_CTRL, model_profile.PROFILE_COMMIT),
               (model_profile.REG_PROFILE_CTRL, model_profile.PROFILE_ACTIVATE)]
    writes += holds[1].patch(models[1].registers())
    writes.append((model_profile.REG_PROFILE_CTRL, model_profile.PROFILE_COMMIT))
    writes.append((model_profile.REG_LBIST, 0))
    for address, value in ((model_profile.REG_LBIST_SEED, 0),
                           (model_profile.REG_STREAM_SEED, stream_seed)):
        writes += [(address, value & 0xFFFFFFFF), (address + 1, value >> 32)]
    for i in range(8):
        writes.append((model_profile.REG_STATIC_MASK + i, (static_mask >> (32 * i)) & 0xFFFFFFFF))
    write_lines(out / "regs.txt", [f"{a:03x} {d:08x}" for a, d in writes])
    write_stream(out, words, word_bits)

    decoded = None
    slices, records, expects, commands = [], [], [], []
    actions = pops = 0
    if not expected.error_code:
        commands = hold_commands(expected.tokens, holds)
        assert [c[0] for c in commands] == [c[0] for c in expected.cmds]
        # The model takes one profile per swap, in order
        order = [models[i % 2] for i in range(len(expected.records) + 2)]
        config = model_session.SessionConfig(stream_seed=stream_seed, static_mask=static_mask)
        result = model_session.run_session(config, bits, order)
        decoded = result.decoded
        actions, pops = write_timing(out, result, 0)
        counted = [c + (e[1],) for c, e in zip(commands, expected.cmds)]
        rows = held_slices(decoded.slices, counted, [r.chain_count for r in decoded.records])
        slices = [slice_hex(row) for pattern in rows for row in pattern]
        for i, record in enumerate(decoded.records):
            records.append(" ".join(f"{v:x}" for v in (
                i, record.seq, record.capture_code, int(record.compare), int(record.last),
                record.chain_count, record.chain_length)) + f" {record.mask:064x}")
        expects = [f"{w:08x}" for words_ in decoded.expect for w in words_]
    write_lines(out / "slices.hex", slices)
    write_lines(out / "records.txt", records)
    write_lines(out / "expect.hex", expects)
    write_lines(out / "commands.txt", [f"{len(commands):x}"]
                + [" ".join(f"{v:x}" for v in c) for c in commands])

    roles = [t[0] for t in expected.tokens]
    codewords = sum(r in (stream.CELL, stream.LENGTH, stream.BLOCK) for r in roles)
    raw_blocks = sum(t[0] == stream.BLOCK and t[3] & stream.FAIL for t in expected.tokens)
    # Items taken up to the error, the erring header or Length codeword included
    takes = sum(r not in (stream.CONTINUE, stream.INVALID)
                for r in roles[:max(expected.error_token + 1, 0)])
    write_meta(out, {
        "slices": len(slices),
        "records": len(records),
        "expects": len(expects),
        "codewords": codewords if decoded is None else decoded.counts["codewords"],
        "raw_blocks": raw_blocks,
        "error_code": expected.error_code,
        "error_takes": takes,
        "regs": len(writes),
        "words": len(words),
        "actions": actions,
        "pops": pops,
    })
    return expected, ser, decoded
