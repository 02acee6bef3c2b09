import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from lnl_model.bits import BitReader, BitWriter, from_words, to_words
from lnl_model.code import CanonicalCode, len_count_of, limited_lengths
from lnl_model.profile import Descriptor, Header, header_check


def test_canonical_code_round_trip():
    lengths = [2, 2, 3, 4, 4, 5, 6, 6, 7, 9, 12, 16, 16]
    code = CanonicalCode(len_count_of(lengths))
    assert code.kraft_ok()
    indices, table_lengths = code.table()
    for index in range(code.symbols):
        value, length = code.codeword(index)
        window = value << (16 - length)
        assert code.decode(window) == (index, length)
        assert (indices[window], table_lengths[window]) == (index, length)
        # any bits after the codeword decode the same
        assert code.decode(window | (1 << (16 - length)) - 1) == (index, length)


def test_incomplete_code_has_no_match():
    code = CanonicalCode(len_count_of([1, 3]))
    assert code.decode(0xFFFF) is None
    assert code.table()[1][0xFFFF] == 0


def test_length_limit_holds_for_skewed_weights():
    fibonacci = [1, 1]
    while len(fibonacci) < 32:
        fibonacci.append(fibonacci[-1] + fibonacci[-2])
    lengths = limited_lengths(fibonacci)
    assert max(lengths) == 16
    assert sum(2 ** (16 - l) for l in lengths) <= 2 ** 16
    # heavier symbols never get longer codewords
    order = np.argsort(fibonacci, kind="stable")
    assert all(lengths[order[i]] >= lengths[order[i + 1]] for i in range(31))


def test_length_limit_of_the_reduced_decoder():
    # 32 symbols fit 7 bits, so the loop block's reduced decoder takes every code
    fibonacci = [1, 1]
    while len(fibonacci) < 32:
        fibonacci.append(fibonacci[-1] + fibonacci[-2])
    lengths = limited_lengths(fibonacci, 7)
    assert max(lengths) == 7
    assert sum(2 ** (7 - l) for l in lengths) <= 2 ** 7
    code = CanonicalCode(len_count_of(lengths))
    for index in range(code.symbols):
        value, length = code.codeword(index)
        assert code.decode(value << (16 - length)) == (index, length)


def test_limited_lengths_match_huffman_when_loose():
    weights = [45, 13, 12, 16, 9, 5]
    lengths = limited_lengths(weights)
    assert sum(w * l for w, l in zip(weights, lengths)) == 224


def test_header_check_and_fields():
    header = Header(seq=0x5C, capture_code=9, mask_mode=2, swap=True, compare=False, last=True)
    word = header.word()
    parsed, valid = Header.parse(word)
    assert valid and parsed == header
    assert word >> 28 == header_check(word & 0x0FFFFFFF)
    assert not Header.parse(word ^ 1 << 20)[1]
    assert not Header.parse(word ^ 1 << 29)[1]


def test_descriptor_fields():
    descriptor = Descriptor(los=True, domain_en=0b1010, pulses=[1, 2, 3, 4], order=[2, 0, 3, 1], gap=7)
    assert Descriptor.parse(descriptor.word()) == descriptor
    assert Descriptor().word() == 0x001C801E


def test_bit_order():
    writer = BitWriter()
    writer.raw(0xB38F, 16)
    writer.codeword(0b110, 3)
    bits = writer.array()
    words = to_words(bits)
    assert words[0] == 0xB38F and words[1] == 0b011
    assert np.array_equal(from_words(words)[:len(bits)], bits)
    reader = BitReader(bits)
    assert reader.raw(16) == 0xB38F
    assert reader.peek16() >> 13 == 0b110
