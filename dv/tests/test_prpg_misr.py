"""PRPG and MISR against a model written from the specification equations."""

import random

from dv import sim

MASK64 = (1 << 64) - 1
POLY = 0x1B

SOURCES = [
    "rtl/lnl_pkg.sv",
    "rtl/lnl_resp_if.sv",
    "rtl/lnl_prpg.sv",
    "rtl/lnl_misr.sv",
    "rtl/chk/lnl_prpg_chk.sv",
    "rtl/chk/lnl_misr_chk.sv",
    "dv/unit/common/lnl_unit_clock.sv",
    "dv/unit/prpg/tb_prpg_misr.sv",
]


def lfsr_step(s):
    return ((s << 1) & MASK64) ^ (POLY if s >> 63 else 0)


def bit(s, i):
    return (s >> i) & 1


def phase_shift(s, tap, inverted):
    extra = bit(s, tap) ^ inverted
    out = 0
    for j in range(64):
        b = bit(s, j) ^ bit(s, (7 * j + 13) % 64) ^ bit(s, (23 * j + 37) % 64) ^ extra
        out |= b << j
    return out


def misr_step(sig, data, compare, enable):
    if compare:
        data &= enable
    return lfsr_step(sig) ^ (data & 0xFFFF)


def make_vectors(rng):
    """One row per cycle: inputs and the outputs expected before the edge."""
    cells = [(tap, inv) for inv in (0, 1) for tap in range(64)]
    cells += [(63, 1), (63, 0), (0, 1)]
    cells += [(rng.randrange(64), rng.randrange(2)) for _ in range(200)]

    rows = []
    state = 0
    sig = 0
    for n, (tap, inv) in enumerate(cells):
        load = 1 if n in (0, 150, 290) else 0
        seed = rng.getrandbits(64) if load else rng.getrandbits(64)
        if n == 290:
            seed = 1 << 63
        step = 1 if (n % 7) != 3 else 0
        if n == 5:
            step, load = 1, 1
        clear = 1 if n in (0, 200) else 0
        valid = 1 if rng.random() < 0.8 else 0
        compare = rng.randrange(2)
        data = rng.getrandbits(16)
        enable = rng.getrandbits(16)
        # Reset in mid-traffic, with a load and a response in the first cycle after it
        reset = 1 if n in (240, 241, 330) else 0
        if n in (242, 331):
            load, valid = 1, 1
        rows.append((load, step, tap, inv, seed, state, phase_shift(state, tap, inv), clear,
                     valid, compare, data, enable, sig, reset))
        if reset:
            state, sig = 0, 0
            continue
        if load:
            state = seed
        elif step:
            state = lfsr_step(state)
        if clear:
            sig = 0
        elif valid:
            sig = misr_step(sig, data, compare, enable)
    return rows


def test_prpg_misr():
    rng = random.Random(20261220)
    rows = make_vectors(rng)
    binary = sim.build("profile_prpg_misr", "tb_prpg_misr", [str(sim.ROOT / s) for s in SOURCES])
    vec = binary.parent / "vectors.hex"
    vec.write_text("".join(" ".join(f"{v:x}" for v in row) + "\n" for row in rows))
    out = sim.run(binary, [f"+vectors={vec}"])
    assert f"{len(rows)} vectors checked" in out


def test_model_sanity():
    # The step matches x^64 + x^4 + x^3 + x + 1: x^64 folds to 0x1B
    assert lfsr_step(1 << 63) == 0x1B
    assert lfsr_step(1) == 2
    # Every phase shifter output takes three distinct cells
    for j in range(64):
        assert len({j, (7 * j + 13) % 64, (23 * j + 37) % 64}) == 3
