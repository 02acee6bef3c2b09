"""Cycle scripts and a reference of the test-point rules for the unit testbench."""

import collections
import dataclasses
import random

ENTRIES = 8
PHASES_MAX = 8
GROUPS_MASK = 0xFFFF
PATTERN_MASK = 0xFFFF
# The session controller puts S on phase 3, and the sequencer decides on phase 0
PHASE_START = 3
TICK = 4
# Cycles 0 to 3 are in reset
POWER_ON_RESET = 4
# Signals of a script cycle line, most significant first
FIELDS = ("rst", "start", "running", "halt", "stop", "load", "lbist", "flush")


@dataclasses.dataclass
class Load:
    cycle: int
    lbist: int
    pattern: int
    entry: int


def pack(stream, entry, enables):
    return (stream << 19) | (entry << 16) | enables


def phase_entry(table, phases, pattern):
    """Highest entry below P whose start is at most the pattern; entry 0 starts at 0."""
    taken = 0
    for k in range(1, min(phases, ENTRIES)):
        if table[k][0] <= pattern:
            taken = k
    return taken


def header_enables(table, entry):
    return table[entry][1] if entry else 0


class Script:
    """Cycle-by-cycle inputs of the unit, built session by session.

    The sessions follow the session controller and the sequencer as the unit
    sees them: S on phase 3, first loads on phase 0 from S + 5, LBIST patterns
    numbered from 0, the flush two cycles ahead of its pulse, stop from e + 1
    until the next start, and running low from e + 2 after a stop, from k + 1
    to k + 3 after the last flush pulse k, and from r + 1 after a reset in r.
    After a stop the script may still raise first loads, which the unit must
    ignore.
    """

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.rows = []
        self.writes = collections.defaultdict(list)
        self.stop = 0
        for _ in range(POWER_ON_RESET):
            self.rows.append(self.row(rst=1))

    def row(self, **fields):
        rng = self.rng
        row = dict(rst=0, start=0, running=0, halt=0, stop=self.stop, load=0,
                   lbist=rng.getrandbits(1), pattern=rng.getrandbits(16),
                   entry=rng.getrandbits(3), flush=0)
        row.update(fields)
        return row

    def spacing(self):
        return TICK * self.rng.choice((1, 1, 1, 2, 3, 6))

    def random_table(self, patterns):
        rng = self.rng
        table = []
        for _ in range(ENTRIES):
            if rng.random() < 0.1:
                start = PATTERN_MASK
            else:
                start = rng.randint(0, patterns + patterns // 2 + 2)
            enables = 0 if rng.random() < 0.1 else rng.getrandbits(16)
            table.append((start, enables))
        return table

    def idle(self, cycles):
        for _ in range(cycles):
            self.rows.append(self.row())

    def abort_idle(self):
        """An abort while armed: halt with no session, stop from e + 1 and one
        running cycle of the stopping state."""
        self.stop = 0
        self.idle(self.rng.randint(1, 4))
        self.rows.append(self.row(halt=1))
        self.stop = 1
        self.rows.append(self.row(running=1))
        self.idle(self.rng.randint(2, 6))

    def reset_idle(self, length):
        for _ in range(length):
            self.rows.append(self.row(rst=1, stop=0))
        self.stop = 0
        self.idle(2)

    def session(self, spec):
        rng = self.rng
        base = len(self.rows)
        start = base + spec.get("gap", rng.randint(2, 8))
        while start % TICK != PHASE_START:
            start += 1

        # Table and phase count, written in the gap
        lbist = spec.get("lbist", 0)
        table = spec.get("table")
        table = self.random_table(lbist) if table is None else [
            (int(str(s), 0), int(str(e), 0)) for s, e in table]
        phases = spec.get("phases", rng.randint(1, PHASES_MAX))
        for k, (first, enables) in enumerate(table):
            self.writes[rng.randint(base, start)].append(f"t {k} {(first << 16) | enables:08x}")
        self.writes[rng.randint(base, start)].append(f"p {phases:x}")
        stop_fall = rng.randint(base, start)

        # First loads, then the flush of the last pattern
        stream = spec.get("stream", [])
        if isinstance(stream, int):
            stream = [rng.randint(0, ENTRIES - 1) for _ in range(stream)]
        loads = []
        cycle = start + 1 + TICK * rng.randint(1, 3)
        for number in range(lbist):
            loads.append(Load(cycle, 1, number, 0))
            cycle += self.spacing()
        for entry in stream:
            loads.append(Load(cycle, 0, rng.getrandbits(16), entry))
            cycle += self.spacing()
        flush = cycle if loads else None
        running_end = flush + 2 + rng.randint(1, 3) if loads else None

        def place(plan):
            if plan is None:
                return None
            if "load" in plan:
                return loads[plan["load"]].cycle + plan.get("offset", 0)
            return start + plan["cycle"]

        error = place(spec.get("stop"))
        reset = place(spec.get("reset"))
        reset_length = spec.get("reset", {}).get("length", 1)
        if error is not None and reset is not None:
            if error < reset:
                reset = None
            else:
                error = None
        if error is None and reset is None and running_end is None:
            raise ValueError("a session without patterns needs a stop or a reset")

        if error is not None:
            running_end = error + 2
            end = running_end + rng.randint(2, 8)
            loads = [load for load in loads if load.cycle <= error + 1]
            if flush is not None and flush > error:
                flush = None
            # First loads while stopped, which the unit must ignore
            for cycle in range(error + 2, end):
                if cycle % TICK == 0 and rng.random() < spec.get("stopped_loads", 0.3):
                    loads.append(Load(cycle, rng.getrandbits(1), rng.getrandbits(16),
                                      rng.getrandbits(3)))
        elif reset is not None:
            running_end = reset + 1
            end = reset + reset_length
            loads = [load for load in loads if load.cycle < reset]
            if flush is not None and flush >= reset:
                flush = None
        else:
            end = running_end

        at = {load.cycle: load for load in loads}
        for cycle in range(base, end):
            stop = self.stop if cycle < stop_fall else 0
            if error is not None and cycle > error:
                stop = 1
            if reset is not None and cycle > reset:
                stop = 0
            fields = dict(start=int(cycle == start), running=int(start < cycle < running_end),
                          halt=int(cycle == error), stop=stop, flush=int(cycle == flush),
                          rst=int(reset is not None and reset <= cycle < reset + reset_length))
            if cycle in at:
                load = at[cycle]
                fields.update(load=1, lbist=load.lbist, pattern=load.pattern, entry=load.entry)
            self.rows.append(self.row(**fields))
        self.stop = 1 if error is not None else 0

    def random_session(self):
        rng = self.rng
        spec = dict(lbist=rng.choice((0, 1, 5, 20, 40)), stream=rng.choice((0, 1, 4, 12)))
        if spec["lbist"] == 0 and spec["stream"] == 0:
            spec["stream"] = 3
        count = spec["lbist"] + spec["stream"]
        roll = rng.random()
        if roll < 0.3:
            spec["stop"] = dict(load=rng.randrange(count), offset=rng.randint(-4, 4))
        elif roll < 0.4:
            spec["reset"] = dict(load=rng.randrange(count), offset=rng.randint(-2, 6),
                                 length=rng.randint(1, 3))
        elif roll < 0.45:
            spec["stop"] = dict(cycle=0)
        return spec

    def text(self):
        lines = []
        for cycle, row in enumerate(self.rows):
            lines += self.writes.get(cycle, [])
            bits = "".join(str(row[name]) for name in FIELDS)
            lines.append(f"c {bits} {row['pattern']:04x} {row['entry']:x}")
        return "\n".join(lines) + "\n"


@dataclasses.dataclass
class Outcome:
    expected: list
    lbist_entries: collections.Counter
    header_entries: collections.Counter
    clears: collections.Counter


def reference(script):
    """Expected TP_STATUS in every cycle, from the rules as written."""
    table = [(0, 0)] * ENTRIES
    phases = 1
    state = None
    expected = [None]
    lbist_entries = collections.Counter()
    header_entries = collections.Counter()
    clears = collections.Counter()
    rows = script.rows
    for cycle, row in enumerate(rows):
        for line in script.writes.get(cycle, []):
            words = line.split()
            if words[0] == "t":
                value = int(words[2], 16)
                table[int(words[1])] = (value >> 16, value & GROUPS_MASK)
            else:
                phases = int(words[1], 16)
        pulse = cycle >= 2 and rows[cycle - 2]["flush"]
        if row["rst"]:
            clears["reset"] += state not in (None, 0)
            state = 0
        elif row["halt"] or row["stop"]:
            clears["stop"] += state not in (None, 0)
            state = 0
        elif pulse:
            clears["flush"] += state not in (None, 0)
            state = 0
        elif row["load"] and row["lbist"]:
            entry = phase_entry(table, phases, row["pattern"])
            lbist_entries[entry] += 1
            state = pack(0, entry, table[entry][1])
        elif row["load"]:
            entry = row["entry"]
            header_entries[entry] += 1
            state = pack(1, entry, header_enables(table, entry))
        expected.append(state)
    return Outcome(expected, lbist_entries, header_entries, clears)


def compare(outcome, log_text):
    """Mismatches between the logged port and status and the reference."""
    errors = []
    seen = 0
    for line in log_text.split("\n"):
        if not line:
            continue
        cycle, port, status = line.split()
        cycle, port, status = int(cycle), int(port, 16), int(status, 16)
        seen += 1
        if cycle >= len(outcome.expected) or outcome.expected[cycle] is None:
            continue
        want = outcome.expected[cycle]
        if status != want or port != want & GROUPS_MASK:
            errors.append(f"cycle {cycle}: tp_enable {port:04x} status {status:05x},"
                          f" expected status {want:05x}")
    if seen != len(outcome.expected):
        errors.append(f"{seen} cycles logged, {len(outcome.expected)} expected")
    return errors
