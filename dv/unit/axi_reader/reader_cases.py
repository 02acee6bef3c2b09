"""Scenarios and a reference model of the in-field stream reader."""

import dataclasses
import pathlib

MASK64 = (1 << 64) - 1
MASK40 = (1 << 40) - 1
PREFETCH_DEPTH = 32
BURST_MAX = PREFETCH_DEPTH // 2
WINDOW_VIEW = 64
PAGE_BYTES = 4096
WORD_BYTES = 8
ERR_NONE = 0
ERR_FRAMING = 1
ERR_BUS = 3
ERR_UNDERRUN = 4
ERR_ABORT = 6
RESP_SLVERR = 2
RESP_DECERR = 3

# A held burst ("hold") steps out of the memory's queue for arg cycles, so later
# bursts overtake it
FAULT_KINDS = {"slverr": 1, "decerr": 2, "exokay": 3, "early": 4, "missing": 5, "stall": 6,
               "hold": 7}
TAGS = 16

# Cycles 0 to 3 are always in reset
POWER_ON_RESET = 4

# BUS_ERROR follows the session's error code, which shows two cycles after the
# error cycle e, so it holds the bad word's address from e + 3 on. No cycle is
# promised for the change itself, so e + 1 and e + 2 may show either value.
BUS_ERROR_SEEN_AFTER = 3


def word_data(addr):
    """Memory contents of the testbench, a fixed mix of the byte address."""
    return ((addr * 0x9E3779B97F4A7C15) & MASK64) ^ ((((addr & 0xFFFFFF) << 40) | addr) & MASK64)


@dataclasses.dataclass
class Session:
    start: int
    finish: int = 0
    abort: int = 0
    base: int = 0x1000
    words: int = 64
    burst_len: int = 16
    outstanding: int = 4
    period: int = 16
    delay: int = 64
    drain: int = 1024
    lbist_only: int = 0
    latency_min: int = 2
    latency_max: int = 12
    gap_percent: int = 10
    ready_percent: int = 70
    # Cycle in which the decoder detects a decode error (0: none)
    decode: int = 0


@dataclasses.dataclass
class Scenario:
    sessions: list
    cycles: int
    faults: list = dataclasses.field(default_factory=list)
    resets: list = dataclasses.field(default_factory=list)
    desire: list = dataclasses.field(default_factory=list)
    # arready rises after a request has been shown this many cycles (0: random)
    ready_after: int = 0

    def write(self, folder, name):
        folder = pathlib.Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        lines = [f"cycles {self.cycles}"]
        for s in self.sessions:
            lines.append(
                f"session {s.start} {s.finish} {s.abort} {s.base:x} {s.words} {s.burst_len} "
                f"{s.outstanding} {s.period} {s.delay} {s.drain} {s.lbist_only} "
                f"{s.latency_min} {s.latency_max} {s.gap_percent} {s.ready_percent} "
                f"{s.decode}")
        for addr, kind, arg in self.faults:
            lines.append(f"fault {addr:x} {FAULT_KINDS[kind]} {arg}")
        for at, length in self.resets:
            lines.append(f"reset {at} {length}")
        if self.ready_after:
            lines.append(f"ready_after {self.ready_after}")
        scenario = folder / f"{name}.scn"
        scenario.write_text("\n".join(lines) + "\n")
        desire = folder / f"{name}.desire"
        desire.write_text("\n".join(f"{d:02x}" for d in self.desire) + "\n")
        return scenario, desire

    def in_reset(self, cycle):
        if cycle < POWER_ON_RESET:
            return True
        return any(at <= cycle < at + length for at, length in self.resets)


def parse_log(path):
    events = {"ARV": [], "ARA": [], "R": [], "MOVE": [], "ERR": [], "DRAIN": [],
              "STATUS": [], "STARVED": [], "START": [], "END": [], "QUIET": [],
              "RREADY": [], "AVAIL": [], "DONE": []}
    for line in pathlib.Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        if kind == "ARV":
            events[kind].append((int(fields[1]), int(fields[2]), int(fields[3], 16),
                                 int(fields[4])))
        elif kind == "R":
            events[kind].append((int(fields[1]), int(fields[2]), int(fields[3]),
                                 int(fields[4]), int(fields[5], 16)))
        elif kind == "MOVE":
            events[kind].append((int(fields[1]), int(fields[2], 16)))
        elif kind == "STATUS":
            events[kind].append((int(fields[1]), int(fields[2]), int(fields[3], 16)))
        else:
            events[kind].append(tuple(int(f) for f in fields[1:]))
    return events


def burst_beats(addr, left, burst_len):
    page_words = (PAGE_BYTES - addr % PAGE_BYTES) // WORD_BYTES
    return min(burst_len, left, page_words)


def ideal_moves(session, desire, cycles):
    """Cycles (from S) of the words moved when the FIFO never runs dry."""
    moves = []
    window = 0
    for rel in range(1, cycles):
        point = rel >= session.delay and (rel - session.delay) % session.period == 0
        move = point and window <= WINDOW_VIEW and len(moves) < session.words
        want = desire[rel] if rel < len(desire) else 0
        taken = want if 0 < want <= window else 0
        window = window - taken + (WINDOW_VIEW if move else 0)
        if move:
            moves.append(rel)
    return moves


class ReaderModel:
    """Cycle model of the reader after the interface specification, In-field build.

    The logged address and data handshakes are stimulus at the ports. From them
    and the scripted window demand we predict every word moved, every error with
    its cycle and code, the session's end and error code, BUS_ERROR, the words
    delivered and the draining status.
    """

    def __init__(self, scenario, events):
        self.scn = scenario
        self.ev = events
        self.errors = []
        self.stale_beats = 0
        self.sessions = []
        # Beats forgotten at a drain limit and not yet returned, by tag
        self.forgotten = [0] * TAGS

    def fail(self, text):
        if len(self.errors) < 40:
            self.errors.append(text)

    def run(self):
        scn = self.scn
        ev = self.ev
        by_cycle = {}
        for kind in ("ARV", "R", "MOVE", "ERR", "START", "END", "STATUS"):
            for item in ev[kind]:
                by_cycle.setdefault((kind, item[0]), []).append(item)
        starved_logged = {item[0] for item in ev["STARVED"]}
        draining_logged = self._draining_trace()
        done = ev["DONE"][0][0] if ev["DONE"] else 0
        if not done:
            self.fail("simulation did not finish")
        for kind in ("QUIET", "RREADY", "AVAIL"):
            for item in ev[kind]:
                self.fail(f"{kind} violation in cycle {item[0]}")

        error_addr = 0
        # (error cycle, address) of a bus error that became the session's error
        addr_update = None
        bad_addr = 0
        # (error cycle, code) of a detected stream error
        pending = None
        failed = False
        tag = None
        session = None
        plan_index = -1
        fifo = []
        tracker = []
        beat_index = 0
        owed = 0
        open_bursts = 0
        over_since = None
        next_addr = 0
        left = 0
        window = 0
        delivered = 0
        end_cycle = None
        record = None
        session_start = 0
        session_drain = 0

        for c in range(done + 1):
            logged_errors = [item[1] for item in by_cycle.get(("ERR", c), [])]
            expect_errors = [pending[1]] if pending is not None and pending[0] == c else []
            if scn.in_reset(c):
                # A stream error detected in the cycle before reset still
                # leaves its register in the first reset cycle
                if logged_errors != expect_errors:
                    self.fail(f"cycle {c} in reset: expected errors {expect_errors}, saw "
                              f"{logged_errors}")
                pending = None
                failed = False
                error_addr = 0
                addr_update = None
                delivered = 0
                tag = None
                self.forgotten = [0] * TAGS
                session = None
                fifo, tracker = [], []
                beat_index = owed = open_bursts = 0
                over_since = None
                # The address channel is a flop, so a request may still rise
                # in the cycle in which reset arrives
                first_reset_cycle = c > 0 and not scn.in_reset(c - 1)
                for kind in ("ARV", "R", "MOVE"):
                    if kind == "ARV" and first_reset_cycle:
                        continue
                    if (kind, c) in by_cycle:
                        self.fail(f"{kind} in reset cycle {c}")
                continue

            # Status at the start of the cycle
            if addr_update is not None and c >= addr_update[0] + BUS_ERROR_SEEN_AFTER:
                error_addr = addr_update[1]
                addr_update = None
            logged_status = by_cycle.get(("STATUS", c), [])
            if len(logged_status) != 1:
                self.fail(f"cycle {c}: {len(logged_status)} status lines")
            for _, delivered_seen, addr_seen in logged_status:
                allowed = {error_addr}
                if addr_update is not None and c > addr_update[0]:
                    allowed.add(addr_update[1])
                if delivered_seen != delivered or addr_seen not in allowed:
                    self.fail(f"status in cycle {c}: {delivered_seen} words, {addr_seen:#x}; "
                              f"expected {delivered}, {' or '.join(hex(a) for a in allowed)}")

            starting = by_cycle.get(("START", c))
            open_now = (session is not None and end_cycle is None and not session.lbist_only
                        and not failed)

            # Read address, counted from the cycle it is raised. A request
            # decided in the end cycle is raised in the cycle after it.
            for _, arid, araddr, arlen in by_cycle.get(("ARV", c), []):
                beats = arlen + 1
                if session is None or (end_cycle is not None and c != end_cycle + 1):
                    self.fail(f"request raised in cycle {c} outside a session")
                    continue
                if end_cycle is not None:
                    record["after_end"] += 1
                if session.lbist_only:
                    self.fail(f"request in cycle {c} of an LBIST-only session")
                if tag is None:
                    tag = arid
                if arid != tag:
                    self.fail(f"arid {arid} in cycle {c}, session tag {tag}")
                expect = burst_beats(next_addr, left, session.burst_len)
                if araddr != next_addr or beats != expect:
                    self.fail(f"request in cycle {c}: {araddr:#x}+{beats}, expected "
                              f"{next_addr:#x}+{expect}")
                if araddr // PAGE_BYTES != (araddr + 8 * beats - 1) // PAGE_BYTES:
                    self.fail(f"request in cycle {c} crosses a 4 KB boundary")
                next_addr = (next_addr + 8 * expect) & MASK40
                left -= expect
                tracker.append(beats)
                owed += beats
                open_bursts += 1
                record["requests"] += 1
                if record["first_request"] is None:
                    record["first_request"] = c
                record["max_open"] = max(record["max_open"], open_bursts)
            if session is not None and end_cycle is None:
                if len(fifo) + owed > PREFETCH_DEPTH:
                    self.fail(f"cycle {c}: {len(fifo)} words held and {owed} owed")
                if open_bursts > session.outstanding:
                    self.fail(f"cycle {c}: {open_bursts} bursts outstanding")

            # Draining status, from the counts at the start of the cycle. It
            # also holds while the tag of the next start still owes beats.
            expect_draining = (over_since is not None and owed > 0
                               and c - over_since < session_drain)
            if tag is not None and self.forgotten[(tag + 1) % TAGS]:
                expect_draining = True
            if expect_draining != draining_logged(c):
                self.fail(f"draining {int(draining_logged(c))} in cycle {c}, expected "
                          f"{int(expect_draining)}")

            # Delivery point, decoder demand and errors. In the cycle after a
            # decode error the window has no room and the decoder takes nothing.
            error = None
            move = None
            if open_now and c > session_start:
                rel = c - session_start
                hold = bool(session.decode) and c == session.decode + 1
                point = rel >= session.delay and (rel - session.delay) % session.period == 0
                need = (point and not hold and window <= WINDOW_VIEW
                        and delivered < session.words)
                want = 0 if hold else (scn.desire[rel] if rel < len(scn.desire) else 0)
                starved = want > window
                all_delivered = delivered == session.words
                if starved != (c in starved_logged):
                    self.fail(f"window stand-in starved {c in starved_logged} in cycle {c}")
                if need:
                    record["needed"] += 1
                    if not fifo:
                        error = ERR_UNDERRUN
                    elif fifo[0][1]:
                        error = ERR_BUS
                        bad_addr = (session.base + 8 * delivered) & MASK40
                    else:
                        move = fifo.pop(0)[0]
                        if move != word_data((session.base + 8 * delivered) & MASK40):
                            self.fail(f"word {delivered} in the FIFO does not match memory")
                        delivered += 1
                if error is None and starved and all_delivered:
                    error = ERR_UNDERRUN
                taken = want if 0 < want <= window else 0
                window = window - taken + (WINDOW_VIEW if move is not None else 0)

            logged_moves = by_cycle.get(("MOVE", c), [])
            if move is not None:
                record["moves"].append(c)
                if len(logged_moves) != 1 or logged_moves[0][1] != move:
                    self.fail(f"cycle {c}: expected word {move:#018x} to move, saw "
                              f"{[hex(m[1]) for m in logged_moves]}")
            elif logged_moves:
                self.fail(f"unexpected word move in cycle {c}")

            # A detected error leaves the reader in the next cycle, its error
            # cycle, and the reader delivers nothing more in this session
            if logged_errors != expect_errors:
                self.fail(f"cycle {c}: expected errors {expect_errors}, saw {logged_errors}")
            stream_now = expect_errors[0] if expect_errors else None
            if stream_now is not None:
                record["error"] = (c, stream_now)
                pending = None
            if error is not None:
                record["detected"] = (c, error)
                pending = (c + 1, error)
                failed = True

            # Session end. Of the errors of one error cycle a decode error wins,
            # then a stream error, then an abort, and any error beats the final
            # compare.
            if session is not None and end_cycle is None and c > session_start:
                code = None
                if session.decode and c == session.decode + 1:
                    code = ERR_FRAMING
                elif stream_now is not None:
                    code = stream_now
                elif c == session.finish:
                    code = ERR_ABORT if session.abort else ERR_NONE
                logged_end = [item[1] for item in by_cycle.get(("END", c), [])]
                expect_end = [] if code is None else [code]
                if logged_end != expect_end:
                    self.fail(f"session end in cycle {c}: expected {expect_end}, saw {logged_end}")
                if code is not None:
                    end_cycle = c
                    over_since = c + 1
                    session_drain = session.drain
                    record["end"] = c
                    record["end_code"] = code
                    record["delivered"] = delivered
                    if code == ERR_BUS:
                        addr_update = (c, bad_addr)
            elif ("END", c) in by_cycle:
                self.fail(f"session end in cycle {c} outside a session")

            # Read data
            for _, rid, rresp, rlast, rdata in by_cycle.get(("R", c), []):
                if tag is None or rid != tag or not tracker:
                    self.stale_beats += 1
                    if record is not None:
                        record["stale"] += 1
                    if self.forgotten[rid]:
                        self.forgotten[rid] -= 1
                    continue
                last_by_count = beat_index == tracker[0] - 1
                bad = rresp in (RESP_SLVERR, RESP_DECERR) or bool(rlast) != last_by_count
                fifo.append((rdata, bad))
                if len(fifo) > PREFETCH_DEPTH:
                    self.fail(f"prefetch FIFO overflows in cycle {c}")
                if rlast or last_by_count:
                    owed -= tracker[0] - beat_index
                    tracker.pop(0)
                    open_bursts -= 1
                    beat_index = 0
                else:
                    owed -= 1
                    beat_index += 1

            # Drain limit reached: nothing is owed any more, and the beats
            # still out are charged to the session's tag
            if over_since is not None and c - over_since >= session_drain:
                if owed:
                    self.forgotten[tag] += owed
                tracker = []
                owed = open_bursts = beat_index = 0

            # Start clears the FIFO and the counts at the end of cycle S
            if starting:
                plan_index = starting[0][1]
                if c > POWER_ON_RESET and draining_logged(c - 1):
                    self.fail(f"start in cycle {c} while draining")
                if tag is not None and self.forgotten[(tag + 1) % TAGS]:
                    self.fail(f"start in cycle {c} takes tag {(tag + 1) % TAGS}, which still "
                              f"owes {self.forgotten[(tag + 1) % TAGS]} beats")
                session = scn.sessions[plan_index]
                session_start = c
                if tag is not None:
                    tag = (tag + 1) % 16
                fifo, tracker = [], []
                beat_index = owed = open_bursts = 0
                over_since = None
                end_cycle = None
                failed = False
                next_addr = session.base & ~7
                left = session.words if not session.lbist_only else 0
                window = 0
                delivered = 0
                record = {"start": c, "plan": plan_index, "moves": [], "error": None,
                          "detected": None, "end": None, "end_code": None, "delivered": 0,
                          "stale": 0, "requests": 0, "max_open": 0, "needed": 0,
                          "first_request": None, "after_end": 0}
                self.sessions.append(record)
        return self

    def _draining_trace(self):
        changes = sorted(self.ev["DRAIN"])

        def at(cycle):
            value = 0
            for when, level in changes:
                if when > cycle:
                    break
                value = level
            return bool(value)
        return at


def check(scenario, log):
    """Run the model over a log; return it with its list of mismatches."""
    return ReaderModel(scenario, parse_log(log)).run()


def random_desire(rng, cycles, busy=0.5, top=64):
    return [rng.randint(1, top) if rng.random() < busy else 0 for _ in range(cycles)]
