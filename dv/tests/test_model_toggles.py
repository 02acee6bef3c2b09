import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cases, power, toggles  # noqa: E402
from lnl_model.capture import XSourceCapture  # noqa: E402
from lnl_model.session import run_session  # noqa: E402


def loop_toggles(result):
    """The same count, cell by cell and pulse by pulse in plain Python."""
    timing = result.timing
    patterns = result.patterns
    counts = result.loaded_chain_counts
    partition = result.config.chains
    polarity = result.config.polarity
    rows = max(p.length for p in patterns)
    chains = 256

    def inverts(chain, link):
        return link in partition.links.get(chain, ())

    first = {}
    for pattern, cycle, _ in timing.captures:
        first[pattern] = min(cycle, first.get(pattern, cycle))
    captures = sorted((cycle, pattern) for pattern, cycle in first.items())

    value = [[0] * rows for _ in range(chains)]
    known = [[False] * rows for _ in range(chains)]
    count, length = counts[0], patterns[0].length
    out = []
    taken = 0
    for pulse, load, unload in timing.shifts:
        while taken < len(captures) and captures[taken][0] < pulse:
            pattern = captures[taken][1]
            count, length = counts[pattern], patterns[pattern].length
            values, unknown = result.captured[pattern]
            for chain in range(chains):
                for cell in range(rows):
                    inside = chain < count and cell < length
                    row = length - 1 - cell
                    value[chain][cell] = int(values[row][chain]) if inside else value[chain][cell]
                    known[chain][cell] = inside and not unknown[row][chain]
            taken += 1

        pattern = unload[0] if unload else None
        feedback = pattern is not None and patterns[pattern].diagnose and \
            unload[1] < (patterns[pattern].passes - 1) * patterns[pattern].length
        following = counts[captures[taken][1]] if taken < len(captures) else count
        toggled = 0
        for chain in range(chains):
            if feedback:
                bit = value[chain][length - 1] ^ inverts(chain, length) ^ (polarity >> chain & 1)
                bit_known = chain < count and known[chain][length - 1]
            else:
                bit = int(result.slices[load[0]][load[1]][chain]) if load else 0
                bit_known = chain < following
            new_value = [bit] + value[chain][:-1]
            new_known = [bit_known] + known[chain][:-1]
            new_value = [v ^ inverts(chain, cell) for cell, v in enumerate(new_value)]
            if chain < count:
                for cell in range(length):
                    if known[chain][cell] and new_known[cell] and new_value[cell] != value[chain][cell]:
                        toggled += 1
            value[chain], known[chain] = new_value, new_known
        out.append((pulse, toggled))
    return out


def session(*options):
    """A session of the case tool, run with X sources on its --x-chains."""
    args = cases.case_parser().parse_args(["top", "--capture", "standin", "--out", "unused", *options])
    _, config, encoding, capture = cases.make_session(args)
    if args.resolved_x_chains:
        capture = XSourceCapture(args.resolved_x_chains)
    return run_session(config, encoding.bits, encoding.profiles, capture=capture, report_errors=True,
                       abort_cycle=args.abort_cycle)


SESSIONS = {
    "plain": ["--seed", "3", "--chains", "20", "--length", "6", "--patterns", "3"],
    "lbist_overlap": ["--seed", "4", "--chains", "70", "--length", "5", "--patterns", "3", "--lbist", "2"],
    "x_chains": ["--seed", "5", "--chains", "40", "--length", "7", "--patterns", "4", "--x-chains", "3,17,38",
                 "--capture-codes", "0,2"],
    "swap_geometry": ["--seed", "6", "--chains", "30", "--length", "6", "--patterns", "4", "--swap",
                      "--swap-geometry", "50:6"],
    "swap_shorter": ["--seed", "7", "--chains", "50", "--length", "8", "--patterns", "4", "--swap",
                     "--swap-geometry", "20:4", "--compare"],
    "diagnosis": ["--seed", "8", "--chains", "35", "--length", "5", "--patterns", "3", "--diagnose", "1",
                  "--invert", "2:0,2:3,9:5,30:2", "--x-chains", "4"],
    "diagnosis_wrong_polarity": ["--seed", "9", "--chains", "20", "--length", "4", "--patterns", "2",
                                 "--diagnose", "all", "--invert", "1:1", "--polarity", "0,5"],
    "abort": ["--seed", "10", "--chains", "24", "--length", "6", "--patterns", "3", "--abort-cycle", "150"],
}


@pytest.mark.parametrize("name", sorted(SESSIONS))
def test_toggles_match_a_cell_loop(name):
    result = session(*SESSIONS[name])
    counted = toggles.session_toggles(result)
    assert [pulse for pulse, _ in counted] == [pulse for pulse, _, _ in result.timing.shifts]
    assert counted == loop_toggles(result)
    assert sum(count for _, count in counted) > 0


def test_shift_of_known_and_unknown_cells():
    links = np.zeros((5, 256), dtype=bool)
    cells = toggles.ScanCells(4, links, 1, 4)
    cells.values[:, 0] = [1, 0, 1, 1]
    cells.unknown[:, 0] = False
    known = np.zeros(256, dtype=bool)
    known[0] = True
    # 1011 becomes 0101 from cell 0 up: cells 0, 1 and 2 change
    assert cells.shift(np.zeros(256, dtype=bool), known) == 3
    assert cells.values[:, 0].tolist() == [0, 1, 0, 1]

    # 0101 becomes 1010, and an unknown cell 1 drops its own pair and the
    # pair of cell 2, which it feeds, so only cells 0 and 3 count
    cells.unknown[1, 0] = True
    assert cells.shift(np.ones(256, dtype=bool), known) == 2


def test_inverting_link_and_geometry():
    links = np.zeros((5, 256), dtype=bool)
    links[2, 7] = True
    cells = toggles.ScanCells(4, links, 8, 3)
    cells.unknown[:] = False
    # chain 7 holds zeros, and the link into cell 2 turns the shifted 0 into 1
    assert cells.shift(np.zeros(256, dtype=bool), np.ones(256, dtype=bool)) == 1
    # the link keeps cell 2 at 1, cell 3 lies past the chain length and
    # chain 9 past the count
    cells.values[3, 0] = True
    cells.values[0, 9] = True
    assert cells.shift(np.zeros(256, dtype=bool), np.ones(256, dtype=bool)) == 0
    assert cells.values[3, 0] == 0 and cells.values[1, 9] == 1


def test_recirculating_passes_cover_every_pass_but_the_last():
    result = session(*SESSIONS["diagnosis"])
    pattern = result.patterns[1]
    passes = toggles.recirculating_passes(result)
    assert len(passes) == pattern.passes - 1
    pulses = [pulse for pulse, _, unload in result.timing.shifts if unload and unload[0] == 1]
    for number, (first, last) in enumerate(passes):
        assert (first, last) == (pulses[number * pattern.length], pulses[(number + 1) * pattern.length - 1])


def window_counts(result):
    """Counts of a plain session of one geometry from windows of each chain's
    bit sequence: the cells from the scan-out end back to cell 0, then every
    bit the following shifts bring in. A shift changes exactly the cells whose
    neighbour towards scan_in differs, so its count is the number of differing
    neighbours in a window of chain_length + 1 bits. Every cell is unknown at
    the session start."""
    config = result.config
    assert config.chains.plain, "the window count takes a partition without links or defects"
    lengths = {pattern.length for pattern in result.patterns}
    assert len(lengths) == 1, "the window count takes patterns of one chain length"
    length = lengths.pop()
    assert not any(pattern.diagnose for pattern in result.patterns), "diagnosis unloads are not counted here"
    chains = result.loaded_chain_counts[0]
    assert all(count == chains for count in result.loaded_chain_counts)

    values = np.zeros((length, chains), dtype=bool)
    known = np.zeros((length, chains), dtype=bool)
    counts = []
    scan_in = []

    def run_series():
        nonlocal values, known
        if not scan_in:
            return
        sequence = np.concatenate([values, np.array(scan_in, dtype=bool)])
        sure = np.concatenate([known, np.ones((len(scan_in), chains), dtype=bool)])
        differ = ((sequence[1:] != sequence[:-1]) & sure[1:] & sure[:-1]).sum(axis=1)
        total = np.concatenate([[0], np.cumsum(differ)])
        shifts = np.arange(len(scan_in))
        counts.extend((total[shifts + length] - total[shifts]).tolist())
        values, known = sequence[len(scan_in):], sure[len(scan_in):]
        scan_in.clear()

    zeros = np.zeros(chains, dtype=bool)
    for _, load, unload in result.timing.shifts:
        if load is not None:
            pattern, shift = load
            scan_in.append(np.asarray(result.slices[pattern][shift][:chains], dtype=bool))
        else:
            shift = None
            scan_in.append(zeros)
        if load is not None and shift == length - 1:
            run_series()
            captured, unknown = result.captured[pattern]
            values = np.asarray(captured, dtype=bool)[:, :chains].copy()
            known = ~np.asarray(unknown, dtype=bool)[:, :chains]
    run_series()
    return counts


# Plain sessions of one geometry, counted a second way
@pytest.mark.parametrize("name", ["plain", "lbist_overlap", "x_chains"])
def test_toggles_match_window_counts(name):
    result = session(*SESSIONS[name])
    assert window_counts(result) == [count for _, count in toggles.session_toggles(result)]
    counts, owners = power.shift_toggles(result)
    assert len(counts) == len(owners) == len(result.timing.shifts)
