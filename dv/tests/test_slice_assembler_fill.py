"""Slice assembler fill forecast over head and next command kinds and FIFO counts."""

import collections
import itertools
import random

from dv import sim
from test_slice_assembler import GROUP, LITERAL, PATTERN

LATE = 4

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
    "dv/unit/assembler/tb_fill_forecast.sv",
]

HEADS = ([("group", left, done) for left in (1, 2, 3, 4, 7) for done in (0, 2)]
         + [("literal", 1, 0)] + [("pattern", k, 0) for k in (1, 2, 3, 4)])
NEXTS = [None, ("group", 1), ("group", 2), ("group", 5), ("literal", 1), ("pattern", 0)]
LATER = (0, 1, 2, 3, 5)


def chain_count(clusters):
    return 64 * clusters - 5


def clusters_of(count):
    return (count + 63) // 64


def given(entry, done=0):
    kind, count, _ = entry
    if kind == GROUP:
        return count - done
    return 1 if kind == LITERAL else 0


def forecast(clusters, fill_index, head_done, hold_full, entries):
    """Fill cycles as the specification defines them, over every entry present."""
    if hold_full:
        return 0
    pattern_head = bool(entries) and entries[0][0] == PATTERN
    slice_clusters = clusters_of(entries[0][2]) if pattern_head else clusters
    lacking = slice_clusters - fill_index
    supply = sum(given(e, head_done if n == 0 else 0) for n, e in enumerate(entries))
    if supply < lacking:
        return LATE
    return min(lacking + pattern_head, LATE)


def well_formed(clusters, fill_index, head_done, entries):
    """Pattern commands only on slice boundaries, never two in a row."""
    shape, position, previous = clusters, fill_index, None
    for n, entry in enumerate(entries):
        if entry[0] == PATTERN:
            if position % shape or previous == PATTERN or (n == 0 and head_done):
                return False
            shape, position = clusters_of(entry[2]), 0
        else:
            position += given(entry, head_done if n == 0 else 0)
        previous = entry[0]
    return True


def entry_of(rng, name, count):
    if name == "group":
        return (GROUP, count, 0)
    if name == "literal":
        return (LITERAL, 1, 0)
    return (PATTERN, 0, chain_count(count or rng.randint(1, 4)))


def cases(rng):
    out = []
    for head, nxt, later, clusters in itertools.product(HEADS, NEXTS, LATER, (1, 2, 3, 4)):
        for fill_index in range(clusters):
            name, count, done = head
            entries = [entry_of(rng, name, count + done)]
            if nxt:
                entries.append(entry_of(rng, *nxt))
            for _ in range(later if nxt else 0):
                entries.append(rng.choice([(LITERAL, 1, 0), (GROUP, rng.randint(1, 6), 0)]))
            if not well_formed(clusters, fill_index, done, entries):
                continue
            prefix = (fill_index - done) % clusters + clusters * rng.randint(0, 1)
            out.append((clusters, prefix, done, 0, fill_index, entries))

    # A full take slot forecasts zero whatever the FIFO holds
    for head, nxt, clusters in itertools.product(HEADS, NEXTS, (1, 2, 3, 4)):
        name, count, _ = head
        entries = [entry_of(rng, name, count)] + ([entry_of(rng, *nxt)] if nxt else [])
        if well_formed(clusters, 0, 0, entries):
            out.append((clusters, clusters, 0, 1, 0, entries))
    # A head group whose last placed cluster completed a slice leaves that
    # slice in the take slot at the check, so it forecasts zero too
    return [(c, p, d, h, forecast(c, f, d, h or (d and f == 0), e), e) for c, p, d, h, f, e in out]


def text(all_cases):
    lines = []
    for clusters, prefix, done, hold, expected, entries in all_cases:
        lines.append(f"{clusters} {prefix} {done} {hold} {expected} {len(entries)}")
        lines += [f"{kind} {count} {chains}" for kind, count, chains in entries]
    return "\n".join(lines) + "\n"


def test_forecast_model():
    # A pattern command at the head takes a cycle and places nothing
    assert forecast(4, 0, 0, 0, [(PATTERN, 0, chain_count(1)), (LITERAL, 1, 0)]) == 2
    # The group at the head gives what is left of it
    assert forecast(4, 1, 2, 0, [(GROUP, 4, 0), (LITERAL, 1, 0)]) == 3
    assert forecast(4, 1, 2, 0, [(GROUP, 4, 0)]) == LATE
    assert forecast(2, 1, 0, 1, []) == 0


def test_fill_forecast_table():
    rng = random.Random(1221)
    all_cases = cases(rng)
    spread = collections.Counter(c[4] for c in all_cases)
    assert all(spread[f] > 20 for f in range(LATE + 1)), spread
    short = sum(1 for c in all_cases if len(c[5]) < 2)
    assert short > 20

    binary = sim.build("fill_forecast", "tb_fill_forecast", [str(sim.ROOT / s) for s in SOURCES])
    path = binary.parent / "fill_cases.txt"
    path.write_text(text(all_cases))
    out = sim.run(binary, [f"+cases={path}"])
    assert f"{len(all_cases)} cases checked, {short} with the next entry as noise" in out
