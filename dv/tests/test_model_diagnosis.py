import json
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cases, compactor, cubes, infield
from lnl_model.capture import XSourceCapture
from lnl_model.decoder import EXPECT_WORD, decode
from lnl_model.ingress import FillingIngress
from lnl_model.partition import Defect, Partition, parse_links
from lnl_model.predictor import SessionPattern, predict
from lnl_model.profile import DEFAULT_DESCRIPTOR, Descriptor, Header, diagnosis_passes
from lnl_model.session import SessionConfig, apply_capture, build_stream, run_session

STREAM_SEED, LBIST_SEED = cubes.seeds()
DESCRIPTORS = [DEFAULT_DESCRIPTOR, Descriptor(los=True).word()] + [DEFAULT_DESCRIPTOR] * 14


def session(chains=40, length=8, patterns=4, diagnose=(1,), compare=(), lbist=0, partition=None, polarity=None,
            capture=None, pipe=0, los=False, ingress=None, **options):
    stream = cubes.uniform_cubes(patterns, chains, length, 5)
    for i, cube in enumerate(stream):
        cube.diagnose = i in diagnose
        cube.compare = i in compare
        cube.capture_code = int(los)
    config = SessionConfig(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=lbist, pipe=pipe,
                           descriptors=DESCRIPTORS, partition=partition, chain_polarity=polarity)
    extra = {"capture": capture} if capture else {}
    encoding = build_stream(stream, config, **extra)
    return run_session(config, encoding.bits, encoding.profiles, ingress=ingress, **extra, **options), encoding


def unload_pulses(result, pattern):
    return [pulse for pulse, _, unload in result.timing.shifts if unload and unload[0] == pattern]


# Header bit 17 and the expect section

def test_header_bit_17_round_trip():
    header = Header(seq=5, capture_code=3, mask_mode=2, compare=True, diagnose=True)
    word = header.word()
    assert word >> 17 & 1 and (word >> 18) & 0x3FF == 0
    parsed, valid = Header.parse(word)
    assert valid and parsed == header
    # the check nibble covers bit 17
    assert not Header.parse(word ^ 1 << 17)[1]
    for bit in range(18, 28):
        assert not Header.parse(word ^ 1 << bit)[1]
        body = (word ^ 1 << bit) & 0x0FFFFFFF
        check = 0xA
        for nibble in range(7):
            check ^= body >> 4 * nibble & 0xF
        # bits 20:18 hold the test-point entry, 27:21 are reserved
        parsed, valid = Header.parse(body | check << 28)
        assert valid == (bit < 21)
        if valid:
            assert parsed.tp_entry == 1 << (bit - 18)


@pytest.mark.parametrize("chains", [1, 16, 17, 40, 200])
def test_stream_carries_the_diagnose_bit_and_g_by_l_expect_words(chains):
    result, encoding = session(chains=chains, length=6, patterns=3, diagnose=(1, 2), compare=(1,))
    records = result.decoded.records
    assert [r.diagnose for r in records] == [False, True, True]
    passes = -(-chains // 16)
    assert [len(words) for words in result.decoded.expect] == [0, passes * 6, 0]
    assert [len(words) for words in encoding.expect] == [0, passes * 6, 0]
    assert sum(a.kind == EXPECT_WORD for a in result.decoded.actions) == passes * 6
    assert result.decoded.expect == encoding.expect
    # the decoder rebuilds the same stream from the bits alone
    again = decode(encoding.bits, encoding.profiles, STREAM_SEED)
    assert [r.diagnose for r in again.records] == [False, True, True]


def test_passes_of_each_chain_count():
    assert [diagnosis_passes(c) for c in (1, 15, 16, 17, 32, 33, 200, 255, 256)] == [1, 1, 1, 2, 2, 3, 13, 16, 16]


# Schedule

@pytest.mark.parametrize("pipe,los", [(0, False), (4, True)])
def test_diagnosis_unload_alone_in_back_to_back_passes(pipe, los):
    result, _ = session(chains=40, length=8, patterns=4, diagnose=(1,), pipe=pipe, los=los,
                        ingress=FillingIngress())
    timing = result.timing
    pattern = 1
    passes = 3
    unloads = [(pulse, unload[1]) for pulse, load, unload in timing.shifts if unload and unload[0] == pattern]
    assert [u for _, u in unloads] == list(range(passes * 8))
    pulses = [pulse for pulse, _ in unloads]
    first, last = pulses[0], pulses[-1]

    # no shift of another pattern, no capture and no scan-enable edge between the passes
    assert all(b - a == 4 for a, b in zip(pulses, pulses[1:]))
    assert not [s for s in timing.shifts if first <= s[0] <= last and (s[1] or s[2][0] != pattern)]
    assert not [c for _, c, _ in timing.captures if first <= c <= last]
    assert not [e for e in timing.scan_enable if first < e[0] <= last]

    # the next pattern loads alone right after the last pass
    after = [s for s in timing.shifts if s[0] > last]
    assert after[0][0] == last + 4 and after[0][1] == (2, 0) and after[0][2] is None
    loads = [s for s in after if s[1] and s[1][0] == 2]
    assert all(s[2] is None for s in loads)
    assert timing.registers["SHIFTS"] == timing.shift_ticks
    assert timing.registers["PATTERNS"] == 4


def test_diagnosis_unload_needs_no_record_of_the_next_pattern():
    # hand-made actions: the next header comes only after the diagnosis unload could start
    pattern = SessionPattern(2, 1, False, False, True, Descriptor(), passes=2, diagnose=True)
    last = SessionPattern(2, 1, False, True, True, Descriptor())
    ordinary = SessionPattern(2, 1, False, False, True, Descriptor())
    from lnl_model.decoder import Action, CELL, HEADER, LENGTH, PATTERN_COMMAND
    actions = [Action(HEADER, 32, PATTERN_COMMAND, record=1), Action(CELL, 1), Action(LENGTH, 1, 2),
               Action(HEADER, 32, PATTERN_COMMAND, record=1), Action(CELL, 1), Action(LENGTH, 1, 2)]

    def first_unload(first):
        # the second header arrives late, 200 cycles into the session
        from lnl_model.ingress import ScriptedIngress
        ingress = ScriptedIngress({1: 34, 200: 34})
        timing = predict(actions, [first, last], 4, 4, ingress=ingress)
        return [pulse for pulse, _, unload in timing.shifts if unload == (0, 0)][0]

    assert first_unload(pattern) < 100
    assert first_unload(ordinary) > 200


def test_compare_diagnosis_pops_one_expect_word_per_shift_and_stalls_on_them():
    result, _ = session(chains=200, length=16, patterns=2, diagnose=(1,), compare=(1,))
    timing = result.timing
    pulses = unload_pulses(result, 1)
    assert len(pulses) == 13 * 16
    # 32 expect bits per shift against 16 channel bits per tick
    gaps = np.diff(pulses) // 4
    assert gaps.max() == 2 and timing.stall_ticks > 100
    assert result.passed and not result.expect_mismatches


def test_stop_in_mid_pass_counts_pulsed_shifts_only():
    clean, encoding = session(chains=40, length=8, patterns=3, diagnose=(1,), compare=(1,))
    pulses = unload_pulses(clean, 1)
    abort = pulses[12] - 1
    config = clean.config
    stopped = run_session(config, encoding.bits, encoding.profiles, report_errors=True, abort_cycle=abort)
    timing = stopped.timing
    assert timing.error_code == 6
    assert unload_pulses(stopped, 1) == pulses[:13]
    assert timing.registers["PATTERNS"] == 1
    assert [r for r in stopped.rotations if r[0] == 1] == [(1, 0), (1, 1)]
    events = [e for _, e in cases.rotate_events(stopped)]
    assert events == [f"rotate {pulses[7] + 1} 1 0"]


# Outputs

def test_bypass_shows_one_chain_per_output():
    rng = np.random.default_rng(3)
    rows = rng.integers(0, 2, (5, 256)).astype(bool)
    unknown = np.zeros_like(rows)
    unknown[2, 37] = True
    mask = 1 << 36 | 1 << 255
    for group in range(16):
        words, x_words = compactor.bypass(rows, mask, group, unknown)
        for j in range(5):
            for r in range(16):
                chain = 16 * group + r
                shown = rows[j, chain] and not (mask >> chain & 1) and not unknown[j, chain]
                assert (words[j] >> r & 1) == shown
                assert (x_words[j] >> r & 1) == (unknown[j, chain] and not mask >> chain & 1)


def test_last_pass_of_200_chains_reads_zero_above_output_7():
    result, _ = session(chains=200, length=4, patterns=2, diagnose=(0,))
    words = result.unload_words[0]
    assert len(words) == 13 * 4
    assert all(w >> 8 == 0 for w in words[12 * 4:])
    assert any(w & 0xFF for w in words[12 * 4:])


def test_worked_example_defect_at_chain_37_cell_100():
    """200 chains of 1,024 cells, defect in chain 37 cell 100: pass 2, output 5, shift 923."""
    chains = Partition(defects=[Defect(1, 37, 100)])
    result, _ = session(chains=200, length=1024, patterns=2, diagnose=(1,), compare=(1,), partition=chains,
                        ingress=FillingIngress())
    assert len(result.decoded.expect[1]) == 13_312
    assert len(unload_pulses(result, 1)) == 13_312
    assert result.expect_mismatches == [(1, 923, 1 << 5, 2, 1)]
    first, second = cases.fail_log_words(result.expect_mismatches[0])
    assert first == 1 << 31 | 923 << 16 | 1 << 5
    assert second == 1 | 2 << 16 | 1 << 20
    assert not result.passed and result.misr_final != result.golden_final


# Inverting links and the polarity

def chain_walk(cells, links, length, scan_in):
    """One chain, one bit at a time: returns scan_out before the shift and the new cells."""
    out = cells[-1] ^ (length in links)
    new = [scan_in ^ (0 in links)] + [cells[k - 1] ^ (k in links) for k in range(1, length)]
    return out, new


def test_loads_and_unloads_cross_the_links():
    length = 7
    links = {0, 3, 7}
    chains = parse_links(",".join(f"5:{k}" for k in links))
    rng = np.random.default_rng(4)
    slices = rng.integers(0, 2, (length, 256)).astype(np.uint8)
    cells = [0] * length
    for j in range(length):
        _, cells = chain_walk(cells, links, length, int(slices[j, 5]))
    loaded = chains.load(slices)
    assert [int(loaded[length - 1 - m, 5]) for m in range(length)] == cells
    assert np.array_equal(np.delete(loaded, 5, axis=1), np.delete(slices, 5, axis=1))

    captured = rng.integers(0, 2, (length, 256)).astype(bool)
    cells = [int(captured[length - 1 - m, 5]) for m in range(length)]
    outs = []
    for _ in range(length):
        out, cells = chain_walk(cells, links, length, 0)
        outs.append(out)
    assert [int(v) for v in chains.unload(captured)[:, 5]] == outs
    assert chains.parity(length)[5] == 1 and chains.parity(6)[5] == 0


@pytest.mark.parametrize("polarity", ["matching", "wrong"])
def test_recirculation_against_a_bit_walk(polarity):
    length, count, passes = 6, 40, 3
    text = "3:0,3:6,20:2,21:1,21:4,22:6,35:3"
    chains = parse_links(text)
    links = {}
    for item in text.split(","):
        c, k = (int(v) for v in item.split(":"))
        links.setdefault(c, set()).add(k)
    value = chains.parity_word(length)
    if polarity == "wrong":
        value ^= 1 << 20 | 1 << 7
    rng = np.random.default_rng(8)
    captured = rng.integers(0, 2, (length, 256)).astype(bool)
    captured[:, count:] = False
    reads, checked = chains.recirculate(captured, passes, value, count)

    for c in range(count):
        cells = [int(captured[length - 1 - m, c]) for m in range(length)]
        feedback = value >> c & 1
        walked = []
        for rotation in range(passes):
            for _ in range(length):
                out = cells[-1] ^ (length in links.get(c, ()))
                scan_in = 0 if rotation == passes - 1 else out ^ feedback
                _, cells = chain_walk(cells, links.get(c, set()), length, scan_in)
                walked.append(out)
        assert [int(v) for v in reads[:, c]] == walked, c
    # a wrong bit complements the chain in odd passes
    for c in (7, 20):
        assert np.array_equal(reads[length:2 * length, c], ~reads[:length, c]) == (polarity == "wrong")
        assert np.array_equal(reads[2 * length:, c], reads[:length, c])
    assert np.array_equal(reads[length:2 * length, 21], reads[:length, 21])
    assert checked == [0, 1]


def test_matching_polarity_passes_and_wrong_polarity_logs_odd_passes():
    links = "17:0,17:5,19:8,21:3,21:8,40:2"
    matching, _ = session(chains=48, length=8, patterns=3, diagnose=(1, 2), compare=(1,), lbist=1,
                          partition=parse_links(links), polarity=parse_links(links).parity_word(8))
    assert matching.passed and not matching.expect_mismatches
    assert matching.rotations == [(2, 0), (2, 1), (3, 0), (3, 1)]

    # chain 19 (pass 1) inverts once, so a zero polarity bit complements it in pass 1
    wrong, _ = session(chains=48, length=8, patterns=3, diagnose=(1, 2), compare=(1,), lbist=1,
                       partition=parse_links(links), polarity=parse_links(links).parity_word(8) ^ 1 << 19)
    assert [e[3:] for e in wrong.expect_mismatches] == [(1, 1)] * 8
    assert [e[2] for e in wrong.expect_mismatches] == [1 << 3] * 8
    assert [e[1] for e in wrong.expect_mismatches] == list(range(8))
    assert wrong.rotations == matching.rotations
    # the pattern without compare changes the signature only
    assert wrong.misr_final != wrong.golden_final and wrong.misr_lbist == wrong.golden_lbist
    assert (wrong.timing.registers, wrong.chan_out[0][0]) == (matching.timing.registers, matching.chan_out[0][0])


def test_defect_in_an_lbist_pattern_changes_the_lbist_signature():
    chains = Partition(defects=[Defect(0, 3, 2)])
    result, _ = session(chains=40, length=8, patterns=2, diagnose=(), lbist=2, partition=chains)
    assert result.misr_lbist != result.golden_lbist and not result.passed
    assert not result.expect_mismatches


def test_defect_flips_every_capture_pulse_of_its_domain():
    rows = np.zeros((4, 256), dtype=np.uint8)

    def copy_left(values, unknown):
        # each capture shifts the cells one chain up, so a flip spreads
        return np.roll(values, 1, axis=1), unknown

    two = Descriptor(domain_en=0b0001, pulses=[2, 1, 1, 1])
    values, _ = apply_capture(copy_left, rows, two, 256, flips=[(1, 3)])
    assert values[1, 3] and values[1, 4] and values[1].sum() == 2
    values, _ = apply_capture(copy_left, rows, Descriptor(domain_en=0b0010), 256, flips=[(1, 3)])
    assert not values.any()


# X rule

def test_unmasked_x_chain_in_a_diagnosis_pattern_without_compare_is_flagged():
    capture = XSourceCapture([21])
    flagged, _ = session(chains=40, length=8, patterns=2, diagnose=(0,), capture=capture)
    assert {u // 8 for p, u in flagged.x_violations if p == 0} == {1}
    compared, _ = session(chains=40, length=8, patterns=2, diagnose=(0,), compare=(0,), capture=capture)
    assert not [v for v in compared.x_violations if v[0] == 0]
    assert not compared.expect_mismatches


# Case files

def test_diagnosis_case_files(tmp_path):
    out = tmp_path / "case"
    cases.main(["top", "--seed", "4", "--chains", "40", "--length", "8", "--patterns", "4", "--lbist", "1",
                "--compare", "--capture", "standin", "--diagnose", "1,2", "--invert", "3:0,3:5,20:8",
                "--polarity", "19,20", "--defect", "3:25:6", "--out", str(out)])
    status = json.loads((out / "status.json").read_text())
    assert status["diagnose_patterns"] == 2 and status["diagnose_pattern_numbers"] == [2, 3]
    assert status["diagnose_passes"] == 6
    assert (out / "partition.txt").read_text().splitlines() == ["invert 3 0", "invert 3 5", "invert 20 8",
                                                                "defect 3 25 6"]
    config = [line.split() for line in (out / "config.txt").read_text().splitlines()]
    polarity = {op[1]: op[2] for op in config if op[0] == "write" and 0x060 <= int(op[1], 16) <= 0x067}
    assert polarity == {"060": "00180000", **{f"06{i}": "00000000" for i in range(1, 8)}}

    # chain 19 is complemented in pass 1 of the compare pattern, eight entries
    final = [line.split() for line in (out / "final.txt").read_text().splitlines()]
    log1 = [int(op[2], 16) for op in final if op[:2] == ["read", "031"]]
    assert log1 == [2 | 1 << 16 | 1 << 20] * 8 and status["diagnose_mismatches"] == 8
    assert sum(op[:3] == ["write", "001", "00000008"] for op in final) == 8
    assert not status["pass"] and status["fail"]

    events = (out / "events.txt").read_text().splitlines()
    rotates = [e.split() for e in events if e.startswith("rotate")]
    assert [r[2:] for r in rotates] == [["2", "0"], ["2", "1"], ["3", "0"], ["3", "1"]]
    shifts = {int(e.split()[1]) for e in events if e.startswith("shift")}
    assert all(int(r[1]) - 1 in shifts for r in rotates)
    loads = {int(e.split()[2]) for e in events if e.startswith("load")}
    assert loads == {0, 1, 2, 3, 4}


def test_plain_case_writes_no_diagnosis_files(tmp_path):
    out = tmp_path / "case"
    cases.main(["top", "--seed", "4", "--chains", "40", "--length", "8", "--patterns", "2", "--capture",
                "standin", "--out", str(out)])
    status = json.loads((out / "status.json").read_text())
    assert not (out / "partition.txt").exists() and "diagnose_patterns" not in status
    assert not [line for line in (out / "config.txt").read_text().splitlines() if " 06" in line[:10]]


def test_infield_failure_log_registers_carry_pass_and_diagnose():
    chains = Partition(defects=[Defect(1, 37, 100)])
    stream = cubes.uniform_cubes(2, 40, 128, 5)
    stream[1].diagnose = stream[1].compare = True
    config = SessionConfig(stream_seed=STREAM_SEED, partition=chains)
    encoding = build_stream(stream, config)
    setup = infield.StreamSetup(words=-(-len(encoding.bits) // 64), period=1, delay=8)
    result = infield.run_infield(config, encoding.bits, encoding.profiles, setup)
    assert result.failed and result.error_code == 0
    assert result.registers["FAIL_LOG0"] == 1 << 31 | 27 << 16 | 1 << 5
    assert result.registers["FAIL_LOG1"] == 1 | 2 << 16 | 1 << 20


def test_geometry_change_after_a_diagnosis_pattern(tmp_path):
    out = tmp_path / "case"
    cases.main(["top", "--seed", "5", "--chains", "64", "--length", "16", "--patterns", "4", "--swap",
                "--swap-geometry", "40:8", "--diagnose", "1", "--compare", "--capture", "standin",
                "--out", str(out)])
    status = json.loads((out / "status.json").read_text())
    assert status["pass"] and status["diagnose_passes"] == 4
    events = [line.split() for line in (out / "events.txt").read_text().splitlines()]
    assert [e[2:] for e in events if e[0] == "load"] == [["0", "64", "16"], ["1", "64", "16"],
                                                         ["2", "40", "8"], ["3", "40", "8"]]
    assert len((out / "load_2.txt").read_text().split()) == 8
    unloads = [u for u in status["unloads"] if u[1] == 1]
    assert [u[2] for u in unloads] == list(range(64))
    # the shorter pattern loads alone after the last pass, eight shifts before its capture
    capture = next(int(e[1]) for e in events if e[0] == "load" and e[2] == "2")
    shifts = [int(e[1]) for e in events if e[0] == "shift" and unloads[-1][0] < int(e[1]) < capture]
    assert len(shifts) == 8 and not [u for u in status["unloads"] if unloads[-1][0] < u[0] < capture]
