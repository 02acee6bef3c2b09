import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model import compactor, prpg
from lnl_model.cloud import warm_up_kyupy

warm_up_kyupy()

import galois  # noqa: E402

GF2 = galois.GF2
ORDER = (1 << 64) - 1
ORDER_FACTORS = [3, 5, 17, 257, 641, 65537, 6700417]
RNG = np.random.default_rng(7)


def to_vector(value, width=64):
    return GF2([(value >> i) & 1 for i in range(width)])


def to_int(vector):
    return sum(int(bit) << i for i, bit in enumerate(vector))


def random_states(count):
    return [int(v) for v in RNG.integers(0, 1 << 63, count, dtype=np.uint64) * 2 + RNG.integers(0, 2, count)]


def step_matrix():
    columns = [to_vector(prpg.lfsr_step(1 << i)) for i in range(64)]
    return GF2(np.stack(columns, axis=1))


def phase_shifter_matrix(tap=None):
    matrix = np.zeros((64, 64), dtype=np.uint8)
    for j, a, b in prpg.PS_TAPS:
        for column in (j, a, b):
            matrix[j, column] ^= 1
    if tap is not None:
        matrix[:, tap] ^= 1
    return GF2(matrix)


def matrix_power(matrix, exponent):
    result = GF2(np.eye(64, dtype=np.uint8))
    while exponent:
        if exponent & 1:
            result = result @ matrix
        matrix = matrix @ matrix
        exponent >>= 1
    return result


def test_polynomial_is_primitive():
    polynomial = galois.Poly.Degrees([64, 4, 3, 1, 0])
    assert polynomial.is_irreducible()
    assert polynomial.is_primitive()


def test_step_matrix_has_maximal_order():
    assert np.prod(np.array(ORDER_FACTORS, dtype=object)) == ORDER
    step = step_matrix()
    identity = GF2(np.eye(64, dtype=np.uint8))
    assert np.array_equal(matrix_power(step, ORDER), identity)
    for factor in ORDER_FACTORS:
        assert not np.array_equal(matrix_power(step, ORDER // factor), identity)


def test_step_matrix_matches_step():
    step = step_matrix()
    for state in random_states(50):
        assert to_int(step @ to_vector(state)) == prpg.lfsr_step(state)
    identity = GF2(np.eye(64, dtype=np.uint8))
    residue = matrix_power(step, 64) + matrix_power(step, 4) + matrix_power(step, 3) + step + identity
    assert not np.any(residue)


def test_phase_shifter_matrix_matches_clusters():
    states = random_states(40)
    for tap in (0, 17, 63):
        for inverted in (0, 1):
            matrix = phase_shifter_matrix(tap)
            fast = prpg.clusters(np.array(states, dtype=np.uint64), [tap] * len(states), [inverted] * len(states))
            for state, row in zip(states, fast):
                expected = matrix @ to_vector(state) + GF2(np.full(64, inverted, dtype=np.uint8))
                assert np.array_equal(np.asarray(expected), row)
                assert to_int(expected) == prpg.cluster(state, tap, inverted)


def test_phase_shifter_rank():
    assert np.linalg.matrix_rank(phase_shifter_matrix()) == 64
    # Every tree XORs three distinct cells, so the all-ones state adds the extra
    # input back out and the map with the extra input loses exactly one rank.
    ones = GF2(np.ones(64, dtype=np.uint8))
    for tap in range(64):
        matrix = phase_shifter_matrix(tap)
        assert np.linalg.matrix_rank(matrix) == 63
        assert not np.any(matrix @ ones)


def test_misr_is_step_plus_inputs():
    step = step_matrix()
    inject = GF2(np.eye(64, 16, dtype=np.uint8))
    for state, word in zip(random_states(40), RNG.integers(0, 1 << 16, 40)):
        expected = step @ to_vector(state) + inject @ to_vector(int(word), 16)
        assert to_int(expected) == prpg.misr_step(state, int(word))
    words = [int(w) for w in RNG.integers(0, 1 << 16, 30)]
    state = GF2(np.zeros(64, dtype=np.uint8))
    for word in words:
        state = step @ state + inject @ to_vector(word, 16)
    assert to_int(state) == compactor.misr(words)


# The RTL on the basis vectors, read back as GF(2) matrices
RTL_SOURCES = [
    "rtl/lnl_pkg.sv",
    "rtl/lnl_resp_if.sv",
    "rtl/lnl_prpg.sv",
    "rtl/lnl_misr.sv",
    "rtl/chk/lnl_prpg_chk.sv",
    "rtl/chk/lnl_misr_chk.sv",
    "dv/unit/common/lnl_unit_clock.sv",
    "dv/unit/prpg/tb_prpg_basis.sv",
]


def rtl_values(states):
    from dv import sim

    binary = sim.build("prpg_basis", "tb_prpg_basis", [str(sim.ROOT / s) for s in RTL_SOURCES])
    listing = binary.parent / "states.hex"
    listing.write_text("".join(f"{s:016x}\n" for s in states))
    out = sim.run(binary, [f"+states={listing}"])
    assert f"{len(states)} listed states" in out
    values = {}
    for line in out.splitlines():
        fields = line.split()
        if fields and fields[0].startswith(("zero_", "basis_", "listed_", "misr_")):
            key = (fields[0], *(int(f) for f in fields[1:-1]))
            assert key not in values, line
            values[key] = int(fields[-1], 16)
    return values


def matrix_from(values, name, columns, *rest):
    return GF2(np.stack([to_vector(values[(name, i, *rest)]) for i in range(columns)], axis=1))


def test_rtl_maps_match_model_matrices():
    states = random_states(24)
    values = rtl_values(states)
    step = step_matrix()
    ones = GF2(np.ones(64, dtype=np.uint8))
    zero = GF2(np.zeros(64, dtype=np.uint8))

    # LFSR step
    assert np.array_equal(matrix_from(values, "basis_step", 64), step)
    for n, state in enumerate(states):
        assert to_int(step @ to_vector(state)) == values[("listed_step", n)] == prpg.lfsr_step(state)

    # Phase shifter with the cell mux: linear part and the inverted constant
    for tap in range(64):
        matrix = phase_shifter_matrix(tap)
        assert np.array_equal(matrix_from(values, "basis_cluster", 64, tap, 0), matrix)
        for inverted in (0, 1):
            assert values[("zero_cluster", 0, tap, inverted)] == to_int(ones if inverted else zero)
        for i in range(64):
            assert values[("basis_cluster", i, tap, 1)] == values[("basis_cluster", i, tap, 0)] ^ prpg.MASK
        for n, state in enumerate(states):
            for inverted in (0, 1):
                expected = matrix @ to_vector(state) + (ones if inverted else zero)
                assert to_int(expected) == values[("listed_cluster", n, tap, inverted)]
                assert to_int(expected) == prpg.cluster(state, tap, inverted)

    # MISR: inputs enter at bits 0 to 15, a compare pattern drops disabled outputs
    inject = GF2(np.eye(64, 16, dtype=np.uint8))
    assert np.array_equal(matrix_from(values, "misr_input", 16), inject)
    for k in range(16):
        assert values[("misr_masked", k)] == 0
    for i in range(64):
        assert values[("misr_basis", i)] == 1 << i
    assert np.array_equal(matrix_from(values, "misr_step", 64), step)
    signature = GF2(np.zeros(64, dtype=np.uint8))
    for n, state in enumerate(states):
        data, compare, enable = state & 0xFFFF, (state >> 16) & 1, (state >> 32) & 0xFFFF
        word = data & enable if compare else data
        signature = step @ signature + inject @ to_vector(word, 16)
        assert to_int(signature) == values[("misr_listed", n)]
    assert to_int(signature) == compactor.misr([
        (s & 0xFFFF) & ((s >> 32) & 0xFFFF) if (s >> 16) & 1 else s & 0xFFFF for s in states
    ])
