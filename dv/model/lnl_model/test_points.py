"""Test-point table: the LBIST phase rule, header entries and register words."""

TP_ENTRIES = 8
TP_GROUPS = 16
TP_GROUP_MASK = (1 << TP_GROUPS) - 1
TP_STREAM_BIT = 19
TP_ENTRY_LSB = 16
REG_TP_TABLE = 0x068
REG_TP_CTRL = 0x070
REG_TP_STATUS = 0x071
TP_PHASES_RESET = 1
TP_PHASES_MASK = 0xF

ZERO_TABLE = ((0, 0),) * TP_ENTRIES


def tp_phases(written):
    """P in use after a TP_CTRL write: 0 sets 1, above 8 sets 8."""
    value = written & TP_PHASES_MASK
    return min(max(value, 1), TP_ENTRIES)


def full_table(table):
    """Eight (start, enables) entries, the missing ones zero."""
    entries = [(int(start) & 0xFFFF, int(enables) & TP_GROUP_MASK) for start, enables in table or ()]
    if len(entries) > TP_ENTRIES:
        raise ValueError(f"a test-point table of {len(entries)} entries, at most {TP_ENTRIES}")
    return entries + [(0, 0)] * (TP_ENTRIES - len(entries))


def lbist_entry(table, phases, pattern):
    """Entry of LBIST pattern n: the highest k below P whose start is at most
    n. Entry 0 counts as starting at 0."""
    table = full_table(table)
    for entry in range(min(phases, TP_ENTRIES) - 1, 0, -1):
        if table[entry][0] <= pattern:
            return entry
    return 0


def stream_vector(table, entry):
    """Group enables of a stream pattern whose header names entry h."""
    return full_table(table)[entry][1] if entry else 0


def status_word(vector, entry, stream):
    """TP_STATUS while a pattern's vector is driven."""
    return vector | entry << TP_ENTRY_LSB | int(stream) << TP_STREAM_BIT


def table_words(table):
    """TP_TABLE register words, start in 31:16 and enables in 15:0."""
    return [start << 16 | enables for start, enables in full_table(table)]


def parse_table(text):
    """--tp-table: comma-separated start:enables entries from entry 0, enables in hex."""
    table = []
    for item in filter(None, text.split(",")):
        start, _, enables = item.partition(":")
        table.append((int(start, 0), int(enables, 16)))
    return full_table(table)


def pattern_points(table, phases, lbist_patterns, entries):
    """(entry, vector, stream) of every session pattern: the LBIST patterns
    by the phase rule, then the stream patterns by their header entries."""
    table = full_table(table)
    points = []
    for n in range(lbist_patterns):
        entry = lbist_entry(table, phases, n)
        points.append((entry, table[entry][1], False))
    points += [(entry, stream_vector(table, entry), True) for entry in entries]
    return points


def change_events(changes):
    """tp_enable edges: (cycle, value) where the value differs from the one
    before, starting from 0."""
    events = []
    value = 0
    for cycle, vector, *_ in changes:
        if vector != value:
            events.append((cycle, vector))
            value = vector
    return events
