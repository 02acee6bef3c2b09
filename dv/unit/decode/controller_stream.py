"""Token streams and expected pushes for the decode controller testbench.

A token is one decoder item (header, mask word, codeword, expect word) or a
group continuation, which takes a cycle without the decoder. Each codeword
token carries its length in stream bits, so the testbench can group tokens
into rows by the row rule of the interface specification. The expected
commands, records and expect words follow the stream rules of the same
specification.
"""

import pathlib
import random
from dataclasses import dataclass, field

# Token roles, as numbered in the testbench
HEADER, MASK, CONTINUE, CELL, LENGTH, BLOCK, EXPECT, INVALID = range(1, 9)

# Token flags
FAIL = 1          # fail-cluster Cell codeword, or fail-block Block codeword
COMMAND = 2       # completes a command
RECORD = 4        # pushes a record
EXPECT_WORD = 8   # pushes an expect word

KIND_GROUP, KIND_LITERAL, KIND_PATTERN = 0, 1, 2
FRAMING, PROFILE = 1, 2
CHAINS = 256
BLOCK_BITS = 8
OUTPUTS = 16
DIAGNOSE_BIT = 17
TP_ENTRY_LSB = 18
TP_ENTRY_BITS = range(18, 21)
RESERVED_BITS = range(21, 28)


def header_check(body):
    check = 0xA
    for n in range(7):
        check ^= (body >> (4 * n)) & 0xF
    return check


def make_header(seq, capture, mask_mode, swap, compare, last, diagnose=0, tp_entry=0,
                reserved=0):
    """reserved is a mask of header bits, which must lie in 27:21."""
    assert reserved & ~sum(1 << b for b in RESERVED_BITS) == 0
    assert 0 <= tp_entry < 1 << len(TP_ENTRY_BITS)
    body = (seq | capture << 8 | mask_mode << 12 | swap << 14 | compare << 15 | last << 16
            | diagnose << DIAGNOSE_BIT | tp_entry << TP_ENTRY_LSB | reserved)
    return body | header_check(body) << 28


def expect_words(chain_count, chain_length, diagnose):
    """Expect section of a compare pattern: L words, or G x L with G = ceil(chain_count / 16)."""
    passes = -(-chain_count // OUTPUTS) if diagnose else 1
    return passes * chain_length


@dataclass
class Profile:
    chain_count: int
    chain_length: int
    cells: list
    log2_len: list
    dictionary: list
    fail_cluster: int
    fail_block: int
    code_bits: list = field(default_factory=lambda: [5] * 32)

    @property
    def clusters(self):
        return -(-self.chain_count // 64)

    def width(self, pos):
        if pos == self.clusters - 1:
            return self.chain_count - 64 * (self.clusters - 1)
        return 64

    def blocks(self, pos):
        return -(-self.width(pos) // BLOCK_BITS)

    def packed(self):
        """lnl_profile_t as one integer, most significant field first."""
        value = 0
        fields = [(0, 6)] * 16
        fields += [((inv << 6) | tap, 8) for tap, inv in reversed(self.cells)]
        fields += [(self.fail_cluster, 5)]
        fields += [(v, 4) for v in reversed(self.log2_len)]
        fields += [(v, 8) for v in reversed(self.dictionary)]
        fields += [(self.fail_block, 5), (0, 1), (0, 5), (self.chain_count, 9),
                   (self.chain_length, 11)]
        for v, w in fields:
            value = (value << w) | v
        return value


def random_profile(rng, chain_count, chain_length, max_log2=12, long_groups=False,
                   short_codes=False):
    cells = [(rng.randrange(64), rng.randrange(2)) for _ in range(32)]
    if long_groups:
        log2_len = [rng.randrange(max_log2 + 1) for _ in range(32)]
    else:
        log2_len = [min(max_log2, int(rng.expovariate(0.6))) for _ in range(32)]
    log2_len[0] = 0
    dictionary = [rng.randrange(256) for _ in range(32)]
    low, high = (1, 4) if short_codes else (2, 10)
    code_bits = [rng.randint(low, high) for _ in range(32)]
    return Profile(chain_count, chain_length, cells, log2_len, dictionary,
                   rng.randrange(32), rng.randrange(32), code_bits)


@dataclass
class Options:
    patterns: int = 8
    lbist: int = 0
    fail_rate: float = 0.3
    compare_rate: float = 0.3
    modes: tuple = (0, 1, 2, 3)
    swap_rate: float = 0.0
    swap_ready: bool = True
    swap_rearm: bool = True
    error: str = ""
    first_log2: int = -1
    last_pos_fail: bool = False
    swap_at: tuple = ()
    # Diagnose bit: drawn at this rate, and always set on the listed patterns
    diagnose_rate: float = 0.0
    diagnose_at: tuple = ()
    compare_at: tuple = ()
    # Header bit of the reserved error, or -1 for a random one of 27:21
    reserved_bit: int = -1
    # Test-point entry of every header, or -1 for one drawn per header from a
    # generator of its own, so that the rest of the stream stays the same
    tp_entry: int = 0
    # Header bit flipped after the check nibble is formed, for the
    # flipped_bit error
    flipped_bit: int = -1
    # Groups never run past their pattern
    exact_end: bool = False


@dataclass
class Expected:
    # (role, a, b, flags, bits, aux)
    tokens: list = field(default_factory=list)
    cmds: list = field(default_factory=list)
    records: list = field(default_factory=list)
    expects: list = field(default_factory=list)
    error_code: int = 0
    error_token: int = -1


def generate(seed, profiles, opts, static_mask):
    rng = random.Random(seed)
    entries = random.Random(f"tp_entry {seed}")
    out = Expected()
    active = 0
    shadow_ready = opts.swap_ready
    last_mask = 0
    group_left = 0
    group_cell = (0, 0)
    first_group = True

    def token(role, a=0, b=0, flags=0, bits=0, aux=0):
        out.tokens.append([role, a, b, flags, bits, aux])

    def fail(code):
        out.error_code = code
        out.error_token = len(out.tokens) - 1

    def push_group(count, cell, geometry):
        out.cmds.append((KIND_GROUP, count, cell[1] << 6 | cell[0], *geometry, 0))

    min_total = min(p.chain_length * p.clusters for p in profiles)
    invalid_at = -1
    if opts.error == "invalid":
        invalid_at = rng.randrange(opts.patterns)

    for i in range(opts.patterns):
        last = int(i == opts.patterns - 1)
        swap = int(rng.random() < opts.swap_rate or i in opts.swap_at)
        mode = rng.choice(opts.modes)
        compare = int(rng.random() < opts.compare_rate or i in opts.compare_at)
        # No draw without a rate, so the older cases keep their streams
        diagnose = int(i in opts.diagnose_at
                       or (opts.diagnose_rate > 0 and rng.random() < opts.diagnose_rate))
        capture = rng.randrange(16)
        seq = i & 0xFF
        reserved = 0
        if opts.error == "bad_seq" and last:
            seq = (seq + 1) & 0xFF
        if opts.error == "reserved" and last:
            bit = opts.reserved_bit
            if bit < 0:
                bit = rng.choice(RESERVED_BITS)
            reserved = 1 << bit
        tp_entry = entries.randrange(8) if opts.tp_entry < 0 else opts.tp_entry
        header = make_header(seq, capture, mask_mode=mode, swap=swap, compare=compare,
                             last=last, diagnose=diagnose, tp_entry=tp_entry, reserved=reserved)
        if opts.error == "bad_check" and last:
            header ^= 1 << (28 + rng.randrange(4))
        if opts.error == "flipped_bit" and last:
            header ^= 1 << opts.flipped_bit
        token(HEADER, header, bits=32)
        if opts.error in ("bad_seq", "reserved", "bad_check", "flipped_bit") and last:
            fail(FRAMING)
            return out
        if swap:
            if not shadow_ready:
                fail(PROFILE)
                return out
            active ^= 1
            shadow_ready = opts.swap_rearm
        out.tokens[-1][3] |= COMMAND | (RECORD if mode != 1 else 0)
        prof = profiles[active]
        geometry = (prof.chain_count, prof.chain_length)
        out.cmds.append((KIND_PATTERN, 0, 0, *geometry, 0))

        if mode == 1:
            new = rng.getrandbits(CHAINS)
            for w in range(4):
                token(MASK, (new >> (64 * w)) & (2**64 - 1), flags=RECORD if w == 3 else 0,
                      bits=64, aux=w)
            last_mask = new
            mask = new
        elif mode == 2:
            mask = last_mask
        elif mode == 3:
            mask = static_mask
        else:
            mask = 0
        for c in range(prof.chain_count, CHAINS):
            mask |= 1 << c
        out.records.append((opts.lbist + i, i & 0xFF, capture, compare, diagnose, last,
                            *geometry, mask, tp_entry))

        k = prof.clusters
        total = prof.chain_length * k
        placed = 0
        if group_left:
            token(CONTINUE, flags=COMMAND)
            count = min(group_left, total)
            # An overrun's command would be pushed in the error cycle, where
            # nothing is pushed (Errors)
            if group_left > total and last:
                fail(FRAMING)
                return out
            push_group(count, group_cell, geometry)
            group_left -= count
            placed = count

        steps = 0
        invalid_step = rng.randrange(1, 3)
        while placed < total:
            pos = placed % k
            blocks = prof.blocks(pos)
            failed = rng.random() < opts.fail_rate
            if opts.last_pos_fail and pos == k - 1:
                failed = True
            steps += 1
            if invalid_at == i and steps == invalid_step:
                role = rng.choice((CELL, LENGTH, BLOCK))
                flags, aux = 0, blocks
                if role == LENGTH:
                    index = (prof.fail_cluster + 1 + rng.randrange(31)) % 32
                    token(CELL, b=index, bits=prof.code_bits[index], aux=blocks)
                    flags = COMMAND
                elif role == BLOCK:
                    token(CELL, b=prof.fail_cluster, flags=FAIL,
                          bits=prof.code_bits[prof.fail_cluster], aux=blocks)
                    flags = COMMAND if blocks == 1 else 0
                token(INVALID, b=role, flags=flags, bits=rng.randint(1, 16), aux=aux)
                fail(FRAMING)
                return out
            if failed:
                token(CELL, b=prof.fail_cluster, flags=FAIL,
                      bits=prof.code_bits[prof.fail_cluster], aux=blocks)
                width = prof.width(pos)
                literal = 0
                for j in range(blocks):
                    index = rng.randrange(32)
                    if rng.random() < 0.3:
                        index = prof.fail_block
                    done = COMMAND if j == blocks - 1 else 0
                    if index == prof.fail_block:
                        byte = rng.randrange(256)
                        token(BLOCK, byte, index, FAIL | done,
                              prof.code_bits[index] + BLOCK_BITS, blocks - j)
                    else:
                        byte = prof.dictionary[index]
                        token(BLOCK, rng.randrange(256), index, done, prof.code_bits[index],
                              blocks - j)
                    literal |= byte << (8 * j)
                literal &= (1 << width) - 1
                out.cmds.append((KIND_LITERAL, 0, 0, *geometry, literal))
                placed += 1
                continue
            index = rng.randrange(32)
            while index == prof.fail_cluster:
                index = rng.randrange(32)
            token(CELL, b=index, bits=prof.code_bits[index], aux=blocks)
            length_index = rng.randrange(32)
            if first_group and opts.first_log2 >= 0:
                choices = [n for n in range(32) if prof.log2_len[n] == opts.first_log2]
                length_index = choices[0]
            first_group = False
            spare = max(0, opts.patterns - 2 - i) * min_total + total - placed
            if opts.error in ("overrun", "overrun_continue") or opts.exact_end:
                spare = total - placed
            if not (opts.error == "overrun" and last):
                choices = [n for n in range(32) if 1 << prof.log2_len[n] <= spare]
                if length_index not in choices:
                    length_index = rng.choice(choices)
            size = 1 << prof.log2_len[length_index]
            carry = opts.error == "overrun_continue" and i == opts.patterns - 2
            if (opts.error == "overrun" and last) or carry:
                length_index = max(range(32), key=lambda n: prof.log2_len[n])
                size = 1 << prof.log2_len[length_index]
            token(LENGTH, b=length_index, flags=COMMAND, bits=prof.code_bits[length_index],
                  aux=prof.log2_len[length_index])
            count = min(size, total - placed)
            group_cell = prof.cells[index]
            group_left = size - count
            if group_left and last:
                fail(FRAMING)
                return out
            push_group(count, group_cell, geometry)
            placed += count

        if invalid_at == i:
            invalid_at += 1
        if compare:
            for _ in range(expect_words(prof.chain_count, prof.chain_length, diagnose)):
                word = rng.getrandbits(32)
                token(EXPECT, word, flags=EXPECT_WORD, bits=32)
                out.expects.append(word)
    return out


def write_case(directory, seed, profiles, opts, static_mask=None):
    """Write the testbench inputs; return the expected data."""
    directory = pathlib.Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    if static_mask is None:
        static_mask = random.Random(seed + 1).getrandbits(CHAINS)
    exp = generate(seed, profiles, opts, static_mask)
    lines = [f"{role} {a:016x} {b:x} {flags:x} {bits:x} {aux:x}"
             for role, a, b, flags, bits, aux in exp.tokens]
    (directory / "tokens.txt").write_text("\n".join(lines) + "\n")
    lines = [f"{kind} {count:x} {cell:x} {cc:x} {cl:x} {lit:016x}"
             for kind, count, cell, cc, cl, lit in exp.cmds]
    (directory / "cmds.txt").write_text("\n".join(lines) + "\n")
    lines = [f"{p:x} {s:x} {cap:x} {cmp} {diag} {last} {cc:x} {cl:x} {mask:064x} {entry:x}"
             for p, s, cap, cmp, diag, last, cc, cl, mask, entry in exp.records]
    (directory / "records.txt").write_text("\n".join(lines) + "\n")
    (directory / "expects.txt").write_text("".join(f"{w:08x}\n" for w in exp.expects))
    config = [
        f"{len(exp.tokens):x}", f"{len(exp.cmds):x}", f"{len(exp.records):x}",
        f"{len(exp.expects):x}", f"{exp.error_code:x}", f"{exp.error_token & 0xFFFFFFFF:x}",
        f"{opts.lbist:x}", f"{int(opts.swap_ready)}", f"{int(opts.swap_rearm)}",
        f"{static_mask:064x}",
        f"{profiles[0].packed():x}", f"{profiles[1].packed():x}",
    ]
    (directory / "config.txt").write_text("\n".join(config) + "\n")
    return exp
