"""X-masking compactor: matrix, masking, latency, context and the diagnosis bypass."""

import itertools
import json
import random
import re

import pytest

from dv import sim

CHAINS = 256
OUTPUTS = 16
ALL_CHAINS = (1 << CHAINS) - 1
MASK64 = (1 << 64) - 1
MISR_FEEDBACK = 0x1B

DIAGNOSIS_CASES = json.loads((sim.ROOT / "dv" / "tests" / "cases" / "compactor_diagnosis.json").read_text())


def spec_column(chain):
    """Outputs fed by one chain, from the Compaction rules of the specification."""
    q, r = divmod(chain, 16)
    if q <= 12:
        d1, d2 = 1, q + 2
    else:
        d1, d2 = 2, {13: 4, 14: 5, 15: 6}[q]
    bits = {r, (r + d1) % 16, (r + d2) % 16}
    return sum(1 << b for b in bits)


@pytest.fixture(scope="module")
def output():
    binary = sim.build("resp_compactor", "tb_compactor", sim.file_list("dv/unit/compactor/compactor.f"),
                       extra=["--timescale", "1ns/10ps"])
    return sim.run(binary)


def test_spec_matrix_properties():
    columns = [spec_column(c) for c in range(CHAINS)]
    assert all(bin(col).count("1") == 3 for col in columns)
    assert len(set(columns)) == CHAINS
    for out in range(OUTPUTS):
        assert sum((col >> out) & 1 for col in columns) == 48
    for a, b in itertools.combinations(columns, 2):
        assert a ^ b != 0


def test_rtl_columns_match_spec(output):
    seen = {int(c): int(v, 16) for c, v in re.findall(r"COLUMN (\d+) ([0-9a-f]{4})", output)}
    assert sorted(seen) == list(range(CHAINS))
    for chain, value in seen.items():
        assert value == spec_column(chain), f"chain {chain}: {value:04x}"


def test_random_masks_latency_context(output):
    assert "TEST PASSED" in output
    checked = int(re.search(r"responses checked: (\d+)", output).group(1))
    assert checked > 30000


def test_response_path_logs_failing_chains():
    binary = sim.build("resp_response_path", "tb_response_path",
                       sim.file_list("dv/unit/compactor/response_path.f"),
                       extra=["--timescale", "1ns/10ps"])
    out = sim.run(binary)
    assert "entries checked:" in out


# Diagnosis bypass, written from the Compaction and Diagnosis unload sections of
# the specification, apart from the RTL and its checkers


def spec_compact(chains, mask):
    """Compacted word of one shift: each unmasked chain XORs its column in."""
    word = 0
    kept = chains & ~mask & ALL_CHAINS
    for chain in range(CHAINS):
        if (kept >> chain) & 1:
            word ^= spec_column(chain)
    return word


def spec_bypass(chains, mask, group):
    """Outputs of a shift of pass g: output r is chain 16g + r after the mask."""
    kept = chains & ~mask & ALL_CHAINS
    return sum(((kept >> (16 * group + r)) & 1) << r for r in range(OUTPUTS))


def spec_misr(signature, word, compare, enable):
    """One MISR step: the LFSR step, then the outputs into bits 15:0."""
    if compare:
        word &= enable
    stepped = ((signature << 1) & MASK64) ^ (MISR_FEEDBACK if signature >> 63 else 0)
    return stepped ^ word


def above_count(chain_count):
    return ALL_CHAINS & ~((1 << chain_count) - 1)


def random_mask(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return 0
    if kind == 1:
        return ALL_CHAINS
    if kind == 2:
        return rng.getrandbits(CHAINS)
    return rng.getrandbits(CHAINS) & rng.getrandbits(CHAINS) & rng.getrandbits(CHAINS)


class DiagnosisStimulus:
    """Shift vectors with their expected responses, signatures and log entries."""

    def __init__(self, rng):
        self.rng = rng
        self.rows = []
        self.entries = []
        self.signature = 0
        self.diagnosed_passes = set()

    def shift(self, diagnose, group, compare, pattern, slice_, mask, chains, gap, flips=None):
        rng = self.rng
        word = spec_bypass(chains, mask, group) if diagnose else spec_compact(chains, mask)
        expected, enable = 0, 0
        if compare:
            if flips is None:
                flips = rng.choice([0, 0, 1 << rng.randrange(OUTPUTS), rng.getrandbits(OUTPUTS)])
            expected = word ^ flips
            enable = rng.choice([0xFFFF, 0xFFFF, rng.getrandbits(OUTPUTS)])
            mismatch = (word ^ expected) & enable
            if mismatch:
                self.entries.append((diagnose, group if diagnose else 0, pattern, slice_, mismatch))
        self.signature = spec_misr(self.signature, word, compare, enable)
        self.rows.append((gap, diagnose, group if diagnose else 0, compare, pattern, slice_,
                          (enable << 16) | expected, mask, chains, word, self.signature))
        if diagnose:
            self.diagnosed_passes.add(group)

    def gap(self, compare):
        # The log is popped every other cycle, so compare shifts come no faster
        return self.rng.choice([1, 2, 3, 3, 3, 4] if compare else [0, 0, 1, 3, 3, 4])

    def pattern(self, number, chain_count, length, compare, defect=None):
        """A diagnosis unload of G passes of L shifts, chains at or above the count masked."""
        rng = self.rng
        passes = -(-chain_count // OUTPUTS)
        mask = above_count(chain_count)
        if rng.randrange(2):
            mask |= rng.getrandbits(CHAINS) & rng.getrandbits(CHAINS) & rng.getrandbits(CHAINS)
        captured = [rng.getrandbits(CHAINS) for _ in range(length)]
        for group in range(passes):
            for j in range(length):
                chains = captured[j]
                flips = None
                if defect is not None:
                    chain, shift = defect
                    flips = (1 << (chain % OUTPUTS)) if (group, j) == (chain // OUTPUTS, shift) else 0
                self.shift(1, group, compare, number, j, mask, chains, self.gap(compare), flips)

    def ordinary(self, count, number):
        rng = self.rng
        for j in range(count):
            compare = rng.randrange(2)
            self.shift(0, 0, compare, number, j, random_mask(rng), rng.getrandbits(CHAINS),
                       self.gap(compare))

    def mixed(self, count):
        rng = self.rng
        for n in range(count):
            diagnose = rng.randrange(2)
            compare = rng.randrange(2)
            self.shift(diagnose, rng.randrange(OUTPUTS) if diagnose else 0, compare,
                       rng.getrandbits(16), rng.getrandbits(10), random_mask(rng),
                       rng.getrandbits(CHAINS), self.gap(compare))


def diagnosis_stimulus(case):
    rng = random.Random(case["seed"])
    stimulus = DiagnosisStimulus(rng)
    number = 0
    # The specification's example with chain length 8: 200 chains (13 passes)
    # and a failing bit of chain 37, seen in pass 2 at output 5
    stimulus.pattern(number, 200, 8, 1, defect=(37, 5))
    number += 1
    stimulus.ordinary(case["ordinary"], number)
    number += 1
    for _ in range(case["patterns"]):
        chain_count = rng.choice([256, 256, 255, 16, 17, rng.randint(1, 256)])
        stimulus.pattern(number, chain_count, rng.randint(1, 6), rng.randrange(3) != 0)
        number += 1
        stimulus.ordinary(rng.randint(0, 20), number)
        number += 1
    stimulus.mixed(case["mixed"])
    return stimulus


def test_spec_bypass_example():
    # 200 chains, pass 12 shows chains 192 to 199 on outputs 0 to 7
    chains = ALL_CHAINS
    mask = above_count(200)
    assert spec_bypass(chains, mask, 12) == 0x00FF
    assert spec_bypass(1 << 37, 0, 2) == 1 << 5
    assert spec_bypass(1 << 37, 1 << 37, 2) == 0
    for group in range(13, 16):
        assert spec_bypass(chains, mask, group) == 0


@pytest.fixture(scope="module")
def diagnosis_binary():
    return sim.build("resp_diagnosis", "tb_diagnosis", sim.file_list("dv/unit/compactor/diagnosis.f"),
                     extra=["--timescale", "1ns/10ps"])


@pytest.mark.parametrize("name", sorted(DIAGNOSIS_CASES))
def test_diagnosis_bypass_every_pass(diagnosis_binary, name):
    """Every pass 0 to 15 with random masks and chains, ordinary shifts between,
    through the MISR, the response checker and the failure log."""
    stimulus = diagnosis_stimulus(DIAGNOSIS_CASES[name])
    assert stimulus.diagnosed_passes == set(range(OUTPUTS))
    assert any(entry[0] and entry[1] for entry in stimulus.entries)
    folder = diagnosis_binary.parent
    vectors = folder / f"{name}_vectors.hex"
    entries = folder / f"{name}_entries.hex"
    vectors.write_text("".join(f"{row[0]} " + " ".join(f"{v:x}" for v in row[1:]) + "\n"
                               for row in stimulus.rows))
    entries.write_text("".join(" ".join(f"{v:x}" for v in entry) + "\n" for entry in stimulus.entries))
    out = sim.run(diagnosis_binary, [f"+vectors={vectors}", f"+entries={entries}"])
    found = re.search(r"shifts: (\d+), diagnosis shifts: (\d+), passes seen: ([0-9a-f]{4}), "
                      r"entries checked: (\d+)", out)
    assert found, out[-2000:]
    shifts, diagnosed, passes, checked = found.groups()
    assert int(shifts) == len(stimulus.rows)
    assert int(diagnosed) == sum(1 for row in stimulus.rows if row[1])
    assert int(passes, 16) == 0xFFFF
    assert int(checked) == len(stimulus.entries)
