"""Slice assembler: sessions after a stop in mid-pattern and after a reset."""

import random

from dv import sim
from test_slice_assembler import PATTERN, SOURCES, Session


def test_lbist_session_after_stop_in_mid_pattern():
    rng = random.Random(417)

    # Each stop lands on another slice of an LBIST pattern, so the next LBIST
    # session must begin its first pattern at slice zero
    sessions = []
    for stop in (5, 6, 7, 9):
        first = Session(rng, 3, 64, 4, (40, 1), take=100, push=100, stop=stop)
        first.pattern(64, 2)
        second = Session(rng, 2, 64, 4, (63, 1), take=100, push=100)
        second.pattern(64, 2)
        sessions += [first, second]

    binary = sim.build("profile_assembler_restart", "tb_slice_assembler",
                       [str(sim.ROOT / s) for s in SOURCES])
    path = binary.parent / "sessions.hex"
    path.write_text("".join(s.text() for s in sessions))
    out = sim.run(binary, [f"+sessions={path}"])
    assert f"{len(sessions)} sessions checked" in out
    for n in range(1, len(sessions), 2):
        assert f"session {n}: {len(sessions[n].slices)} slices" in out


def test_stream_shape_after_reset():
    rng = random.Random(1301)

    # Until a pattern command arrives, a stream after reset is placed as
    # full 256-chain slices
    first = Session(rng, 0, 1, 1, (0, 0), take=100, push=100, reset=12)
    first.pattern(129, 4)
    second = Session(rng, 0, 1, 1, (0, 0), take=80, push=90)
    second.pattern(256, 3)
    assert second.commands[0][0] == PATTERN
    del second.commands[0]
    second.pattern(65, 2)

    binary = sim.build("profile_assembler_restart", "tb_slice_assembler",
                       [str(sim.ROOT / s) for s in SOURCES])
    path = binary.parent / "sessions_shape.hex"
    path.write_text(first.text() + second.text())
    out = sim.run(binary, [f"+sessions={path}"])
    assert "2 sessions checked" in out
    assert f"session 1: {len(second.slices)} slices" in out
