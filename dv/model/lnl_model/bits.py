"""Stream bit buffers."""

import numpy as np

WORD_BITS = 16


class BitWriter:
    def __init__(self):
        self.bits = bytearray()

    def __len__(self):
        return len(self.bits)

    def raw(self, value, width):
        """Raw field, first stream bit in field bit 0."""
        self.bits.extend((value >> i) & 1 for i in range(width))

    def codeword(self, value, length):
        """Codeword, first stream bit is its most significant bit."""
        self.bits.extend((value >> (length - 1 - i)) & 1 for i in range(length))

    def array(self):
        return np.frombuffer(bytes(self.bits), dtype=np.uint8).copy()


def to_words(bits, word_bits=WORD_BITS):
    """Stream words, bit c of word k is stream bit word_bits * k + c, zero padded."""
    bits = np.asarray(bits, dtype=np.uint8)
    pad = (-len(bits)) % word_bits
    padded = np.concatenate([bits, np.zeros(pad, dtype=np.uint8)]).reshape(-1, word_bits)
    weights = 1 << np.arange(word_bits, dtype=np.uint64)
    return [int(w) for w in (padded.astype(np.uint64) * weights).sum(axis=1)]


def from_words(words, word_bits=WORD_BITS):
    return np.array([(w >> c) & 1 for w in words for c in range(word_bits)], dtype=np.uint8)


class BitReader:
    def __init__(self, bits):
        self.bits = np.asarray(bits, dtype=np.uint8)
        padded = np.concatenate([self.bits, np.zeros(16, dtype=np.uint8)]).astype(np.int64)
        # 16-bit look-ahead at every position, next stream bit in bit 15
        window = np.zeros(len(self.bits) + 1, dtype=np.int64)
        for k in range(16):
            window |= padded[k:k + len(window)] << (15 - k)
        self.window = window
        self.pos = 0

    def remaining(self):
        return len(self.bits) - self.pos

    def peek16(self):
        return int(self.window[self.pos]) if self.pos <= len(self.bits) else 0

    def raw(self, width):
        if self.pos + width > len(self.bits):
            raise EOFError("stream ends inside a raw field")
        chunk = self.bits[self.pos:self.pos + width]
        self.pos += width
        return int(sum(int(b) << i for i, b in enumerate(chunk)))
