"""In-field build: AXI stream ingress and session prediction."""

import argparse
from dataclasses import dataclass, field

from .ingress import Ingress
from .predictor import ERROR_BUS, ERROR_UNDERRUN
from .session import (STATUS_DONE, STATUS_FAIL, STATUS_FINAL_MATCH, STATUS_LBIST_MATCH, STATUS_PASS, entry_fields,
                      run_session)

WORD_BITS = 64
WORD_BYTES = 8
PREFETCH_WORDS = 32
BURST_BOUNDARY = 4096
# a delivery point is needed while the window has room for a whole word
DELIVERY_ROOM = 64

# Register addresses and fields of the in-field build
REG_STATUS = 0x002
REG_CYCLES_LO = 0x004
REG_CYCLES_HI = 0x005
REG_PATTERNS = 0x006
REG_STALLS = 0x007
REG_SHIFTS = 0x00B
REG_MISR_LO = 0x014
REG_LBIST_MISR_LO = 0x016
REG_FAIL_LOG0 = 0x030
REG_FAIL_LOG1 = 0x031
REG_FAIL_LOG_STATUS = 0x032
REG_STREAM_BASE_LO = 0x050
REG_STREAM_BASE_HI = 0x051
REG_STREAM_WORDS = 0x052
REG_STREAM_BURST = 0x053
REG_STREAM_TIMING = 0x054
REG_STREAM_DRAIN = 0x055
REG_STREAM_STATUS = 0x056
REG_BUS_ERROR_LO = 0x057
REG_BUS_ERROR_HI = 0x058
REG_IRQ_ENABLE = 0x05C
REG_IRQ_STATUS = 0x05D

LBIST_ONLY = 1 << 31
IRQ_DONE = 1 << 0
IRQ_FAIL = 1 << 1
IRQ_ERROR = 1 << 2
IRQ_LOG = 1 << 3
IRQ_OVERFLOW = 1 << 4
FAIL_LOG_ENTRIES = 16

# Memory faults on one stream word. A bad word reaches the FIFO with its bad
# flag; a lost word and every word after it never arrive.
SLVERR = "slverr"
DECERR = "decerr"
EXOKAY = "exokay"
EARLY_RLAST = "early_rlast"
MISSING_RLAST = "missing_rlast"
LOST = "lost"
BAD_FAULTS = frozenset((SLVERR, DECERR, EARLY_RLAST, MISSING_RLAST))
FAULTS = BAD_FAULTS | {EXOKAY, LOST}


@dataclass
class StreamSetup:
    """STREAM_* register settings."""

    base: int = 0
    words: int = 0
    burst: int = 16
    outstanding: int = 4
    period: int = 16
    delay: int = 64
    drain: int = 1024

    def registers(self):
        return [
            (REG_STREAM_BASE_LO, self.base & 0xFFFFFFFF),
            (REG_STREAM_BASE_HI, self.base >> 32 & 0xFF),
            (REG_STREAM_WORDS, self.words),
            (REG_STREAM_BURST, self.burst | self.outstanding << 8),
            (REG_STREAM_TIMING, self.period | self.delay << 16),
            (REG_STREAM_DRAIN, self.drain),
        ]

    def address(self, word):
        return self.base + WORD_BYTES * word


# Stream registers: configuration, locked while a session runs and while the reader drains
STREAM_CONFIG = (REG_STREAM_DRAIN, REG_STREAM_BASE_LO, REG_STREAM_BASE_HI, REG_STREAM_WORDS, REG_STREAM_BURST,
                 REG_STREAM_TIMING)
# half the prefetch FIFO
BURST_LIMIT = PREFETCH_WORDS // 2
OUTSTANDING_LIMIT = 8
READ_MASKS = {REG_STREAM_BASE_LO: 0xFFFFFFF8, REG_STREAM_BASE_HI: 0xFF, REG_STREAM_WORDS: 0xFFFFFFFF,
              REG_STREAM_BURST: 0xF3F, REG_STREAM_TIMING: 0xFFFF00FF, REG_STREAM_DRAIN: 0xFFFF}


class StreamRegisters:
    """STREAM_* configuration registers as APB sees them."""

    def __init__(self, setup):
        self.values = {address: data & READ_MASKS[address] for address, data in setup.registers()}

    @staticmethod
    def in_range(address, data):
        if address == REG_STREAM_BURST:
            return 1 <= data & 0x3F <= BURST_LIMIT and 1 <= data >> 8 & 0xF <= OUTSTANDING_LIMIT
        if address == REG_STREAM_TIMING:
            return data & 0xFF >= 1 and data >> 16 >= 1
        return True

    def write(self, address, data, running=False, draining=False):
        """Whether the write is taken (False: PSLVERR and no effect)."""
        if address in STREAM_CONFIG and (running or draining):
            return False
        if not self.in_range(address, data):
            return False
        self.values[address] = data & READ_MASKS[address]
        return True

    def read(self, address):
        return self.values[address]

    def other_value(self, address):
        """A write that would be taken outside a session, differing from the register."""
        value = self.values[address]
        if address == REG_STREAM_BURST:
            burst, limit = value & 0x3F, value >> 8 & 0xF
            return (2 if burst != 2 else 3) | (1 if limit != 1 else 2) << 8
        if address == REG_STREAM_TIMING:
            period, delay = value & 0xFF, value >> 16
            return (period % 255 + 1) | (delay % 65535 + 1) << 16
        if address == REG_STREAM_BASE_LO:
            return value ^ 0x100
        return (value + 1) & READ_MASKS[address]


def lock_operations(setup):
    """Refused writes of every stream register in a session and their read-back,
    as register operations (the first pair is STREAM_DRAIN)."""
    registers = StreamRegisters(setup)
    ops = []
    for address in STREAM_CONFIG:
        data = registers.other_value(address)
        assert not registers.write(address, data, running=True)
        assert not registers.write(address, data, draining=True)
        ops += [f"refused {address:03x} {data:08x}",
                f"read {address:03x} {registers.read(address):08x} {READ_MASKS[address]:08x}"]
    return ops


def bursts(setup):
    """(first word, beats) of every burst the reader requests, in order."""
    out = []
    word = 0
    while word < setup.words:
        to_boundary = (BURST_BOUNDARY - setup.address(word) % BURST_BOUNDARY) // WORD_BYTES
        beats = min(setup.burst, setup.words - word, to_boundary)
        out.append((word, beats))
        word += beats
    return out


def burst_position(setup, word):
    """Beat index of a word in its burst, and the burst's beat count."""
    for first, beats in bursts(setup):
        if first <= word < first + beats:
            return word - first, beats
    raise ValueError(f"word {word} is past the stream")


class InfieldIngress(Ingress):
    """Prefetch FIFO to window at the delivery points S + D + kP.

    Memory is taken to keep the FIFO ahead of every needed delivery point, so
    only the test's own faults decide what a needed point finds: a lost word
    leaves the FIFO empty (underrun), a bad word raises a bus error. A point
    in a closed cycle is not needed, and closed_points keeps it with the
    window count at its start while words remain.
    """

    word_bits = WORD_BITS

    def __init__(self, setup, faults=None, reading=True):
        super().__init__()
        self.setup = setup
        # an LBIST-only session requests nothing, so no point is ever needed
        self.words = setup.words if reading else 0
        self.faults = dict(faults or {})
        for word, kind in self.faults.items():
            if kind not in FAULTS:
                raise ValueError(f"unknown memory fault {kind} on word {word}")
        self.delivered = 0
        self.log = {"word_cycles": [], "needed_points": 0, "bus_error_address": None,
                    "stream_error": None, "closed_points": []}

    def exhausted(self):
        return self.delivered >= self.words

    def cycle(self, cycle, phase, window_count, closed=False):
        setup = self.setup
        if cycle < setup.delay or (cycle - setup.delay) % setup.period:
            return 0, None
        if closed and self.delivered < self.words:
            self.log["closed_points"].append((cycle, window_count))
        if closed or window_count > DELIVERY_ROOM or self.delivered >= self.words:
            return 0, None
        self.log["needed_points"] += 1
        fault = self.faults.get(self.delivered)
        if fault == LOST:
            self.log["stream_error"] = (ERROR_UNDERRUN, cycle)
            return 0, ERROR_UNDERRUN
        if fault in BAD_FAULTS:
            self.log["stream_error"] = (ERROR_BUS, cycle)
            self.log["bus_error_address"] = setup.address(self.delivered)
            return 0, ERROR_BUS
        self.delivered += 1
        self.log["word_cycles"].append(cycle)
        return 1, None


@dataclass
class InfieldResult:
    session: object
    setup: StreamSetup
    ingress_log: dict
    error_code: int
    error_cycle: int
    done_cycle: int
    cycles: int
    passed: bool
    failed: bool
    status: int
    status_mask: int
    delivered: int
    bus_error: int
    irq_status: int
    registers: dict = field(default_factory=dict)
    # (first word, beats, rise cycle) of every read request, or None when memory timing decides them
    requests: list = None

    @property
    def timing(self):
        return self.session.timing


def known_requests(config, setup, timing):
    """Read requests as (first word, beats, rise cycle) where memory timing
    cannot move them, or None. An LBIST-only session requests nothing. A
    session stopped in S raises the burst decided in S, in S + 1, and no
    other, provided no request of an earlier session still waits for arready."""
    if config.lbist_only:
        return []
    if timing.error_cycle == 0:
        return [(word, beats, 1) for word, beats in bursts(setup)[:1]]
    return None


def run_infield(config, bits, profiles, setup, faults=None, goldens=None, keep=True, abort_cycle=None,
                **options):
    """Predict one in-field session.

    goldens is (GOLDEN_LBIST, GOLDEN_FINAL), by default the good machine's
    signatures from the model. abort_cycle is the error cycle of a CTRL.abort,
    S + 1 for one performed in S, and S for one performed in the cycle of an
    accepted sm_start. options go to run_session (capture).
    """
    if abort_cycle is not None and abort_cycle < 0:
        # armed in S only, so an abort before S finds no session and has no effect
        abort_cycle = None
    ingress = InfieldIngress(setup, faults, reading=not config.lbist_only)
    result = run_session(config, bits, profiles, report_errors=True, keep=keep, ingress=ingress,
                         abort_cycle=abort_cycle, **options)
    timing = result.timing
    golden_lbist, golden_final = goldens if goldens else (result.golden_lbist, result.golden_final)

    error = timing.error_code
    mismatches = result.expect_mismatches
    lbist_match = result.misr_lbist == golden_lbist
    final_match = result.misr_final == golden_final
    status = STATUS_DONE | error << 8
    status_mask = STATUS_DONE | STATUS_PASS | STATUS_FAIL | 0xF << 8
    passed = failed = False
    if not error:
        passed = not mismatches and final_match and (lbist_match or not config.lbist_patterns)
        failed = not passed
        status |= STATUS_PASS if passed else STATUS_FAIL
        status |= STATUS_FINAL_MATCH if final_match else 0
        status_mask |= STATUS_FINAL_MATCH
        if config.lbist_patterns:
            status |= STATUS_LBIST_MATCH if lbist_match else 0
            status_mask |= STATUS_LBIST_MATCH

    irq = IRQ_DONE
    irq |= IRQ_FAIL if failed else 0
    irq |= IRQ_ERROR if error else 0
    irq |= IRQ_LOG if mismatches else 0
    irq |= IRQ_OVERFLOW if len(mismatches) > FAIL_LOG_ENTRIES else 0

    registers = dict(timing.registers)
    registers["FAIL_LOG_STATUS"] = (min(len(mismatches), FAIL_LOG_ENTRIES)
                                    | (1 << 8 if len(mismatches) > FAIL_LOG_ENTRIES else 0)
                                    | max(0, len(mismatches) - FAIL_LOG_ENTRIES) << 16)
    if mismatches:
        pattern, shift, mismatch, rotation, diagnose = entry_fields(mismatches[0])
        registers["FAIL_LOG0"] = mismatch | shift << 16 | 1 << 31
        registers["FAIL_LOG1"] = pattern | rotation << 16 | diagnose << 20

    return InfieldResult(session=result, setup=setup, ingress_log=ingress.log, error_code=error,
                         error_cycle=timing.error_cycle, done_cycle=timing.done_cycle,
                         cycles=timing.registers["CYCLES"], passed=passed, failed=failed, status=status,
                         status_mask=status_mask, delivered=ingress.delivered,
                         bus_error=ingress.log["bus_error_address"] if error == ERROR_BUS else None,
                         irq_status=irq, registers=registers, requests=known_requests(config, setup, timing))


def session_time(lbist_patterns, topup, name="uniform", chain_count=256, chain_length=1024, period=16,
                 delay=64, pipe=0, hold=0):
    """Cycle count of an LBIST session with top-up, read from memory."""
    from . import cubes
    from .bits import to_words
    from .session import SessionConfig, build_stream

    stream_seed, lbist_seed = cubes.seeds()
    config = SessionConfig(stream_seed=stream_seed, lbist_seed=lbist_seed, lbist_patterns=lbist_patterns, pipe=pipe,
                           lbist_hold=hold)
    encoding = build_stream(cubes.cube_set(name, topup, chain_count, chain_length), config)
    setup = StreamSetup(words=len(to_words(encoding.bits, WORD_BITS)), period=period, delay=delay)
    return run_infield(config, encoding.bits, encoding.profiles, setup, keep=False)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="lnl_model.infield")
    parser.add_argument("--lbist", type=int, default=4096)
    parser.add_argument("--topup", type=int, default=8)
    parser.add_argument("--set", choices=("uniform", "cone"), default="uniform")
    parser.add_argument("--chains", type=int, default=256)
    parser.add_argument("--length", type=int, default=1024)
    parser.add_argument("--pipe", type=int, default=0, help="SE_TIMING.pipe, 0 to 4")
    parser.add_argument("--hold", type=int, default=0, choices=range(4), help="LBIST.hold, the hold rate k")
    args = parser.parse_args(argv)
    result = session_time(args.lbist, args.topup, args.set, args.chains, args.length, pipe=args.pipe,
                          hold=args.hold)
    print(f"in-field, {args.lbist} LBIST at k = {args.hold} + {args.topup} {args.set} top-up patterns at "
          f"{args.chains} x {args.length}, pipe {args.pipe}: {result.cycles} cycles, error {result.error_code}, "
          f"{result.delivered} words delivered")


if __name__ == "__main__":
    main()
