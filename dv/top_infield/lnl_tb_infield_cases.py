"""Case directories of the in-field testbench, written from the reference model."""

import argparse
import copy
import hashlib
import pathlib
import sys
from types import SimpleNamespace

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from lnl_model import cases, infield, profile  # noqa: E402
from lnl_model import session as session_module  # noqa: E402
from lnl_model.bits import BitWriter, to_words  # noqa: E402
from lnl_model.encoder import Encoding  # noqa: E402

DEFAULT_STREAM = dict(base=0x12_3456_7F40, burst=16, outstanding=4, period=16, delay=64, drain=1024,
                      extra_words=0)
DEFAULT_IRQ_ENABLE = 0x7
FAIL_LOG_ENTRIES = infield.FAIL_LOG_ENTRIES

REG_TP_TABLE = 0x068
REG_TP_CTRL = 0x070
REG_TP_STATUS = 0x071
TP_ENTRIES = 8
# A timed TP_STATUS read stays this many cycles clear of a tp_enable change,
# and of the cycles of another timed access
TP_READ_MARGIN = 2
TP_READ_SPACING = 4

# Options of the model's case tool, with its defaults
SESSION_DEFAULTS = dict(chains=256, length=64, patterns=4, lbist=0, swap=False, fail_last=False, compare=False,
                        setup=4, hold=4, pipe=0, capture="cloud", x_chains="", error=None, error_pattern=None,
                        flip_expect=False, flip_words="", cubes=None, fail_every=4, dense_fail=0, raw_fail=0,
                        end_groups=False, split_swap=False, watchdog=0, abort_cycle=None, probe=0,
                        swap_geometry="", tp_table="", tp_phases=1, tp_entries="", handmade_stream=False,
                        **cases.DIAGNOSIS_DEFAULTS)


def tool_defaults():
    """Every option of the model's case tool with its default, so that a spec
    can name an option that the tool gains later."""
    options = vars(cases.case_parser().parse_args(["top", "--seed", "0", "--out", "unused"]))
    return {k: v for k, v in options.items() if k not in ("command", "seed", "out")}


TOOL_DEFAULTS = tool_defaults()


def session_args(spec):
    """The model's case options for a spec of top_infield.json."""
    defaults = {**TOOL_DEFAULTS, **SESSION_DEFAULTS}
    options = {k: spec.get(k, v) for k, v in defaults.items() if k not in ("watchdog", "abort_cycle")}
    return argparse.Namespace(seed=spec["seed"], watchdog=0, abort_cycle=None, **options)


def stream_setup(spec, bits):
    settings = {**DEFAULT_STREAM, **spec.get("stream", {})}
    words = len(to_words(bits, infield.WORD_BITS)) + settings.pop("extra_words")
    return infield.StreamSetup(words=words, **settings)


def resolve_word(place, clean, setup):
    """A fault's word: a number, "after:N" (N words past what a clean session
    delivers), "cycle:C" (the first word a clean session delivers at or after
    cycle C) or "detect" (the word a clean session delivers in the cycle that
    detects its decode error)."""
    if isinstance(place, int):
        return place
    kind, _, value = place.partition(":")
    delivered = clean.ingress_log["word_cycles"]
    if kind == "after":
        word = len(delivered) + int(value)
    elif kind == "cycle":
        word = next(w for w, c in enumerate(delivered) if c >= int(value))
    elif kind == "detect":
        detect = clean.timing.detect_cycle
        if detect not in delivered:
            raise ValueError(f"no word is delivered in cycle {detect}, which detects the error")
        word = delivered.index(detect)
    else:
        raise ValueError(f"bad fault place {place}")
    if word >= setup.words:
        raise ValueError(f"fault word {word} is past the {setup.words} stream words")
    return word


def resolve_faults(spec, clean, setup):
    faults = {}
    for place, kind in spec.get("faults", []):
        word = resolve_word(place, clean, setup)
        if kind in (infield.EARLY_RLAST, infield.MISSING_RLAST):
            beat, beats = infield.burst_position(setup, word)
            # an early rlast needs a later beat, a missing one the last
            if kind == infield.EARLY_RLAST and beat == beats - 1:
                word -= 1
            if kind == infield.MISSING_RLAST:
                word += beats - 1 - beat
        faults[word] = kind
    return faults


def mid_session_cycle(clean, fraction):
    """A cycle inside a shift run, away from every pulse, a fraction into the session."""
    shifts = [pulse for pulse, _, _ in clean.timing.shifts]
    runs = [s for s, t in zip(shifts, shifts[1:]) if t == s + 4]
    return runs[int(len(runs) * fraction)] + 1


def operations(config, profiles, golden, setup, spec):
    """APB operations before the start (no CTRL.start)."""
    # Commits refused for the chain count and the hold block before the first
    # profile is active, with CTRL.start refused too, and again once it is
    # active, which keeps it
    refused = bool(spec.get("refused_commit"))
    ops = []
    if refused:
        ops += cases.refused_commit(profiles[0], chain_count=0) + cases.refused_commit(profiles[0])
        ops.append(f"refused {profile.REG_CTRL:03x} {profile.CTRL_START:08x}")
    writes = [w for w in cases.register_writes(config, profiles, golden)
              if w != (profile.REG_CTRL, profile.CTRL_START)]
    # WATCHDOG keeps its value across sessions, so a case that names it writes it, zero included
    if config.watchdog or "watchdog" in spec:
        writes.append((profile.REG_WATCHDOG, config.watchdog))
    writes += setup.registers()
    # TP_TABLE and TP_CTRL keep their values across sessions, so every case
    # writes them. TP_CTRL takes the spec's value as it stands, 0 or above 8 included.
    tp_writes = [(REG_TP_TABLE + i, start << 16 | enables) for i, (start, enables) in enumerate(config.tp_table)]
    tp_writes.append((REG_TP_CTRL, spec.get("tp_phases", 1)))
    writes = [w for w in writes if w[0] not in dict(tp_writes)] + tp_writes
    for address, data in writes:
        if address == profile.REG_LBIST and config.lbist_only:
            data |= infield.LBIST_ONLY
        if address == profile.REG_PROFILE_CTRL and data == profile.PROFILE_ACTIVATE and spec.get("activate_late"):
            if len(profiles) > 1:
                raise ValueError("a late activate needs a case without a second profile")
            continue
        ops.append(f"write {address:03x} {data:08x}")
        if address == profile.REG_PROFILE_CTRL:
            state = 2 if data == profile.PROFILE_COMMIT else 0
            ops.append(f"poll {profile.REG_PROFILE_STATUS:03x} {state:08x} 00000003")
            if refused and data == profile.PROFILE_COMMIT:
                # an accepted commit clears the refused flag
                ops.append(f"read {profile.REG_PROFILE_STATUS:03x} {state:08x} {cases.LAST_COMMIT_REFUSED | 3:08x}")
            if refused and data == profile.PROFILE_ACTIVATE:
                ops += cases.refused_commit(profiles[0])
                refused = False
    return ops


def final_operations(result, config, pops=False):
    ops = [f"poll {infield.REG_STATUS:03x} {infield.STATUS_DONE:08x} {infield.STATUS_DONE:08x}",
           f"read {infield.REG_STATUS:03x} {result.status:08x} {result.status_mask:08x}"]
    registers = result.registers
    session = result.session
    reads = [(infield.REG_CYCLES_LO, result.cycles & 0xFFFFFFFF), (infield.REG_CYCLES_HI, result.cycles >> 32),
             (infield.REG_PATTERNS, registers["PATTERNS"]), (infield.REG_STALLS, registers["STALLS"]),
             (infield.REG_SHIFTS, registers["SHIFTS"])]
    if result.error_code:
        reads += cases.misr_reads_after_error(session)
    else:
        reads += [(infield.REG_MISR_LO, session.misr_final & 0xFFFFFFFF),
                  (infield.REG_MISR_LO + 1, session.misr_final >> 32)]
        if config.lbist_patterns:
            reads += [(infield.REG_LBIST_MISR_LO, session.misr_lbist & 0xFFFFFFFF),
                      (infield.REG_LBIST_MISR_LO + 1, session.misr_lbist >> 32)]
    ops += [f"read {address:03x} {data:08x} ffffffff" for address, data in reads]

    # after an error and in a diagnosis case every entry is popped, otherwise
    # the oldest is read
    if result.error_code or pops:
        ops += cases.fail_log_operations(session.expect_mismatches)
        reads = []
    else:
        reads = [(infield.REG_FAIL_LOG_STATUS, registers["FAIL_LOG_STATUS"])]
        if "FAIL_LOG0" in registers:
            reads += [(infield.REG_FAIL_LOG0, registers["FAIL_LOG0"]),
                      (infield.REG_FAIL_LOG1, registers["FAIL_LOG1"])]
    if pops:
        # locked through the session, so it reads back as configured
        polarity = config.chain_polarity or 0
        reads += [(profile.REG_CHAIN_POLARITY + i, polarity >> 32 * i & 0xFFFFFFFF) for i in range(8)]
    reads.append((infield.REG_STREAM_STATUS, (result.delivered & 0xFFFFFF) << 8))
    # tp_enable is 0 after the end or stop, and the table is locked through the session
    reads.append((REG_TP_STATUS, 0))
    reads += [(REG_TP_TABLE + i, start << 16 | enables) for i, (start, enables) in enumerate(config.tp_table)]
    reads.append((REG_TP_CTRL, config.tp_phases))
    if result.error_code:
        # BUS_ERROR changes only when a bus error is the session's error, and
        # every case runs after a reset or after sessions without one
        address = result.bus_error or 0
        reads += [(infield.REG_BUS_ERROR_LO, address & 0xFFFFFFFF), (infield.REG_BUS_ERROR_HI, address >> 32)]
    reads.append((infield.REG_IRQ_STATUS, result.irq_status))
    ops += [f"read {address:03x} {data:08x} ffffffff" for address, data in reads]
    return ops


def tp_status_reads(session, end, avoid=()):
    """Timed TP_STATUS reads, one in the middle of every stretch of tp_enable
    that is long enough, before cycle end and clear of the cycles in avoid.
    Each is (cycle, expected TP_STATUS)."""
    changes = list(session.tp_changes)
    reads = []
    for (cycle, _, status), following in zip(changes, changes[1:] + [(end, 0, 0)]):
        first = cycle + TP_READ_MARGIN
        last = min(following[0], end) - 1 - TP_READ_MARGIN
        if last < first:
            continue
        middle = (first + last) // 2
        if any(abs(middle - other) < TP_READ_SPACING for other in [*avoid, *(c for c, _ in reads)]):
            continue
        reads.append((middle, status))
    return reads


def write_lines(path, lines):
    path.write_text("".join(line + "\n" for line in lines))


# Hand-made hold stream: 32 symbols of 5 bits, so that index 31 is used
HANDMADE_BITS = 5
HANDMADE_SYMBOLS = 32
HANDMADE_INVERTED = 31
HANDMADE_HOLD = 30
HANDMADE_FAIL_CLUSTER = 29
HANDMADE_FAIL_BLOCK = 28
HANDMADE_HOLD_BLOCK = 27
# Static mask for every pattern, which covers the cloud's X chains
HANDMADE_MASK_MODE = 3


def handmade_profile(args, rng):
    """A full code with the hold entry beside the inverted cell at index 31."""
    len_count = [0] * 17
    len_count[HANDMADE_BITS] = HANDMADE_SYMBOLS
    cells = [(int(rng.integers(0, 64)), int(rng.integers(0, 2))) for _ in range(HANDMADE_SYMBOLS)]
    cells[HANDMADE_INVERTED] = (int(rng.integers(0, 64)), 1)
    cells[HANDMADE_HOLD] = (0, 0)
    hold = [False] * HANDMADE_SYMBOLS
    hold[HANDMADE_HOLD] = True
    return profile.Profile(len_count=len_count, cells=cells, fail_cluster=HANDMADE_FAIL_CLUSTER,
                           log2_len=[i % 4 for i in range(HANDMADE_SYMBOLS)],
                           dictionary=[int(rng.integers(0, 256)) for _ in range(HANDMADE_SYMBOLS)],
                           fail_block=HANDMADE_FAIL_BLOCK, chain_count=args.chains, chain_length=args.length,
                           hold=hold, hold_block=HANDMADE_HOLD_BLOCK, hold_block_enable=True)


def handmade_encoding(args):
    """A stream written step by step rather than encoded: groups of cell 31,
    hold groups beside it and failed clusters whose blocks alternate raw and
    held, so that held blocks between raw blocks fall across stream words.
    Groups may run into the next pattern, except from the last one."""
    rng = np.random.default_rng(args.seed + 4099)
    table = handmade_profile(args, rng)
    widths = profile.cluster_widths(table.chain_count)
    total = table.chain_length * len(widths)
    writer = BitWriter()
    headers, positions = [], []
    leftover = 0
    for number in range(args.patterns):
        last = number == args.patterns - 1
        header = profile.Header(seq=number & 0xFF, capture_code=number % len(cases.DESCRIPTORS),
                                mask_mode=HANDMADE_MASK_MODE, last=last)
        headers.append(header)
        positions.append(len(writer))
        writer.raw(header.word(), 32)
        placed = min(leftover, total)
        leftover -= placed
        step = 0
        while placed < total:
            kind = ("inverted", "hold", "failed", "other", "hold", "failed")[step % 6]
            step += 1
            if kind == "failed":
                writer.codeword(HANDMADE_FAIL_CLUSTER, HANDMADE_BITS)
                for block in range(-(-widths[placed % len(widths)] // 8)):
                    if block % 2:
                        writer.codeword(HANDMADE_HOLD_BLOCK, HANDMADE_BITS)
                    else:
                        writer.codeword(HANDMADE_FAIL_BLOCK, HANDMADE_BITS)
                        writer.raw(int(rng.integers(0, 256)), 8)
                placed += 1
                continue
            cell = {"inverted": HANDMADE_INVERTED, "hold": HANDMADE_HOLD}.get(kind, int(rng.integers(0, 27)))
            room = total - placed
            lengths = [i for i in range(HANDMADE_SYMBOLS) if not last or 1 << table.log2_len[i] <= room]
            index = lengths[int(rng.integers(0, len(lengths)))]
            writer.codeword(cell, HANDMADE_BITS)
            writer.codeword(index, HANDMADE_BITS)
            size = 1 << table.log2_len[index]
            placed += min(size, room)
            leftover = size - min(size, room)
    return Encoding(bits=writer.array(), profiles=[table], headers=headers, slices=[], expect=[[]] * args.patterns,
                    header_positions=positions)



# The cases of one sweep share their session and differ only in where it
# stops or which word is faulted, so we keep the session builds and cloud
# responses of this process and compute each once. A copy of the
# configuration is handed out because the case writer changes it. The
# responses are bounded in bytes, so that a long run such as the full-size
# session-time run does not hold all of them.
SESSION_MEMO_LIMIT = 64
RESPONSE_MEMO_BYTES = 256 << 20
_sessions = {}
_responses = {}
_response_bytes = [0]


def session_key(spec):
    """The session build a spec asks for, as a key shared by the cases that build it alike."""
    return repr(sorted(vars(session_args(spec)).items()))


def memo_capture(capture, session):
    # keyed by the session, not the capture's id, which a cleared memo may hand to another
    def cached(values, unknown, **options):
        digest = hashlib.blake2b(values.tobytes() + unknown.tobytes(), digest_size=20).digest()
        key = (session, values.shape, digest, tuple(sorted(options.items())))
        if key not in _responses:
            out, out_unknown = capture(values, unknown, **options)
            size = out.nbytes + out_unknown.nbytes
            if _response_bytes[0] + size > RESPONSE_MEMO_BYTES:
                _responses.clear()
                _response_bytes[0] = 0
            _responses[key] = out, out_unknown
            _response_bytes[0] += size
        out, out_unknown = _responses[key]
        return out.copy(), out_unknown.copy()
    return cached


def make_session(spec):
    key = session_key(spec)
    if key not in _sessions:
        if len(_sessions) >= SESSION_MEMO_LIMIT:
            _sessions.clear()
        args = session_args(spec)
        _, config, encoding, capture = cases.make_session(args)
        if args.handmade_stream:
            encoding = handmade_encoding(args)
        _sessions[key] = (config, encoding, memo_capture(capture, key))
    config, encoding, capture = _sessions[key]
    return copy.deepcopy(config), copy.deepcopy(encoding), capture


def predict_case(spec):
    """Model runs of a spec: the clean session and the one the test plants."""
    config, encoding, capture = make_session(spec)
    config.lbist_only = spec.get("lbist_only", False)
    setup = stream_setup(spec, encoding.bits)
    light = spec.get("light", False)
    clean = infield.run_infield(config, encoding.bits, encoding.profiles, setup, capture=capture, keep=not light)

    if spec.get("watchdog") is not None:
        watchdog = spec["watchdog"]
        config.watchdog = mid_session_cycle(clean, watchdog) if isinstance(watchdog, float) else watchdog
    abort = spec.get("abort")
    if isinstance(abort, float):
        abort = mid_session_cycle(clean, abort)
    faults = resolve_faults(spec, clean, setup)
    if not faults and not config.watchdog and abort is None:
        return config, encoding, setup, faults, clean, clean, abort
    goldens = (clean.session.golden_lbist, clean.session.golden_final)
    result = infield.run_infield(config, encoding.bits, encoding.profiles, setup, faults=faults, goldens=goldens,
                                 capture=capture, keep=not light, abort_cycle=abort)
    return config, encoding, setup, faults, clean, result, abort


def write_case(spec, directory):
    """Write one case directory; return the model's result."""
    out = pathlib.Path(directory)
    out.mkdir(parents=True, exist_ok=True)
    config, encoding, setup, faults, clean, result, abort = predict_case(spec)
    session = result.session
    timing = result.timing
    light = spec.get("light", False)

    write_lines(out / "config.txt", operations(config, encoding.profiles, clean.session, setup, spec))
    pops = cases.diagnosis_options(session_args(spec))
    write_lines(out / "final.txt", final_operations(result, config, pops))
    write_lines(out / "stream.txt", [])
    write_lines(out / "locks.txt", infield.lock_operations(setup))
    cases.write_partition(out, config)
    if not light:
        # a light case keeps no shifts, so the partition counts its pulses only
        cases.write_toggles(out, session)

    first = session.patterns[0]
    events = [f"geometry {session.loaded_chain_counts[0]} {first.length}"]
    if spec.get("tp_reads"):
        # the abort write and the reads share the APB, so they keep apart
        stop = timing.error_cycle if result.error_code else timing.final_cycle
        avoid = [abort - 1] if abort is not None else []
        events += [f"access {cycle} read {REG_TP_STATUS:03x} {status:08x} ffffffff"
                   for cycle, status in tp_status_reads(session, stop, avoid)]
    if light:
        events += [text for _, text in cases.tp_events(session)]
    else:
        events += [line for line in cases.top_events(session) if not line.startswith("out ")]
        for index, rows in enumerate(session.loaded):
            if session.patterns[index].complete:
                write_lines(out / f"load_{index}.txt", [cases.slice_hex(row) for row in rows])
    end = max(timing.final_cycle, timing.gates_open, timing.done_cycle) + 4
    events += [f"end {end}", f"free {timing.gates_open}"]
    write_lines(out / "events.txt", events)

    words = to_words(encoding.bits, infield.WORD_BITS)
    rng = np.random.default_rng(spec["seed"] + 1000)
    filler = [int(rng.integers(0, 1 << 63)) * 2 + 1 for _ in range(max(0, setup.words - len(words)))]
    write_lines(out / "memory.txt", [f"{w} {d:016x}" for w, d in enumerate((words + filler)[:setup.words])])

    end_of_session = timing.error_cycle if result.error_code else timing.final_cycle
    lines = [f"start {spec.get('start', 'sm')}", f"base {setup.base:010x}", f"words {setup.words}",
             f"burst {setup.burst} {setup.outstanding}", f"timing {setup.period} {setup.delay}",
             f"drain {setup.drain}", f"lbist_only {int(config.lbist_only)}",
             f"activate_late {int(spec.get('activate_late', False))}", f"light {int(light)}"]
    lines += [f"fault {word} {kind}" for word, kind in sorted(faults.items())]
    lines += [f"deliver {cycle}" for cycle in result.ingress_log["word_cycles"]]
    lines += [f"done {result.done_cycle}", f"end_of_session {end_of_session}", f"error {result.error_code}",
              f"pass {int(result.passed)}", f"fail {int(result.failed)}", f"cycles {result.cycles}",
              f"pulses {timing.shift_ticks + len({cycle for _, cycle, _ in timing.captures})}",
              f"irq {spec.get('irq_enable', DEFAULT_IRQ_ENABLE):x} {result.irq_status:x}"]
    if result.error_code or pops:
        # the final checks pop the whole log, and no rule says whether a pop
        # clears the overflow flag
        overflow = len(session.expect_mismatches) > infield.FAIL_LOG_ENTRIES
        lines.append(f"irq_after_clear 0 {0xF if overflow else 0x1F:x}")
    if abort is not None:
        lines.append(f"abort {abort}")
    write_lines(out / "infield.txt", lines)
    return result


def fail_log_entries(session):
    """Every failure-log entry of a session, before the log drops any."""
    fields = ("pattern", "shift", "mismatch", "pass_number", "diagnose")
    return [SimpleNamespace(**dict(zip(fields, session_module.entry_fields(entry))))
            for entry in session.expect_mismatches]


def diagnosis_counts(session):
    """Diagnosis patterns of a session and their passes."""
    diagnosed = [pattern for pattern in session.patterns if pattern.diagnose]
    return SimpleNamespace(patterns=len(diagnosed), passes=sum(pattern.passes for pattern in diagnosed),
                           rotations=list(session.rotations))


def describe(result):
    timing = result.timing
    ending = (f"error {result.error_code} in cycle {timing.error_cycle}" if result.error_code
              else f"{result.cycles} cycles, {'pass' if result.passed else 'fail'}")
    return f"{ending}, {result.delivered} words delivered, done in S+{result.done_cycle}"
