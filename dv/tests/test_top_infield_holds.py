"""In-field build: hold groups, hold blocks and the LBIST hold rate, at zero deviation against the model."""

import hashlib
import json
import pathlib
import sys
from types import SimpleNamespace

import numpy as np
import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv import sim  # noqa: E402
from dv.top_infield import lnl_tb_infield_cases, lnl_tb_infield_run  # noqa: E402
from lnl_model import decoder, prpg  # noqa: E402
from lnl_model.profile import CLUSTER_WIDTH, MAX_CHAINS, cluster_widths  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_infield_holds.json").read_text())
# Cycles, signatures and digests of infield_c200_l24_release_1_3 as the
# release 1.3 model gave them
RELEASE_1_3 = CASES.pop("release_1_3_figures")
CASE_DIR = lnl_tb_infield_run.CASE_DIR

# Cases that fail against the RTL, with the failure they show
KNOWN_FAILURES = {}

BLOCK_BITS = 8
WORD_BITS = 64
HELD = 0xFF
HEADER_SWAP = 1 << 14

REG_LBIST = 0x008
REG_LBIST_SEED = 0x00C
REG_CELL = 0x088
REG_FAIL = 0x090
REG_GEOMETRY = 0x091
LBIST_HOLD_LSB = 28
# LFSR cells that decide block b of an LBIST cluster, the first k of them
LBIST_DECISION_CELLS = (40, 48, 56)


def known(name):
    reason = KNOWN_FAILURES.get(name)
    return [pytest.mark.xfail(reason=reason, strict=False)] if reason else []


def cases_marked(names):
    return [pytest.param(name, marks=known(name)) for name in names]


# Stream walk

def cell_holds(profile):
    return list(profile.hold) + [False] * (32 - len(profile.hold))


def hold_block_index(profile):
    return profile.hold_block if profile.hold_block_enable else None


def stream_value(bits, position, width):
    """A codeword window, first stream bit most significant, zero past the end."""
    value = 0
    for i in range(width):
        bit = int(bits[position + i]) if position + i < len(bits) else 0
        value = value << 1 | bit
    return value


def raw_value(bits, position, width):
    return sum(int(bits[position + i]) << i for i in range(width))


def stream_holds(bits, profiles, actions):
    """Walk the decoder's actions over the stream bits. Each codeword is looked
    up again in its profile's code, so the hold groups and hold blocks named
    here come from the stream itself: per stream pattern, the block mask M of
    every cluster placed, the groups and the failed clusters."""
    tables = {}
    bank = 0
    profile = profiles[0]
    position = 0
    patterns, groups, failed = [], [], []
    hold = False
    leftover = SimpleNamespace(hold=False, size=0)
    blocks = []

    def index_at(at):
        if id(profile) not in tables:
            tables[id(profile)] = profile.code().table()[0]
        return int(tables[id(profile)][stream_value(bits, at, 16)])

    for action in actions:
        if action.invalid:
            break
        kind = action.kind
        if kind == decoder.HEADER:
            header = raw_value(bits, position, 32)
            if header & HEADER_SWAP:
                bank += 1
                profile = profiles[bank]
            widths = cluster_widths(profile.chain_count)
            patterns.append(SimpleNamespace(chain_count=profile.chain_count, per_slice=len(widths),
                                            widths=widths, clusters=profile.chain_length * len(widths),
                                            masks=[], swapped=bool(header & HEADER_SWAP)))
        elif kind == decoder.CONTINUATION:
            current = patterns[-1]
            groups.append(SimpleNamespace(pattern=len(patterns) - 1, start=len(current.masks), run=action.command,
                                          size=leftover.size, hold=leftover.hold, continued=True))
            current.masks += [HELD if leftover.hold else 0] * action.command
        elif kind == decoder.CELL:
            hold = cell_holds(profile)[index_at(position)]
        elif kind == decoder.FAIL_CELL:
            blocks = []
        elif kind == decoder.LENGTH:
            current = patterns[-1]
            size = 1 << profile.log2_len[index_at(position)]
            groups.append(SimpleNamespace(pattern=len(patterns) - 1, start=len(current.masks), run=action.command,
                                          size=size, hold=hold, continued=False))
            current.masks += [HELD if hold else 0] * action.command
            leftover = SimpleNamespace(hold=hold, size=size - action.command)
        elif kind in decoder.BLOCK_KINDS:
            index = index_at(position)
            blocks.append(SimpleNamespace(position=position, bits=action.bits, held=index == hold_block_index(profile),
                                          raw=index == profile.fail_block))
            if kind == decoder.LAST_BLOCK:
                current = patterns[-1]
                mask = sum(1 << b for b, block in enumerate(blocks) if block.held)
                failed.append(SimpleNamespace(pattern=len(patterns) - 1, position=len(current.masks), blocks=blocks,
                                              mask=mask))
                current.masks.append(mask)
        position += action.bits
    return SimpleNamespace(patterns=patterns, groups=groups, failed=failed, bits=position)


def held_groups(walk):
    return [group for group in walk.groups if group.hold]


def group_shapes(walk):
    """Which corners the hold groups of a stream reach."""
    shapes = dict(mid_pattern=0, across_slice=0, across_pattern=0, after_swap=0, first_cluster=0)
    for group in held_groups(walk):
        pattern = walk.patterns[group.pattern]
        first, last = group.start // pattern.per_slice, (group.start + group.run - 1) // pattern.per_slice
        length = pattern.clusters // pattern.per_slice
        if first > 0 and last < length - 1:
            shapes["mid_pattern"] += 1
        if first != last:
            shapes["across_slice"] += 1
        if group.continued:
            shapes["across_pattern"] += 1
        if pattern.swapped and group.pattern > 0 \
                and walk.patterns[group.pattern - 1].chain_count != pattern.chain_count:
            shapes["after_swap"] += 1
        if group.pattern == 0 and group.start == 0:
            shapes["first_cluster"] += 1
    return shapes


def failed_shapes(walk):
    """Failed clusters with a hold block, by their block count, and hold
    blocks whose codeword crosses a stream word between two raw blocks."""
    by_blocks = {}
    straddling = 0
    for cluster in walk.failed:
        if cluster.mask:
            by_blocks[len(cluster.blocks)] = by_blocks.get(len(cluster.blocks), 0) + 1
        for before, block, after in zip(cluster.blocks, cluster.blocks[1:], cluster.blocks[2:]):
            crosses = block.position // WORD_BITS != (block.position + block.bits - 1) // WORD_BITS
            if block.held and crosses and before.raw and after.raw:
                straddling += 1
    return by_blocks, straddling


# Case files

def read_loads(name, count):
    loads = []
    for index in range(count):
        path = CASE_DIR / name / f"load_{index}.txt"
        rows = [int(line, 16) for line in path.read_text().split()]
        loads.append([[row >> chain & 1 for chain in range(MAX_CHAINS)] for row in rows])
    return loads


def config_writes(name):
    writes = []
    for line in (CASE_DIR / name / "config.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "write":
            writes.append((int(fields[1], 16), int(fields[2], 16)))
    return writes


def first_write(writes, address):
    return next(data for a, data in writes if a == address)


def check_stream_merge(walk, loads):
    """Held bits of the stream phase against the last-slice register R,
    tracked over the loads in placement order from zeros."""
    last = np.zeros(MAX_CHAINS, dtype=np.uint8)
    for pattern, rows in zip(walk.patterns, loads):
        for row, slice_bits in enumerate(rows):
            slice_bits = np.array(slice_bits, dtype=np.uint8)
            for k, width in enumerate(pattern.widths):
                mask = pattern.masks[row * pattern.per_slice + k]
                for b in range(-(-width // BLOCK_BITS)):
                    if mask >> b & 1:
                        low = CLUSTER_WIDTH * k + BLOCK_BITS * b
                        high = min(low + BLOCK_BITS, CLUSTER_WIDTH * k + width)
                        assert (slice_bits[low:high] == last[low:high]).all(), (row, k, b)
            last[:pattern.chain_count] = slice_bits[:pattern.chain_count]


def lbist_loads(writes, patterns):
    """LBIST loads from the case's own register writes, by the specification's rules."""
    seed = first_write(writes, REG_LBIST_SEED) | first_write(writes, REG_LBIST_SEED + 1) << 32
    lbist = first_write(writes, REG_LBIST)
    tap, inverted, k = lbist >> 16 & 0x3F, lbist >> 22 & 1, lbist >> LBIST_HOLD_LSB & 3
    geometry = first_write(writes, REG_GEOMETRY)
    chain_count, length = geometry & 0x1FF, geometry >> 16 & 0x7FF
    widths = cluster_widths(chain_count)
    state = seed & prpg.MASK
    last = [0] * MAX_CHAINS
    loads = []
    for _ in range(patterns):
        rows = []
        for _ in range(length):
            row = [0] * MAX_CHAINS
            for position, width in enumerate(widths):
                generated = prpg.cluster(state, tap, inverted)
                for j in range(width):
                    chain = CLUSTER_WIDTH * position + j
                    refresh = all(state >> (cell + j // BLOCK_BITS) & 1 for cell in LBIST_DECISION_CELLS[:k])
                    row[chain] = generated >> j & 1 if refresh else last[chain]
                    last[chain] = row[chain]
                state = prpg.lfsr_step(state)
            rows.append(row)
        loads.append(rows)
    return loads


def loads_digest(loaded):
    digest = hashlib.sha256()
    for rows in loaded:
        digest.update(np.asarray(rows, dtype=np.uint8).tobytes())
    return digest.hexdigest()[:16]


def generate(name, spec):
    """Write one case; return what the tests assert on."""
    result = lnl_tb_infield_cases.write_case(spec, CASE_DIR / name)
    _, encoding, _ = lnl_tb_infield_cases.make_session(spec)
    session = result.session
    walk = stream_holds(encoding.bits, encoding.profiles, session.decoded.actions)
    timing = result.timing
    lbist = spec.get("lbist", 0)
    slices = [pattern.length for pattern in session.patterns]
    kept = not spec.get("light", False)
    return name, SimpleNamespace(
        error_code=result.error_code, error_cycle=timing.error_cycle, passed=result.passed, cycles=result.cycles,
        misr_final=session.misr_final, misr_lbist=session.misr_lbist, walk=walk,
        stream=hashlib.sha256(np.asarray(encoding.bits, dtype=np.uint8).tobytes()).hexdigest()[:16],
        stream_bits=len(encoding.bits), loads=loads_digest(session.loaded) if kept else None,
        stream_loads=loads_digest(session.loaded[lbist:]) if kept else None,
        ready_cycles=list(timing.ready_cycles), lbist_slices=sum(slices[:lbist]), slices=slices,
        complete=[pattern.complete for pattern in session.patterns])


cases, design = lnl_tb_infield_run.module_fixtures("top_infield_holds_cases", CASES, generate)


def run(design, name, **options):
    return lnl_tb_infield_run.run_case(design, CASE_DIR / name, **options)


def check_case_files(name, outcome):
    """The case's own loads against the hold rules, LBIST and stream phase."""
    spec = CASES[name]
    lbist = spec.get("lbist", 0)
    complete = sum(outcome.complete)
    loads = read_loads(name, complete)
    assert all(len(pattern.masks) == pattern.clusters for pattern in outcome.walk.patterns[:complete - lbist])
    if lbist:
        assert loads[:lbist] == lbist_loads(config_writes(name), lbist)
    check_stream_merge(outcome.walk, loads[lbist:])


# Hold groups in mid-pattern, across a slice and a pattern boundary, after a
# swap that raises the chain count, and at chain counts 1, 64, 65 and 200
@pytest.mark.parametrize("name,corners", [
    ("infield_c256_l16_hold_groups", ("mid_pattern", "across_slice")),
    ("infield_c130_l16_hold_swap_c200", ("after_swap", "across_pattern")),
    ("infield_c1_l24_hold_groups", ("across_slice", "across_pattern", "first_cluster")),
    ("infield_c64_l16_hold_groups", ("mid_pattern", "across_slice")),
    ("infield_c65_l16_hold_groups", ("mid_pattern", "across_slice", "across_pattern")),
    ("infield_c200_l16_hold_groups", ("mid_pattern", "across_slice", "across_pattern", "first_cluster")),
])
def test_infield_hold_groups(design, cases, name, corners):
    outcome = cases[name]
    shapes = group_shapes(outcome.walk)
    assert all(shapes[corner] for corner in corners), shapes
    assert outcome.passed and not outcome.error_code
    check_case_files(name, outcome)
    run(design, name)


# The same hold stream with its hold as the first cluster, after LBIST phases
# of different N and k and with N = 0: the stream phase loads alike
HANDOVER = ["infield_c130_l12_hold_first_n0", "infield_c130_l12_hold_first_n2_k0",
            "infield_c130_l12_hold_first_n3_k2", "infield_c130_l12_hold_first_n5_k3"]


@pytest.mark.parametrize("name", cases_marked(HANDOVER))
def test_infield_hold_first_cluster_after_lbist(design, cases, name):
    outcome = cases[name]
    reference = cases[HANDOVER[0]]
    assert group_shapes(outcome.walk)["first_cluster"]
    assert (outcome.stream, outcome.stream_loads) == (reference.stream, reference.stream_loads)
    assert outcome.passed and not outcome.error_code
    check_case_files(name, outcome)
    run(design, name)


# Hold blocks in failed clusters of every block count from 1 to 8, and a hold
# block whose codeword crosses an AXI word between two raw blocks
BLOCK_CASES = ["infield_c65_l12_hold_blocks_swap_c85", "infield_c77_l12_hold_blocks_swap_c93",
               "infield_c101_l12_hold_blocks_swap_c117", "infield_c109_l12_hold_blocks_swap_c128"]


def test_infield_hold_block_counts_reached(cases):
    counts = {}
    for name in BLOCK_CASES:
        for blocks, seen in failed_shapes(cases[name].walk)[0].items():
            counts[blocks] = counts.get(blocks, 0) + seen
    assert sorted(counts) == list(range(1, 9)), counts


@pytest.mark.parametrize("name", cases_marked(BLOCK_CASES))
def test_infield_hold_blocks(design, cases, name):
    outcome = cases[name]
    assert outcome.passed and not outcome.error_code
    check_case_files(name, outcome)
    run(design, name)


# The encoder gives the hold block the shortest codeword of its streams,
# which cannot cross a word, so this one is written by hand
HANDMADE = "infield_c130_l16_handmade_holds"


def test_infield_hold_block_straddling_words(design, cases):
    outcome = cases[HANDMADE]
    assert failed_shapes(outcome.walk)[1]
    assert outcome.passed and not outcome.error_code
    check_case_files(HANDMADE, outcome)
    run(design, HANDMADE)


# A hold entry beside the last selectable cell (31, inverted), and a hold
# entry whose tap and polarity bits are set and must be ignored
@pytest.mark.parametrize("name,index", [(HANDMADE, 30), ("infield_c130_l16_hold_entry_tap_polarity", None)])
def test_infield_hold_entry_placement(design, cases, name, index):
    outcome = cases[name]
    words = [data for address, data in config_writes(name) if REG_CELL <= address < REG_CELL + 8]
    entries = [words[i // 4] >> 8 * (i % 4) & 0xFF for i in range(32)]
    holds = [i for i, entry in enumerate(entries) if entry & 0x80]
    assert holds, entries
    if index is not None:
        assert index in holds and entries[31] & 0x40 and not entries[31] & 0x80, entries
    else:
        assert any(entries[i] & 0x7F for i in holds), entries
    assert held_groups(outcome.walk)
    assert outcome.passed and not outcome.error_code
    check_case_files(name, outcome)
    run(design, name)


# Commits refused for the chain count (reason 5) and then for hold_block equal
# to fail_block (reason 7), CTRL.start refused with no committed profile, the
# profile put right and activated, a refused commit that keeps it, and the session
def test_infield_hold_block_commit_refused(design, cases):
    name = "infield_c130_l12_refused_commit"
    lines = (CASE_DIR / name / "config.txt").read_text().splitlines()
    refusals = [line.split()[2] for line in lines if line.startswith("poll 041") and line.endswith("0000f103")]
    assert refusals == ["00005100", "00007100", "00007100"], refusals
    assert "refused 001 00000001" in lines
    assert cases[name].passed
    run(design, name)


# A diagnosis pattern and top-up patterns with holds after LBIST
def test_infield_hold_topup_and_diagnosis(design, cases):
    name = "infield_c200_l16_hold_topup_diagnose"
    outcome = cases[name]
    diagnosed = [int(index) for index in CASES[name]["diagnose"].split(",")]
    holding = {group.pattern for group in held_groups(outcome.walk)}
    assert set(diagnosed) <= holding and holding - set(diagnosed), holding
    assert outcome.passed and not outcome.error_code
    check_case_files(name, outcome)
    run(design, name)


# A watchdog stop, an abort and a core reset while the assembler places the
# longest hold group, each at its own point of the group
STOP_BASE = "infield_c64_l24_hold_stops"


def longest_hold_group(outcome):
    """Cycles in which the assembler completes the slices of the longest hold group."""
    walk = outcome.walk
    group = max(held_groups(walk), key=lambda g: g.run)
    pattern = walk.patterns[group.pattern]
    before = outcome.lbist_slices + sum(p.clusters // p.per_slice for p in walk.patterns[:group.pattern])
    first = before + group.start // pattern.per_slice
    last = before + (group.start + group.run - 1) // pattern.per_slice
    assert last - first >= 3, (first, last)
    return outcome.ready_cycles[first:last + 1]


def stop_cycle(outcome, fraction):
    ready = longest_hold_group(outcome)
    return ready[int(len(ready) * fraction)]


# WATCHDOG keeps its value across sessions, so the session after a stop writes it as 0
RESTART = f"{HANDOVER[0]}_watchdog_off"


def stop_cases():
    outcome = generate(STOP_BASE, CASES[STOP_BASE])[1]
    specs = {f"{STOP_BASE}_watchdog": {**CASES[STOP_BASE], "watchdog": stop_cycle(outcome, 0.25)},
             f"{STOP_BASE}_abort": {**CASES[STOP_BASE], "abort": stop_cycle(outcome, 0.5)},
             RESTART: {**CASES[HANDOVER[0]], "watchdog": 0}}
    return outcome, lnl_tb_infield_run.write_cases(specs, generate)


@pytest.mark.parametrize("kind,code", [("watchdog", 5), ("abort", 6)])
def test_infield_stop_in_hold_group(design, kind, code):
    base, stopped = sim.shared("top_infield_hold_stops", stop_cases)
    outcome = stopped[f"{STOP_BASE}_{kind}"]
    ready = longest_hold_group(base)
    assert outcome.error_code == code and ready[0] <= outcome.error_cycle <= ready[-1]
    # the next session starts from a cleared R with a hold as its first cluster
    run(design, f"{STOP_BASE}_{kind}", scenario="two_sessions", second=CASE_DIR / RESTART)


def test_infield_core_reset_in_hold_group(design):
    base, _ = sim.shared("top_infield_hold_stops", stop_cases)
    run(design, STOP_BASE, scenario="reset_capture", event_offset=stop_cycle(base, 0.75))


# LBIST at k = 1, 2 and 3 with the model's golden signatures, and an
# LBIST-only session at k = 3
@pytest.mark.parametrize("name", cases_marked(["infield_c193_l12_lbist_k1", "infield_c193_l12_lbist_k2",
                                               "infield_c193_l12_lbist_k3", "infield_c193_l12_lbist_only_k3"]))
def test_infield_lbist_hold_rate(design, cases, name):
    outcome = cases[name]
    assert outcome.passed and not outcome.error_code
    check_case_files(name, outcome)
    run(design, name)


# Key-on session at k = 2, reduced: every pulse checked, then only the counts.
# Holds change no timing and LBIST never stalls, so it takes as many cycles as
# the same session at k = 0.
@pytest.mark.parametrize("name", ["infield_c256_l16_keyon_k2", "infield_c256_l16_keyon_k2_counted"])
def test_infield_keyon_session_at_k2(design, cases, name):
    assert cases[name].cycles == cases["infield_c256_l16_keyon_k0"].cycles
    assert cases[name].misr_lbist != cases["infield_c256_l16_keyon_k0"].misr_lbist
    run(design, name)


# A release 1.3 stream (no hold entry, no hold block) with LBIST at k = 0
# takes the cycles, loads and signatures that release 1.3 gave
def test_infield_release_1_3_stream_unchanged(design, cases):
    name = "infield_c200_l24_release_1_3"
    outcome = cases[name]
    writes = config_writes(name)
    assert not any(data & 0x80808080 for address, data in writes if REG_CELL <= address < REG_CELL + 8)
    assert not any(data >> 16 for address, data in writes if address == REG_FAIL)
    assert first_write(writes, REG_LBIST) >> LBIST_HOLD_LSB & 3 == 0
    seen = dict(cycles=outcome.cycles, misr_final=f"{outcome.misr_final:016x}",
                misr_lbist=f"{outcome.misr_lbist:016x}", stream_bits=outcome.stream_bits, stream=outcome.stream,
                loads=outcome.loads, passed=outcome.passed)
    assert seen == RELEASE_1_3
    run(design, name)


# LBIST.hold: reset value, every k written and read back, a write refused in
# a session, and taken again after done
def test_infield_lbist_hold_register(design, cases):
    name = "infield_c130_l12_lbist_hold_register"
    run(design, name, scenario="lbist_hold_register", event_offset=60)
