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
