"""Hold groups, hold blocks and the LBIST hold rate of the tester build against reference-model cases."""

import hashlib
import json
import pathlib
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dv import sim  # noqa: E402
from dv.top import lnl_tb_cases, lnl_tb_run  # noqa: E402

CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "top_holds.json").read_text())
# Figures of the release 1.3 case as the release 1.3 model wrote them
RELEASE_1_3 = CASES.pop("release_1_3_figures")
CASE_DIR = sim.BUILD_ROOT / "top" / "holds"

VALUE_FLAGS = ("lbist", "setup", "hold", "pipe", "watchdog", "abort_cycle", "capture_codes", "swap_geometry",
               "diagnose", "dense_fail", "raw_fail", "striped_fail", "lbist_hold", "budget", "hold_entry_bits",
               "cubes")
SWITCHES = ("swap", "compare", "split_swap", "toggle_aware", "hold_beside_last_cell", "refused_commit", "fail_last")

ERROR_TIMEOUT = 5
ERROR_ABORT = 6
REG_LBIST = 0x008
REG_CELL = 0x088
REG_FAIL = 0x090
LBIST_HOLD_LSB = 28
CELL_HOLD = 0x80
CELL_INVERTED = 0x40

# Cases that fail against the RTL, with the failure they show
KNOWN_FAILURES = {}


def known(name):
    reason = KNOWN_FAILURES.get(name)
    return [pytest.mark.xfail(reason=reason, strict=True)] if reason else []


def marked(*names):
    return [pytest.param(name, marks=known(name)) for name in names]


def write_case(spec, out):
    return lnl_tb_cases.write_model_case(spec, out, VALUE_FLAGS, SWITCHES)


def case(name, suffix="", **changes):
    """A named case, or a variant of it with changed options, written once per run."""
    label = f"{name}_{suffix}" if suffix else name
    spec = {**CASES[name], **changes}
    return sim.shared(f"top_holds_{label}", lambda: write_case(spec, CASE_DIR / label))


@pytest.fixture(scope="module")
def design():
    return lnl_tb_run.build_design()


def status_of(case_dir):
    return json.loads((case_dir / "status.json").read_text())


def holds_of(case_dir):
    return status_of(case_dir)["holds"]


def config_writes(case_dir):
    writes = []
    for line in (case_dir / "config.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "write":
            writes.append((int(fields[1], 16), int(fields[2], 16)))
    return writes


def cell_entries(case_dir):
    """The 32 cell entries of the first profile written."""
    words = {}
    for address, data in config_writes(case_dir):
        if REG_CELL <= address < REG_CELL + 8 and address not in words:
            words[address] = data
    return [words[REG_CELL + i // 4] >> 8 * (i % 4) & 0xFF for i in range(32)]


def stream_loads(case_dir, lbist, patterns):
    return [(case_dir / f"load_{lbist + i}.txt").read_text() for i in range(patterns)]


def stream_words(case_dir):
    return [line.split()[1] for line in (case_dir / "stream.txt").read_text().splitlines()]


def clean(status):
    assert not status["error_code"] and status["pass"] and status["x_violations"] == 0, status


def run(design, case_dir, **options):
    lnl_tb_run.run_case(design, case_dir, **options)


# Hold groups in mid-pattern, across a slice and a pattern boundary, after a
# swap that changes the chain count, and at chain counts 1, 64, 65 and 200
GROUP_CORNERS = {
    "holds_c256_l16_groups": ("mid_pattern", "across_slice", "across_pattern"),
    "holds_c130_l16_swap_c200": ("after_swap",),
    "holds_c1_l24_groups": ("across_slice", "across_pattern"),
    "holds_c64_l16_groups": ("mid_pattern", "across_slice"),
    "holds_c65_l16_groups": ("mid_pattern", "across_slice"),
    "holds_c200_l16_groups": ("mid_pattern", "across_slice"),
}


@pytest.mark.parametrize("name", marked(*GROUP_CORNERS))
def test_top_hold_groups(design, name):
    corners = GROUP_CORNERS[name]
    case_dir = case(name)
    holds = holds_of(case_dir)
    assert all(holds[corner] for corner in corners), holds
    clean(status_of(case_dir))
    run(design, case_dir)


# The same hold stream with a hold as its first cluster, alone and after LBIST
# phases of different N and k: its stream-phase loads are the same every time
HANDOVER = {"holds_c130_l12_first_n0": 0, "holds_c130_l12_first_n2_k0": 2, "holds_c130_l12_first_n3_k2": 3,
            "holds_c130_l12_first_n5_k3": 5}


@pytest.mark.parametrize("name", marked(*HANDOVER))
def test_top_hold_first_cluster_after_lbist(design, name):
    case_dir = case(name)
    reference = case("holds_c130_l12_first_n0")
    patterns = CASES[name]["patterns"]
    assert holds_of(case_dir)["first_cluster"]
    assert stream_words(case_dir) == stream_words(reference)
    assert stream_loads(case_dir, HANDOVER[name], patterns) == stream_loads(reference, 0, patterns)
    clean(status_of(case_dir))
    run(design, case_dir)


# Hold blocks in failed clusters of every block count from 1 to 8, and a hold
# block whose codeword crosses a channel word between two raw blocks
BLOCK_CASES = ("holds_c65_l12_blocks_c85", "holds_c77_l12_blocks_c93", "holds_c101_l12_blocks_c117",
               "holds_c109_l12_blocks_c128")


def test_top_hold_block_counts_reached():
    counts = {}
    for name in BLOCK_CASES:
        for blocks, seen in holds_of(case(name))["blocks_by_count"].items():
            counts[int(blocks)] = counts.get(int(blocks), 0) + seen
    assert sorted(counts) == list(range(1, 9)), counts


@pytest.mark.parametrize("name", marked(*BLOCK_CASES))
def test_top_hold_blocks(design, name):
    case_dir = case(name)
    assert holds_of(case_dir)["hold_blocks"]
    clean(status_of(case_dir))
    run(design, case_dir)


@pytest.mark.parametrize("name", marked("holds_c256_l16_block_straddle"))
def test_top_hold_block_straddling_words(design, name):
    case_dir = case(name)
    assert holds_of(case_dir)["straddling_hold_blocks"]
    clean(status_of(case_dir))
    run(design, case_dir)


# A hold entry beside the last selectable cell (31, inverted), and hold
# entries whose tap and polarity bits are set and must be ignored
@pytest.mark.parametrize("name", marked("holds_c130_l16_beside_cell_31"))
def test_top_hold_beside_last_cell(design, name):
    case_dir = case(name)
    entries = cell_entries(case_dir)
    assert entries[30] & CELL_HOLD and entries[31] & CELL_INVERTED and not entries[31] & CELL_HOLD, entries
    holds = holds_of(case_dir)
    assert holds["groups_by_index"].get("30") and holds["groups_by_index"].get("31"), holds
    clean(status_of(case_dir))
    run(design, case_dir)


@pytest.mark.parametrize("name", marked("holds_c130_l16_entry_tap_polarity"))
def test_top_hold_entry_tap_and_polarity_ignored(design, name):
    case_dir = case(name)
    entries = cell_entries(case_dir)
    held = [entry for entry in entries if entry & CELL_HOLD]
    assert held and all(entry & 0x7F == 0x7F for entry in held), entries
    assert holds_of(case_dir)["hold_groups"]
    clean(status_of(case_dir))
    run(design, case_dir)


# A commit refused for hold_block equal to fail_block (reason 7) with no
# profile active, so CTRL.start is refused, and again while a profile is
# active, which then runs the session
@pytest.mark.parametrize("name", marked("holds_c130_l12_refused_commit"))
def test_top_hold_block_commit_refused(design, name):
    case_dir = case(name)
    lines = (case_dir / "config.txt").read_text().splitlines()
    polls = [line for line in lines if line.startswith("poll 041") and line.endswith("0000f103")]
    assert polls == ["poll 041 00005100 0000f103", "poll 041 00007100 0000f103", "poll 041 00007100 0000f103"]
    assert lines.index("refused 001 00000001") < lines.index("write 001 00000001")
    clean(status_of(case_dir))
    run(design, case_dir)


# LOS with hold groups in the launch slice, with no scan-enable stage and with four
@pytest.mark.parametrize("name", marked("holds_c256_l16_los_pipe0", "holds_c256_l16_los_pipe4"))
def test_top_hold_in_launch_slice(design, name):
    case_dir = case(name)
    assert holds_of(case_dir)["launch_slices"]
    clean(status_of(case_dir))
    run(design, case_dir)


# A diagnosis pattern and top-up patterns with holds after an LBIST phase at k = 1
@pytest.mark.parametrize("name", marked("holds_c200_l16_topup_diagnose"))
def test_top_hold_topup_and_diagnosis(design, name):
    case_dir = case(name)
    holds = holds_of(case_dir)
    assert holds["diagnose_patterns"] and holds["topup_patterns"], holds
    clean(status_of(case_dir))
    run(design, case_dir)


# A watchdog stop, an abort and a core reset while the assembler places the
# longest hold group
STOP_CASE = "holds_c64_l24_stops"


def stop_cycle(fraction):
    first, last = holds_of(case(STOP_CASE))["longest_group_ready"]
    assert last - first >= 24, (first, last)
    return first + int((last - first) * fraction)


@pytest.mark.parametrize("kind,code,fraction", [("watchdog", ERROR_TIMEOUT, 0.25), ("abort", ERROR_ABORT, 0.5)])
def test_top_stop_in_hold_group(design, kind, code, fraction):
    cycle = stop_cycle(fraction)
    option = {"watchdog": cycle} if kind == "watchdog" else {"abort_cycle": cycle}
    case_dir = case(STOP_CASE, kind, **option)
    status = status_of(case_dir)
    first, last = holds_of(case(STOP_CASE))["longest_group_ready"]
    assert status["error_code"] == code and first <= status["error_cycle"] <= last, status
    # the next session starts from a cleared R with a hold as its first cluster
    run(design, case_dir, scenario="two_sessions", next_case=case("holds_c130_l12_first_n0"))


def test_top_core_reset_in_hold_group(design):
    run(design, case(STOP_CASE), scenario="core_reset", event_offset=stop_cycle(0.75),
        next_case=case("holds_c130_l12_first_n0"))


# LBIST at k = 1, 2 and 3 with the model's golden signatures
@pytest.mark.parametrize("name", marked("holds_c193_l12_lbist_k1", "holds_c193_l12_lbist_k2",
                                        "holds_c193_l12_lbist_k3"))
def test_top_lbist_hold_rate(design, name):
    case_dir = case(name)
    k = CASES[name]["lbist_hold"]
    lbist = [data for address, data in config_writes(case_dir) if address == REG_LBIST]
    assert lbist and lbist[-1] >> LBIST_HOLD_LSB & 3 == k
    status = status_of(case_dir)
    reference = status_of(case("holds_c193_l12_lbist_k0"))
    assert status["lbist_misr"] != reference["lbist_misr"] and status["cycles"] == reference["cycles"]
    clean(status)
    run(design, case_dir)


def digest(paths):
    return hashlib.sha256(b"".join(path.read_bytes() for path in paths)).hexdigest()[:16]


# A release 1.3 stream, with no hold entry and no hold block, and LBIST at k = 0,
# written and run as release 1.3 wrote and ran it
@pytest.mark.parametrize("name", marked(RELEASE_1_3["case"]))
def test_top_release_1_3_stream_unchanged(design, name):
    case_dir = case(name)
    status = status_of(case_dir)
    patterns = CASES[name]["lbist"] + CASES[name]["patterns"]
    seen = dict(case=name, cycles=status["cycles"], misr=status["misr"], lbist_misr=status["lbist_misr"],
                stream_bits=status["stream_bits"], stream=digest([case_dir / "stream.txt"]),
                loads=digest([case_dir / f"load_{n}.txt" for n in range(patterns)]),
                events=digest([case_dir / "events.txt"]))
    assert seen == RELEASE_1_3
    writes = config_writes(case_dir)
    assert not any(data & 0x80808080 for address, data in writes if REG_CELL <= address < REG_CELL + 8)
    assert not any(data >> 16 for address, data in writes if address == REG_FAIL)
    assert all(data >> LBIST_HOLD_LSB & 3 == 0 for address, data in writes if address == REG_LBIST)
    assert not holds_of(case_dir)["hold_groups"] and not holds_of(case_dir)["hold_blocks"]
    clean(status_of(case_dir))
    run(design, case_dir)


# LBIST.hold: reset value, every k written and read back, a write refused in
# a session and taken after it
def test_top_lbist_hold_register(design):
    case_dir = case("holds_c193_l12_lbist_k2")
    shifts = [int(line.split()[1]) for line in (case_dir / "events.txt").read_text().splitlines()
              if line.startswith("shift ")]
    run(design, case_dir, scenario="lbist_hold_register", event_offset=shifts[0])
