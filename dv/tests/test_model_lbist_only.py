"""LBIST-only sessions in the reference model: no channel word is taken or
decoded, the schedule is the in-field build's, and the case tool writes them."""

import json
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import cases, cubes, ingress, predictor, profile, session
from lnl_model.infield import StreamSetup, run_infield
from lnl_model.session import SessionConfig, build_stream, run_session

STREAM_SEED, LBIST_SEED = cubes.seeds()


def lbist_only_config(**options):
    settings = dict(stream_seed=STREAM_SEED, lbist_seed=LBIST_SEED, lbist_patterns=3, lbist_only=True,
                    lbist_cell=(17, 1), setup=6, hold=5)
    return SessionConfig(**{**settings, **options})


def schedule(result):
    timing = result.timing
    return (timing.shifts, timing.captures, timing.scan_enable, timing.final_cycle, timing.gates_open,
            timing.registers, result.misr_lbist, result.misr_final, result.tp_changes)


@pytest.fixture(scope="module")
def encoding():
    return build_stream(cubes.uniform_cubes(2, 130, 12, seed=3), lbist_only_config())


def test_lbist_only_takes_no_channel_word(encoding, monkeypatch):
    """The tester ingress takes no tick after the sync word, not even into its FIFO."""
    made = []

    class Recording(ingress.TesterIngress):
        def __init__(self, *args, **kwargs):
            super().__init__(*args, **kwargs)
            made.append(self)
    monkeypatch.setattr(predictor, "TesterIngress", Recording)
    monkeypatch.setattr(session, "TesterIngress", Recording, raising=False)
    result = run_session(lbist_only_config(), encoding.bits, encoding.profiles)
    log = result.timing.ingress_log
    assert log["taken_ticks"] == [] and log["word_cycles"] == []
    assert len(made) == 1 and made[0].words_taken == 0
    assert not result.decoded.actions and result.timing.error_code == 0


@pytest.mark.parametrize("pipe", [0, 3])
def test_lbist_only_schedule_ignores_the_channels(encoding, pipe):
    """Junk or zeros on chan_in after the sync word change nothing."""
    config = lbist_only_config(pipe=pipe)
    clean = run_session(config, encoding.bits, encoding.profiles)
    junk = np.random.default_rng(5).integers(0, 2, 4096).astype(np.uint8)
    for bits in (junk, np.zeros(4096, dtype=np.uint8), None):
        assert schedule(run_session(config, bits, encoding.profiles)) == schedule(clean)


@pytest.mark.parametrize("pipe,hold", [(0, 0), (2, 3)])
def test_lbist_only_tester_schedule_is_the_infield_one(encoding, pipe, hold):
    config = lbist_only_config(pipe=pipe, lbist_hold=hold)
    tester = run_session(config, encoding.bits, encoding.profiles)
    infield = run_infield(config, encoding.bits, encoding.profiles, StreamSetup(words=40, period=1, delay=1))
    assert infield.ingress_log["word_cycles"] == [] and infield.ingress_log["needed_points"] == 0
    assert schedule(tester) == schedule(infield.session)
    assert tester.timing.registers["PATTERNS"] == config.lbist_patterns


def write_case(tmp_path, name, *options):
    out = tmp_path / name
    cases.main(["top", "--seed", "11", "--chains", "64", "--length", "4", "--patterns", "2", "--lbist", "2",
                "--capture", "standin", "--out", str(out), *options])
    return out


def register_writes(case_dir):
    return {int(line.split()[1], 16): int(line.split()[2], 16)
            for line in (case_dir / "config.txt").read_text().splitlines() if line.startswith("write ")}


def status_read(case_dir):
    line = next(line for line in (case_dir / "final.txt").read_text().splitlines() if line.startswith("read 002 "))
    return int(line.split()[2], 16), int(line.split()[3], 16)


def test_case_tool_lbist_only_with_reset_settings(tmp_path):
    case = write_case(tmp_path, "reset", "--lbist-only", "--reset-settings")
    writes = register_writes(case)
    assert writes[profile.REG_LBIST] == 0x80000002
    zero = [profile.REG_LBIST_SEED, profile.REG_STREAM_SEED, profile.REG_GOLDEN_LBIST, profile.REG_GOLDEN_FINAL]
    assert all(writes[a] == 0 and writes[a + 1] == 0 for a in zero)
    assert all(writes[profile.REG_DESC + i] == profile.DEFAULT_DESCRIPTOR for i in range(16))
    assert all(writes[profile.REG_STATIC_MASK + i] == 0 for i in range(8))
    assert writes[profile.REG_SE_TIMING] == 0x404
    assert (case / "stream.txt").read_text() == ""
    events = (case / "events.txt").read_text().splitlines()
    assert "done 86" in events and "free 88" in events
    status = json.loads((case / "status.json").read_text())
    assert status["registers"] == dict(STALLS=0, SHIFTS=12, PATTERNS=2, CYCLES=85)


@pytest.mark.parametrize("wrong,match", [(None, 0x3000), ("final", 0x1000), ("lbist", 0x2000)])
def test_case_tool_wrong_golden(tmp_path, wrong, match):
    case = write_case(tmp_path, f"golden_{wrong}", "--lbist-only", *(["--wrong-golden", wrong] if wrong else []))
    value, mask = status_read(case)
    assert mask & 0x3F1F == 0x3F1F
    assert value == 0x4 | (0x8 if wrong is None else 0x10) | match


def test_case_tool_pop_log_reads_empty_words(tmp_path):
    case = write_case(tmp_path, "popped", "--compare", "--flip-words", "1:*", "--pop-log")
    final = (case / "final.txt").read_text().splitlines()
    entries = len(json.loads((case / "status.json").read_text())["fail_log"])
    assert entries and final.count("write 001 00000008") == entries
    assert final[-2:] == ["read 030 00000000 ffffffff", "read 031 00000000 ffffffff"]
