"""Slice assembler holds: the last-slice register and the block merge against a spec model."""

import random
import re

from dv import sim
from test_slice_assembler import MASK64, SOURCES, Session, clusters_per_slice, lbist_refresh

SESSION_LINE = re.compile(r"session (\d+): (\d+) slices, (\d+) clusters in (\d+) cycles")


def run_sessions(name, sessions):
    """Run sessions through the bench; return {session: (slices, clusters, cycles)}."""
    binary = sim.build("profile_assembler", "tb_slice_assembler",
                       [str(sim.ROOT / s) for s in SOURCES])
    path = binary.parent / f"{name}.hex"
    path.write_text("".join(s.text() for s in sessions))
    out = sim.run(binary, [f"+sessions={path}"])
    assert f"{len(sessions)} sessions checked" in out
    done = {int(m[0]): tuple(int(v) for v in m[1:]) for m in SESSION_LINE.findall(out)}
    for n, s in enumerate(sessions):
        if not s.stop and not s.reset:
            assert done[n][0] == len(s.slices), f"session {n}"
    return done


def chains(data, low, high):
    """Bits low to high - 1 of a slice."""
    return (data >> low) & ((1 << (high - low)) - 1)


def test_refresh_rule():
    # Block b reads cells 40 + b, 48 + b and 56 + b in that order
    assert lbist_refresh(0, 0) == 0xFF
    assert lbist_refresh(0, 1) == 0
    assert lbist_refresh(1 << 40 | 1 << 47, 1) == 0x81
    assert lbist_refresh(1 << 40 | 1 << 47, 2) == 0
    assert lbist_refresh(1 << 40 | 1 << 48 | 1 << 56 | 1 << 41 | 1 << 49, 3) == 0x01
    assert lbist_refresh(1 << 40 | 1 << 48 | 1 << 41 | 1 << 49, 2) == 0x03
    assert lbist_refresh(MASK64, 3) == 0xFF


def test_hold_groups_at_each_chain_count():
    rng = random.Random(1401)
    sessions = []
    for count in (1, 64, 65, 100, 256):
        k = clusters_per_slice(count)

        # The stream opens on a hold group, which places zeros. A hold group
        # then runs over slices, ends one pattern and goes on in the next.
        s = Session(rng, 0, count, 1, (0, 0), take=100, push=100)
        s.pattern(count, 3, groups=[(k, 1), 1, (2 * k - 1, 1)])
        s.pattern(count, 2, groups=[(k + 1, 1)])
        s.pattern(count, 3, groups=[1, (k + 1, 1)])
        s.pattern(count, 4, hold_groups=0.5, hold_blocks=0.4)
        assert s.slices[0] == 0
        sessions.append(s)

        # The same mixes under backpressure
        s = Session(rng, 0, count, 1, (0, 0), take=rng.choice([30, 60]), push=rng.choice([40, 80]))
        for _ in range(3):
            s.pattern(count, rng.randint(1, 5), hold_groups=0.4, hold_blocks=0.3)
        sessions.append(s)
    assert all(s.held_blocks for s in sessions)
    run_sessions("holds_counts", sessions)


def test_hold_repeats_the_cluster_before():
    # At 64 chains or less a held cluster repeats the one placed just before
    rng = random.Random(1402)
    s = Session(rng, 0, 1, 1, (0, 0), take=100, push=100)
    s.pattern(64, 6, groups=[1, (2, 1), 1, (2, 1)])
    s.pattern(37, 4, groups=[1, (3, 1)])
    assert s.slices[1] == s.slices[2] == s.slices[0] != 0
    assert s.slices[4] == s.slices[5] == s.slices[3]
    assert s.slices[7] == s.slices[8] == s.slices[9] == s.slices[6] & ((1 << 37) - 1)
    run_sessions("holds_repeat", [s])


def test_geometry_change_keeps_upper_chains():
    rng = random.Random(1403)
    s = Session(rng, 0, 1, 1, (0, 0), take=90, push=90)
    s.pattern(256, 2)
    upper = s.slices[-1]
    s.pattern(65, 2)
    middle = s.slices[-1]
    s.pattern(256, 1, groups=[(4, 1)])

    # Chains 0 to 64 come from the 65-chain pattern, the rest from the one before
    assert chains(s.slices[-1], 0, 65) == chains(middle, 0, 65)
    assert chains(s.slices[-1], 65, 256) == chains(upper, 65, 256)

    # Down to one chain and up to 100: chains 1 to 63 keep what the 65-chain
    # pattern placed
    s.pattern(1, 2)
    one = s.slices[-1]
    s.pattern(100, 2, groups=[(1, 1), 1, (2, 1)])
    assert chains(s.slices[-2], 0, 1) == one
    assert chains(s.slices[-2], 1, 64) == chains(middle, 1, 64)
    assert s.slices[-1] == s.slices[-2]

    # A short last cluster writes only its width: 193 chains and then 255
    s.pattern(255, 1)
    wide = s.slices[-1]
    s.pattern(193, 1)
    s.pattern(255, 1, groups=[(4, 1)])
    assert chains(s.slices[-1], 193, 255) == chains(wide, 193, 255)
    run_sessions("holds_geometry", [s])


def test_lbist_hold_rates():
    rng = random.Random(1404)
    sessions = []
    for k in range(4):
        for count, length in ((1, 3), (100, 2), (256, 2)):
            s = Session(rng, 2, count, length, (rng.randrange(64), rng.randrange(2)),
                        take=rng.choice([60, 100]), push=100, hold_rate=k)
            lbist = len(s.slices)
            if k == 0:
                assert s.held_blocks == 0 and s.slices == s.plain_slices
            else:
                assert s.held_blocks != 0 and s.slices != s.plain_slices

            # The reseed clears the register, so a hold group after it places zeros
            s.pattern(count, 2, groups=[(clusters_per_slice(count), 1)])
            assert s.slices[lbist] == 0
            sessions.append(s)
    run_sessions("holds_lbist", sessions)


def test_start_clears_last_slice():
    rng = random.Random(1405)
    sessions = []

    # A session that ends, one that stops and one that is reset, each
    # followed by a session whose first placement is held
    first = Session(rng, 0, 1, 1, (0, 0), take=100, push=100)
    first.pattern(256, 3, hold_blocks=0.2)
    second = Session(rng, 0, 1, 1, (0, 0), take=100, push=100)
    second.pattern(256, 2, groups=[(4, 1)])
    third = Session(rng, 1, 128, 2, (7, 1), take=80, push=90, stop=25, hold_rate=1)
    third.pattern(128, 6)
    fourth = Session(rng, 0, 1, 1, (0, 0), take=100, push=100)
    fourth.pattern(100, 2, groups=[(2, 1)])
    fifth = Session(rng, 0, 1, 1, (0, 0), take=100, push=100, reset=20)
    fifth.pattern(256, 8)
    sixth = Session(rng, 2, 256, 2, (3, 0), take=100, push=100, hold_rate=3)
    sixth.pattern(64, 1)
    sessions = [first, second, third, fourth, fifth, sixth]
    assert second.slices[0] == 0 and fourth.slices[0] == 0

    # The first LBIST slice at k = 3 is mostly held, and every held block is zero
    assert sixth.slices[0] != sixth.plain_slices[0]
    assert sixth.slices[0] & ~sixth.plain_slices[0] == 0
    run_sessions("holds_start", sessions)


def test_holds_cost_no_cycles():
    # Twin sessions with the same commands, one with holds and one without,
    # take the same cycles, and the one without holds gives release 1.3 slices
    def build(with_holds):
        rng = random.Random(1406)
        chooser = random.Random(1407)
        hold_groups = 0.4 if with_holds else 0.0
        hold_blocks = 0.3 if with_holds else 0.0
        out = []
        for patterns, count in ((0, 1), (2, 65), (1, 256), (3, 200)):
            s = Session(rng, patterns, count, 2, (63, 1), take=rng.choice([50, 100]),
                        push=rng.choice([60, 100]), hold_rate=3 if with_holds else 0)
            for _ in range(4):
                s.pattern(rng.choice([1, 64, 65, 129, 256]), rng.randint(1, 4),
                          hold_groups=hold_groups, hold_blocks=hold_blocks, chooser=chooser)
            out.append(s)
        return out

    plain = build(False)
    held = build(True)
    assert [s.commands for s in plain] == [
        [c[:7] + (0, 0) for c in s.commands] for s in held]
    assert all(s.held_blocks == 0 and s.slices == s.plain_slices for s in plain)
    assert all(a.plain_slices == b.plain_slices for a, b in zip(plain, held))
    assert all(s.held_blocks for s in held)
    assert run_sessions("holds_twin_plain", plain) == run_sessions("holds_twin_held", held)
