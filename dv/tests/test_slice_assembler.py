"""Slice assembler: LBIST fill, hand-over, command streams and holds against a spec model."""

import random

from dv import sim

MASK64 = (1 << 64) - 1
GROUP, LITERAL, PATTERN = 0, 1, 2

SOURCES = [
    "rtl/lnl_pkg.sv",
    "rtl/lnl_session_if.sv",
    "rtl/lnl_cmd_if.sv",
    "rtl/lnl_slice_if.sv",
    "rtl/lnl_prpg.sv",
    "rtl/lnl_slice_assembler.sv",
    "rtl/chk/lnl_prpg_chk.sv",
    "rtl/chk/lnl_slice_assembler_chk.sv",
    "dv/unit/common/lnl_unit_clock.sv",
    "dv/unit/assembler/tb_slice_assembler.sv",
]


def lfsr_step(s):
    return ((s << 1) & MASK64) ^ (0x1B if s >> 63 else 0)


def phase_shift(s, tap, inverted):
    extra = ((s >> tap) & 1) ^ inverted
    out = 0
    for j in range(64):
        b = (s >> j) ^ (s >> ((7 * j + 13) % 64)) ^ (s >> ((23 * j + 37) % 64))
        out |= ((b & 1) ^ extra) << j
    return out


def clusters_per_slice(chain_count):
    return (chain_count + 63) // 64


def lbist_refresh(state, k):
    """Blocks taken from the generator: LFSR cells 40 + b, 48 + b and 56 + b, the first k, all 1."""
    mask = 0
    for b in range(8):
        if all((state >> (40 + 8 * i + b)) & 1 for i in range(k)):
            mask |= 1 << b
    return mask


def block_bits(mask):
    """A block mask spread over the 64 bits of a cluster."""
    return sum(0xFF << (8 * b) for b in range(8) if (mask >> b) & 1)


def slices_of(clusters, chain_count):
    """Chunk a pattern's clusters into slices; the last cluster keeps its low width bits."""
    k = clusters_per_slice(chain_count)
    width = chain_count - 64 * (k - 1)
    assert len(clusters) % k == 0
    out = []
    for n in range(0, len(clusters), k):
        data = 0
        for i, c in enumerate(clusters[n:n + k]):
            if i == k - 1:
                c &= (1 << width) - 1
            data |= c << (64 * i)
        out.append(data)
    return out


class Session:
    def __init__(self, rng, patterns, chain_count, chain_length, cell, take, push, stop=0,
                 reset=0, hold_rate=0):
        self.rng = rng
        self.patterns = patterns
        self.chain_count = chain_count
        self.chain_length = chain_length
        self.cell = cell
        self.lbist_seed = rng.getrandbits(64) | 1
        self.stream_seed = rng.getrandbits(64) | 1
        self.take = take
        self.push = push
        self.stop = stop
        self.reset = reset
        self.hold_rate = hold_rate
        self.commands = []
        self.slices = []
        # The same session with every block generated, as release 1.3 placed it
        self.plain_slices = []
        self.held_blocks = 0
        self.state = self.stream_seed if patterns == 0 else self.lbist_seed
        # Last-slice register, cleared by the start
        self.last = 0

        # LBIST patterns from the PRPG with blocks held at rate k, then the
        # reseed, which clears the last-slice register
        if patterns:
            total = patterns * chain_length * clusters_per_slice(chain_count)
            clusters = []
            plain = []
            for n in range(total):
                generated = phase_shift(self.state, *cell)
                mask = ~lbist_refresh(self.state, hold_rate) & 0xFF
                clusters.append(self.place(generated, mask, n, chain_count))
                plain.append(generated)
                self.state = lfsr_step(self.state)
            self.slices += slices_of(clusters, chain_count)
            self.plain_slices += slices_of(plain, chain_count)
            self.state = self.stream_seed
            self.last = 0

    def place(self, generated, mask, index, chain_count):
        """Merge one cluster with the held bits at its slice position and keep its in-range bits."""
        k = clusters_per_slice(chain_count)
        position = index % k
        width = chain_count - 64 * (k - 1) if position == k - 1 else 64
        keep = (1 << width) - 1
        held = (self.last >> (64 * position)) & MASK64
        bits = block_bits(mask)
        placed = ((held & bits) | (generated & ~bits)) & keep
        self.last = (self.last & ~(keep << (64 * position))) | (placed << (64 * position))
        self.held_blocks += bin(mask).count("1")
        return placed

    def pattern(self, chain_count, chain_length, groups=None, hold_groups=0.0, hold_blocks=0.0,
                chooser=None):
        """Commands of one pattern and its slices.

        groups plans the first commands as group lengths, or (length, hold)
        pairs. hold_groups is the chance that a random group is a hold group,
        and hold_blocks the chance that a block of a literal is held. The hold
        choices draw on chooser when given, so that the session's own draws
        stay those of the same session without holds.
        """
        chooser = chooser or self.rng
        self.commands.append((PATTERN, 0, 0, 0, chain_count, chain_length, 0, 0, 0))
        left = chain_length * clusters_per_slice(chain_count)
        clusters = []
        plain = []
        plan = list(groups) if groups else []
        while left:
            hold = 0
            if plan:
                count = plan.pop(0)
                if isinstance(count, tuple):
                    count, hold = count
                kind = GROUP
            elif self.rng.random() < 0.3:
                kind, count = LITERAL, 1
            else:
                kind = GROUP
                count = min(left, self.rng.choice([1, 2, 3, 4, 5, 7, 8, 16, 33, 64, 100]))
                if hold_groups:
                    hold = int(chooser.random() < hold_groups)
            count = min(count, left)
            if kind == LITERAL:
                literal = self.rng.getrandbits(64)
                tap, inv = self.rng.randrange(64), self.rng.randrange(2)
                mask = 0
                if hold_blocks:
                    mask = sum(1 << b for b in range(8) if chooser.random() < hold_blocks)
                self.commands.append((LITERAL, 1, tap, inv, 0, 0, literal, 0, mask))
                clusters.append(self.place(literal, mask, len(clusters), chain_count))
                plain.append(literal)
                self.state = lfsr_step(self.state)
            else:
                tap, inv = self.rng.choice([(63, 1), (63, 0), (0, 1)] +
                                           [(self.rng.randrange(64), self.rng.randrange(2))])
                mask = 0xFF if hold else 0
                self.commands.append((GROUP, count, tap, inv, 0, 0, 0, hold, mask))
                for _ in range(count):
                    generated = phase_shift(self.state, tap, inv)
                    clusters.append(self.place(generated, mask, len(clusters), chain_count))
                    plain.append(generated)
                    self.state = lfsr_step(self.state)
            left -= count
        self.slices += slices_of(clusters, chain_count)
        self.plain_slices += slices_of(plain, chain_count)

    def text(self):
        head = [self.patterns, self.chain_count, self.chain_length, self.cell[0], self.cell[1],
                self.lbist_seed, self.stream_seed, len(self.commands), len(self.slices),
                self.stop, self.take, self.push, self.reset, self.hold_rate]
        lines = [" ".join(f"{v:x}" for v in head)]
        lines += [" ".join(f"{v:x}" for v in c) for c in self.commands]
        lines += [f"{s:064x}" for s in self.slices]
        return "\n".join(lines) + "\n"


def sessions(rng):
    out = []

    # LBIST then hand-over to commands, geometry changes, random backpressure
    s = Session(rng, 2, 193, 3, (63, 1), take=60, push=70)
    for cc, cl in ((256, 3), (255, 2), (193, 3), (65, 4), (1, 5), (64, 2), (128, 2)):
        s.pattern(cc, cl)
    out.append(s)

    # Stream only at full rate: no bubble may appear
    s = Session(rng, 0, 256, 4, (0, 0), take=100, push=100)
    for cc, cl in ((256, 4), (1, 3), (255, 3), (65, 2), (193, 2)):
        s.pattern(cc, cl)
    out.append(s)

    # LBIST at 256 chains into a stream, full rate
    s = Session(rng, 1, 256, 4, (17, 0), take=100, push=100)
    s.pattern(256, 6)
    s.pattern(255, 2)
    out.append(s)

    # One-cluster slices, slow sink and slow source
    s = Session(rng, 3, 1, 2, (63, 1), take=30, push=40)
    s.pattern(1, 7)
    s.pattern(65, 3)
    out.append(s)

    # Stop in mid-stream, then a new session that must start clean
    s = Session(rng, 1, 100, 5, (5, 1), take=80, push=90, stop=30)
    s.pattern(256, 8)
    out.append(s)
    s = Session(rng, 0, 1, 1, (0, 0), take=90, push=90)
    s.pattern(193, 4)
    s.pattern(256, 2)
    out.append(s)

    # Stops with one-cluster slices, where a stray placement fills a slot
    s = Session(rng, 4, 1, 3, (9, 0), take=100, push=100, stop=6)
    s.pattern(1, 4)
    out.append(s)
    s = Session(rng, 0, 1, 1, (0, 0), take=50, push=100, stop=9)
    s.pattern(1, 20)
    out.append(s)

    # Reset in mid-stream and in mid-LBIST, each followed by a start in the first cycle after it
    s = Session(rng, 0, 1, 1, (0, 0), take=70, push=80, reset=25)
    s.pattern(256, 10)
    out.append(s)
    s = Session(rng, 2, 129, 3, (63, 1), take=70, push=80)
    s.pattern(65, 2)
    out.append(s)
    s = Session(rng, 5, 64, 4, (40, 1), take=90, push=80, reset=12)
    s.pattern(64, 2)
    out.append(s)
    s = Session(rng, 1, 256, 2, (2, 0), take=100, push=100)
    s.pattern(1, 2)
    out.append(s)

    # A 4,096-cluster group filling a whole full-size pattern
    s = Session(rng, 0, 1, 1, (0, 0), take=100, push=100)
    s.pattern(256, 1024, groups=[4096])
    s.pattern(255, 1, groups=[1, 3])
    out.append(s)

    # Random mixes under backpressure
    for _ in range(4):
        s = Session(rng, rng.randint(0, 2), rng.choice([1, 64, 65, 128, 200, 256]),
                    rng.randint(1, 4), (rng.randrange(64), rng.randrange(2)),
                    take=rng.choice([25, 50, 90]), push=rng.choice([30, 60, 100]))
        for _ in range(4):
            s.pattern(rng.choice([1, 63, 64, 65, 127, 129, 192, 193, 255, 256]), rng.randint(1, 6))
        out.append(s)
    return out


def test_slices_model():
    # 193 chains: four clusters, the last one bit wide
    assert clusters_per_slice(193) == 4
    assert slices_of([MASK64] * 4, 193) == [(1 << 193) - 1]
    assert slices_of([MASK64] * 4, 256) == [(1 << 256) - 1]
    assert slices_of([MASK64], 1) == [1]


def test_slice_assembler():
    rng = random.Random(333)
    all_sessions = sessions(rng)
    binary = sim.build("profile_assembler", "tb_slice_assembler",
                       [str(sim.ROOT / s) for s in SOURCES])
    path = binary.parent / "sessions.hex"
    path.write_text("".join(s.text() for s in all_sessions))
    # Without holds the slices are those of release 1.3
    assert all(s.held_blocks == 0 and s.slices == s.plain_slices for s in all_sessions)
    out = sim.run(binary, [f"+sessions={path}"])
    assert f"{len(all_sessions)} sessions checked" in out
    for n, s in enumerate(all_sessions):
        if not s.stop and not s.reset:
            assert f"session {n}: {len(s.slices)} slices" in out
