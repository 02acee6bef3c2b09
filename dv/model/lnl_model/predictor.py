"""Cycle predictor of a tester-build session.

Cycles are counted from S, the cycle of the session start pulse, so cycle 1 is
the phase-0 cycle of the first tick after the sync tick (tick 1).
"""

from collections import deque
from dataclasses import dataclass, field

from .decoder import COND_COMMAND, COND_ERROR, COND_EXPECT, COND_HEADER, COND_NONE, NO_COMMAND, PATTERN_COMMAND

STREAM_FIFO_WORDS = 128
WINDOW_BITS = 128
INGRESS_BITS = 16
COMMAND_FIFO = 64
RECORD_QUEUE = 3
EXPECT_QUEUE = 4
DEADLOCK_CYCLES = 200_000


@dataclass
class SessionPattern:
    length: int
    per_slice: int
    compare: bool
    last: bool
    stream: bool
    descriptor: object


@dataclass
class Timing:
    taken_ticks: list = field(default_factory=list)
    word_cycles: list = field(default_factory=list)
    action_cycles: list = field(default_factory=list)
    shifts: list = field(default_factory=list)
    captures: list = field(default_factory=list)
    scan_enable: list = field(default_factory=list)
    stall_ticks: int = 0
    shift_ticks: int = 0
    final_cycle: int = 0
    gates_open: int = 0
    error_cycle: int = None
    done_cycle: int = 0

    @property
    def cycle_count(self):
        return self.final_cycle


def tick_of(cycle):
    return (cycle + 3) // 4


def capture_schedule(descriptor, last_shift, setup, hold):
    """Scan-enable fall, capture pulses [(cycle, domain)] and the last pulse cycle."""
    if descriptor.los:
        fall = last_shift
        pulses = [(last_shift + i, d) for d in range(4) if descriptor.domain_en >> d & 1
                  for i in range(1, descriptor.pulses[d] + 1)]
    else:
        fall = last_shift + hold
        start = last_shift + hold + setup
        pulses = []
        for d in descriptor.order:
            if descriptor.domain_en >> d & 1:
                pulses.extend((start + i, d) for i in range(descriptor.pulses[d]))
                start = pulses[-1][0] + descriptor.gap + 1
    pulses.sort()
    return fall, pulses, pulses[-1][0]


def predict(actions, patterns, setup, hold, stream_words, lbist_patterns=0, keep_shifts=True, error_action=None):
    """Simulate the timing contract cycle by cycle until the final compare.

    error_action is the index of the action in which the decoder finds an
    error. Its pushes still happen, and the session stops after it.
    """
    timing = Timing()
    action_count = len(actions)
    action_cycles = [0] * action_count
    stream_geometry = [p.per_slice for p in patterns if p.stream]

    fifo = 0
    window = 0
    next_action = 0
    commands = deque()
    records = 0
    expects = 0

    # assembler
    first = patterns[0]
    lbist_left = lbist_patterns * first.length * first.per_slice
    per_slice = first.per_slice if lbist_patterns else 0
    full = [False, False]
    fill = 0
    fill_count = 0
    head_done = 0
    next_geometry = 0
    take = 0

    # sequencer
    mode = "load"
    load_pattern, load_index = 0, 0
    unload_pattern, unload_index = -1, 0
    earliest = 1 + setup
    timing.scan_enable.append((1, 1))
    last_progress = 0

    cycle = 0
    error_cycle = None
    while mode != "done":
        cycle += 1
        if error_cycle is not None and cycle > error_cycle + 1:
            break
        phase = (cycle - 1) & 3
        if cycle - last_progress > DEADLOCK_CYCLES:
            raise RuntimeError(f"no progress since cycle {last_progress}")

        # ingress and window
        push_word = phase == 2 and fifo < STREAM_FIFO_WORDS
        take_word = fifo > 0 and window <= WINDOW_BITS - INGRESS_BITS

        # decoder
        act = None
        if next_action < action_count:
            nbits, cond, command, record_push, expect_push = actions[next_action]
            if window >= nbits:
                if cond == COND_NONE:
                    act = actions[next_action]
                elif cond == COND_COMMAND:
                    act = actions[next_action] if len(commands) < COMMAND_FIFO else None
                elif cond == COND_HEADER:
                    ready = records < RECORD_QUEUE and len(commands) < COMMAND_FIFO
                    act = actions[next_action] if ready else None
                elif cond == COND_EXPECT:
                    act = actions[next_action] if expects < EXPECT_QUEUE else None
                elif cond == COND_ERROR:
                    act = actions[next_action]

        # assembler
        place = False
        pop_command = False
        pattern_command = False
        if lbist_left > 0:
            place = not full[fill]
        elif commands and not full[fill]:
            if commands[0] == PATTERN_COMMAND:
                pattern_command = True
                pop_command = True
            else:
                place = True
                pop_command = head_done + 1 == commands[0]

        # sequencer, phase 0 only
        shift = False
        pop_slice = pop_record = pop_expect = False
        # no tick decision once the error is seen
        if phase == 0 and cycle + 2 >= earliest and error_cycle is None:
            ready = True
            if mode == "decide":
                current = patterns[unload_pattern]
                if current.compare or current.last:
                    mode = "unload"
                else:
                    upcoming = patterns[unload_pattern + 1] if unload_pattern + 1 < len(patterns) else None
                    if upcoming is None or upcoming.stream and records == 0:
                        ready = False
                    else:
                        mode = "overlap" if upcoming.length == current.length else "unload"
                        load_pattern, load_index = unload_pattern + 1, 0
            if ready:
                loading = mode in ("load", "overlap")
                unloading = mode in ("overlap", "unload")
                if loading:
                    if not full[take]:
                        ready = False
                    if load_index == 0 and patterns[load_pattern].stream:
                        if records == 0:
                            ready = False
                        pop_record = True
                if unloading and patterns[unload_pattern].compare:
                    if expects == 0:
                        ready = False
                    pop_expect = True
            if ready:
                shift = True
                pop_slice = loading
            else:
                pop_record = pop_expect = False
                timing.stall_ticks += 1

        # end of cycle: ingress
        if push_word:
            fifo += 1
            if len(timing.taken_ticks) < stream_words:
                timing.taken_ticks.append((tick_of(cycle), cycle))
        if take_word:
            fifo -= 1
            window += INGRESS_BITS
            if len(timing.word_cycles) < stream_words:
                timing.word_cycles.append(cycle)

        # end of cycle: decoder
        if act is not None and next_action == error_action:
            error_cycle = cycle
        if act is not None:
            nbits, cond, command, record_push, expect_push = act
            window -= nbits
            if command != NO_COMMAND:
                commands.append(command)
            records += record_push
            expects += expect_push
            action_cycles[next_action] = cycle
            next_action += 1
            last_progress = cycle

        # end of cycle: assembler
        if pattern_command:
            per_slice = stream_geometry[next_geometry]
            next_geometry += 1
        if place:
            fill_count += 1
            if lbist_left > 0:
                lbist_left -= 1
            else:
                head_done += 1
            if fill_count == per_slice:
                full[fill] = True
                fill ^= 1
                fill_count = 0
            last_progress = cycle
        if pop_command:
            commands.popleft()
            head_done = 0

        # end of cycle: sequencer
        if shift:
            pulse = cycle + 2
            last_progress = cycle
            timing.shift_ticks += 1
            if pop_slice:
                full[take] = False
                take ^= 1
            records -= pop_record
            expects -= pop_expect
            load_event = (load_pattern, load_index) if loading else None
            unload_event = (unload_pattern, unload_index) if unloading else None
            if keep_shifts:
                timing.shifts.append((pulse, load_event, unload_event))
            if loading:
                load_index += 1
            if unloading:
                unload_index += 1
            if loading and load_index == patterns[load_pattern].length:
                fall, pulses, last_pulse = capture_schedule(patterns[load_pattern].descriptor, pulse, setup, hold)
                timing.scan_enable.append((fall, 0))
                timing.scan_enable.append((last_pulse + hold, 1))
                timing.captures.extend((load_pattern, c, d) for c, d in pulses)
                earliest = last_pulse + hold + setup
                mode = "decide"
                unload_pattern, unload_index = load_pattern, 0
            elif mode == "unload" and unload_index == patterns[unload_pattern].length:
                if patterns[unload_pattern].last:
                    timing.final_cycle = pulse + 2
                    timing.scan_enable.append((pulse + hold, 0))
                    timing.gates_open = pulse + hold + 1
                    mode = "done"
                else:
                    mode = "load"
                    load_pattern, load_index = unload_pattern + 1, 0

    timing.action_cycles = action_cycles[:next_action]
    if error_cycle is not None:
        stop_after_error(timing, error_cycle, hold)
    else:
        timing.done_cycle = timing.final_cycle + 1
    return timing


def stop_after_error(timing, error_cycle, hold):
    """Drop what the error cancels: pulses after e + 1, and close scan enable and the gates."""
    limit = error_cycle + 1
    timing.shifts = [s for s in timing.shifts if s[0] <= limit]
    timing.captures = [c for c in timing.captures if c[1] <= limit]
    timing.scan_enable = [e for e in timing.scan_enable if e[0] <= limit]
    pulses = [s[0] for s in timing.shifts] + [c[1] for c in timing.captures]
    last_pulse = max(pulses) if pulses else 0
    low_from = max(error_cycle + 2, last_pulse + hold)
    if timing.scan_enable[-1][1] == 1:
        timing.scan_enable.append((low_from, 0))
    timing.shift_ticks = len(timing.shifts)
    timing.error_cycle = error_cycle
    timing.done_cycle = error_cycle + 2
    timing.gates_open = low_from + 1
    timing.final_cycle = 0
