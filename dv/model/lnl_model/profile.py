"""Profiles, pattern headers, capture descriptors and register images.

A profile's cell table is two lists: cells holds the (tap, inverted) pair of
every entry and hold its hold flag, so code that reads cells as pairs keeps
working.
"""

from dataclasses import dataclass, field

from .code import MAX_LENGTH, MAX_SYMBOLS, CanonicalCode

CLUSTER_WIDTH = 64
MAX_CHAINS = 256
SYNC_WORD = 0xB38F
DEFAULT_DESCRIPTOR = 0x001C801E

# Register addresses
REG_CTRL = 0x001
REG_LBIST = 0x008
REG_SE_TIMING = 0x009
REG_WATCHDOG = 0x00A
REG_LBIST_SEED = 0x00C
REG_STREAM_SEED = 0x00E
REG_GOLDEN_LBIST = 0x010
REG_GOLDEN_FINAL = 0x012
REG_STATIC_MASK = 0x018
REG_DESC = 0x020
REG_FAIL_LOG0 = 0x030
REG_FAIL_LOG1 = 0x031
REG_FAIL_LOG_STATUS = 0x032
REG_CHAIN_POLARITY = 0x060
REG_PROFILE_CTRL = 0x040
REG_PROFILE_STATUS = 0x041
REG_LEN_COUNT = 0x080
REG_CELL = 0x088
REG_FAIL = 0x090
REG_GEOMETRY = 0x091
REG_LOG2_LEN = 0x098
REG_DICT = 0x0A0

# PROFILE_STATUS refusal reasons, checked in this order
REFUSE_SYMBOLS = 1
REFUSE_KRAFT = 2
REFUSE_LOG2_LEN = 3
REFUSE_FAIL_INDEX = 4
REFUSE_CHAIN_COUNT = 5
REFUSE_CHAIN_LENGTH = 6
REFUSE_HOLD_BLOCK = 7
REFUSAL_NAMES = {REFUSE_SYMBOLS: "symbol count out of range", REFUSE_KRAFT: "Kraft sum exceeds one",
                 REFUSE_LOG2_LEN: "group length too long", REFUSE_FAIL_INDEX: "fail index out of range",
                 REFUSE_CHAIN_COUNT: "chain_count out of range", REFUSE_CHAIN_LENGTH: "chain_length out of range",
                 REFUSE_HOLD_BLOCK: "hold block equals the fail block"}

CELL_HOLD_BIT = 7
HOLD_BLOCK_LSB = 16
HOLD_BLOCK_ENABLE_BIT = 24

PROFILE_COMMIT = 0x1
PROFILE_ACTIVATE = 0x2
CTRL_START = 0x1
CTRL_POP = 0x8

OUTPUTS = 16
PASSES_MAX = MAX_CHAINS // OUTPUTS


def clusters_per_slice(chain_count):
    return -(-chain_count // CLUSTER_WIDTH)


def last_width(chain_count):
    return chain_count - CLUSTER_WIDTH * (clusters_per_slice(chain_count) - 1)


def diagnosis_passes(chain_count):
    """G, the passes of a diagnosis unload: one per group of 16 chains."""
    return -(-chain_count // OUTPUTS)


def cluster_widths(chain_count):
    count = clusters_per_slice(chain_count)
    return [CLUSTER_WIDTH] * (count - 1) + [last_width(chain_count)]


@dataclass
class Profile:
    len_count: list
    cells: list
    fail_cluster: int
    log2_len: list
    dictionary: list
    fail_block: int
    chain_count: int
    chain_length: int
    hold: list = field(default_factory=lambda: [False] * MAX_SYMBOLS)
    hold_block: int = 0
    hold_block_enable: bool = False

    def code(self):
        return CanonicalCode(self.len_count)

    @property
    def clusters_per_slice(self):
        return clusters_per_slice(self.chain_count)

    @property
    def pattern_clusters(self):
        return self.chain_length * self.clusters_per_slice

    def is_hold(self, index):
        return index < len(self.hold) and bool(self.hold[index])

    @property
    def has_holds(self):
        return any(self.hold) or bool(self.hold_block_enable)

    def refusal(self):
        """PROFILE_STATUS reason with which a commit refuses the profile, 0 if it accepts it."""
        code = self.code()
        if not 1 <= code.symbols <= MAX_SYMBOLS:
            return REFUSE_SYMBOLS
        if not code.kraft_ok():
            return REFUSE_KRAFT
        if any(v > 12 for v in self.log2_len[:code.symbols]):
            return REFUSE_LOG2_LEN
        if self.fail_cluster >= code.symbols or self.fail_block >= code.symbols:
            return REFUSE_FAIL_INDEX
        if not 1 <= self.chain_count <= MAX_CHAINS:
            return REFUSE_CHAIN_COUNT
        if not 1 <= self.chain_length <= 1024:
            return REFUSE_CHAIN_LENGTH
        if self.hold_block_enable and self.hold_block == self.fail_block:
            return REFUSE_HOLD_BLOCK
        return 0

    def check(self):
        reason = self.refusal()
        assert not reason, REFUSAL_NAMES.get(reason)

    def registers(self):
        """Shadow register writes (address, data)."""
        writes = []
        counts = self.len_count + [0] * (MAX_LENGTH + 1 - len(self.len_count))
        for i in range(4):
            data = 0
            for b in range(4):
                data |= (counts[4 * i + b + 1] & 0x3F) << (8 * b)
            writes.append((REG_LEN_COUNT + i, data))
        cells = list(self.cells) + [(0, 0)] * (MAX_SYMBOLS - len(self.cells))
        for i in range(8):
            data = 0
            for b in range(4):
                index = 4 * i + b
                tap, inverted = cells[index]
                entry = (tap & 0x3F) | (inverted & 1) << 6 | int(self.is_hold(index)) << CELL_HOLD_BIT
                data |= entry << (8 * b)
            writes.append((REG_CELL + i, data))
        fail = self.fail_cluster | self.fail_block << 8 | (self.hold_block & 0x1F) << HOLD_BLOCK_LSB
        writes.append((REG_FAIL, fail | int(bool(self.hold_block_enable)) << HOLD_BLOCK_ENABLE_BIT))
        writes.append((REG_GEOMETRY, self.chain_count | self.chain_length << 16))
        lengths = list(self.log2_len) + [0] * (MAX_SYMBOLS - len(self.log2_len))
        for i in range(4):
            data = 0
            for b in range(8):
                data |= (lengths[8 * i + b] & 0xF) << (4 * b)
            writes.append((REG_LOG2_LEN + i, data))
        blocks = list(self.dictionary) + [0] * (MAX_SYMBOLS - len(self.dictionary))
        for i in range(8):
            data = 0
            for b in range(4):
                data |= (blocks[4 * i + b] & 0xFF) << (8 * b)
            writes.append((REG_DICT + i, data))
        return writes


@dataclass
class Header:
    seq: int
    capture_code: int = 0
    mask_mode: int = 0
    swap: bool = False
    compare: bool = False
    last: bool = False
    diagnose: bool = False
    tp_entry: int = 0

    def word(self):
        body = (self.seq & 0xFF) | (self.capture_code & 0xF) << 8 | (self.mask_mode & 3) << 12
        body |= int(self.swap) << 14 | int(self.compare) << 15 | int(self.last) << 16
        body |= int(self.diagnose) << 17 | (self.tp_entry & 7) << 18
        return body | header_check(body) << 28

    @classmethod
    def parse(cls, word):
        body = word & 0x0FFFFFFF
        valid = (word >> 28) == header_check(body) and (word >> 21) & 0x7F == 0
        header = cls(seq=word & 0xFF, capture_code=(word >> 8) & 0xF, mask_mode=(word >> 12) & 3,
                     swap=bool(word >> 14 & 1), compare=bool(word >> 15 & 1), last=bool(word >> 16 & 1),
                     diagnose=bool(word >> 17 & 1), tp_entry=(word >> 18) & 7)
        return header, valid


def header_check(body):
    check = 0xA
    for nibble in range(7):
        check ^= (body >> (4 * nibble)) & 0xF
    return check


@dataclass
class Descriptor:
    los: bool = False
    domain_en: int = 0xF
    pulses: list = field(default_factory=lambda: [1, 1, 1, 1])
    order: list = field(default_factory=lambda: [0, 1, 2, 3])
    gap: int = 0

    def word(self):
        word = int(self.los) | (self.domain_en & 0xF) << 1
        for d in range(4):
            word |= ((self.pulses[d] - 1) & 3) << (5 + 2 * d)
        for i in range(4):
            word |= (self.order[i] & 3) << (13 + 2 * i)
        return word | (self.gap & 0xF) << 21

    @classmethod
    def parse(cls, word):
        return cls(los=bool(word & 1), domain_en=(word >> 1) & 0xF,
                   pulses=[((word >> (5 + 2 * d)) & 3) + 1 for d in range(4)],
                   order=[(word >> (13 + 2 * i)) & 3 for i in range(4)],
                   gap=(word >> 21) & 0xF)


assert Descriptor().word() == DEFAULT_DESCRIPTOR
