"""Cycle predictor of a session.

Cycles are counted from S, the cycle of the session start pulse, so cycle 1 is
the phase-0 cycle of the first tick after the sync tick (tick 1).
"""

from collections import deque
from dataclasses import dataclass, field

from .decoder import BLOCK_KINDS, CONTINUATION, EXPECT_WORD, HEADER, MASK_WORD, NO_COMMAND, PATTERN_COMMAND
from .ingress import TesterIngress

VIEW_BITS = 64
ROW_BLOCKS = 4
COMMAND_FIFO = 64
RECORD_QUEUE = 3
EXPECT_QUEUE = 4
DEADLOCK_CYCLES = 200_000
SE_PIPE_MAX = 4

ERROR_FRAMING = 1
ERROR_PROFILE = 2
ERROR_BUS = 3
ERROR_UNDERRUN = 4
ERROR_TIMEOUT = 5
ERROR_ABORT = 6
DECODE_ERRORS = frozenset((ERROR_FRAMING, ERROR_PROFILE))


@dataclass
class SessionPattern:
    length: int
    per_slice: int
    compare: bool
    last: bool
    stream: bool
    descriptor: object
    passes: int = 1
    diagnose: bool = False
    # False for a stream pattern cut short by a decode error in its cube
    complete: bool = True

    @property
    def unloads(self):
        """Unload shifts, G x L for a diagnosis pattern."""
        return self.passes * self.length

    @property
    def alone(self):
        """The unload is decided without the next record and shifts zeros in."""
        return self.compare or self.diagnose or self.last


@dataclass
class Forecast:
    """The launch commit evaluated in cycle C for the launch pulse in L = C + pipe + 1."""

    commit_cycle: int
    launch: int
    pattern: int
    missing: int
    fill: int
    head_pattern: bool
    records: bool
    committed: bool


@dataclass
class Timing:
    ingress_log: dict = field(default_factory=dict)
    action_cycles: list = field(default_factory=list)
    shifts: list = field(default_factory=list)
    stall_decisions: list = field(default_factory=list)
    captures: list = field(default_factory=list)
    scan_enable: list = field(default_factory=list)
    scan_enable_port: list = field(default_factory=list)
    forecasts: list = field(default_factory=list)
    ready_cycles: list = field(default_factory=list)
    # (decision cycle n, pattern) of every first load shift, also without keep_shifts
    first_loads: list = field(default_factory=list)
    pipe: int = 0
    stall_ticks: int = 0
    shift_ticks: int = 0
    unload_ticks: int = 0
    stream_bound_ticks: int = 0
    decoder_bound_ticks: int = 0
    starved_cycles: int = 0
    row_cycles: int = 0
    final_cycle: int = 0
    done_cycle: int = 0
    error_code: int = 0
    error_cycle: int = None
    detect_cycle: int = None
    last_shift: int = None
    last_capture: int = None
    scan_enable_low: int = None
    gates_open: int = 0
    registers: dict = field(default_factory=dict)

    @property
    def taken_ticks(self):
        return self.ingress_log.get("taken_ticks", [])

    @property
    def word_cycles(self):
        return self.ingress_log.get("word_cycles", [])

    @property
    def clocks_free(self):
        return self.gates_open

    @property
    def cycle_count(self):
        return self.registers.get("CYCLES", self.final_cycle)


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


def decoder_step(actions, index, window, records, expects, room):
    """The decoder's action in one cycle.

    Returns (taken, consumed, error, starved): the number of actions taken from
    index, the bits they consume, the error code raised and whether the decoder
    is starved for window bits.
    """
    action = actions[index]
    kind = action.kind
    if kind == CONTINUATION:
        if not room:
            return 0, 0, 0, False
        return 1, 0, action.error, False
    if kind == HEADER or kind == MASK_WORD or kind == EXPECT_WORD:
        if kind == HEADER and (records >= RECORD_QUEUE or not room):
            return 0, 0, 0, False
        if kind == EXPECT_WORD and expects >= EXPECT_QUEUE:
            return 0, 0, 0, False
        if window < action.bits:
            return 0, 0, 0, True
        return 1, action.bits, action.error, False

    # codeword row
    view = min(VIEW_BITS, window)
    offset = 0
    blocks = 0
    taken = 0
    count = len(actions)
    while index + taken < count:
        action = actions[index + taken]
        if not action.codeword:
            break
        is_block = action.kind in BLOCK_KINDS
        if is_block and blocks >= ROW_BLOCKS:
            break
        if action.needs_room and not room:
            break
        if action.invalid and view - offset >= action.bits:
            return taken, offset, action.error, False
        end = offset + action.bits
        if action.invalid or end > view:
            return taken, offset, 0, taken == 0
        offset = end
        taken += 1
        blocks += is_block
        if action.error:
            return taken, offset, action.error, False
        if action.command != NO_COMMAND:
            break
    return taken, offset, 0, False


def upcoming_load(patterns, mode, load_pattern, load_index, unload_pattern):
    """(pattern, slice) that the next shift would load, or None."""
    if mode in ("load", "overlap"):
        return load_pattern, load_index
    if mode == "decide":
        current = patterns[unload_pattern]
        if not current.alone and unload_pattern + 1 < len(patterns):
            if patterns[unload_pattern + 1].length == current.length:
                return unload_pattern + 1, 0
    return None


def is_launch(patterns, load):
    pattern, index = load
    return patterns[pattern].descriptor.los and index == patterns[pattern].length - 1


def fill_cycles(missing, lbist_phase, commands, head_done):
    """Cycles F that the assembler needs to fill the launch slice, or None
    when the command FIFO entries give fewer than the missing clusters."""
    if missing == 0:
        return 0
    if lbist_phase:
        return missing
    supply = 0
    for n, command in enumerate(commands):
        if command != PATTERN_COMMAND:
            supply += command - (head_done if n == 0 else 0)
        if supply >= missing:
            return missing + (commands[0] == PATTERN_COMMAND)
    return None


def port_edges(edges, pipe):
    """scan_enable edges from the edges at the flops. Every edge is on the port
    pipe cycles ahead, except the rise at the start, which is there in cycle 1."""
    if not edges:
        return []
    return [(1, edges[0][1])] + [(cycle - pipe, value) for cycle, value in edges[1:]]


def predict(actions, patterns, setup, hold, stream_words=0, lbist_patterns=0, keep_shifts=True,
            ingress=None, watchdog=0, abort_cycle=None, pipe=0):
    """Step a session cycle by cycle until the final compare or an error.

    actions come from the decoder, and an action with an error code detects it
    in the cycle that takes it. ingress defaults to the tester build's. watchdog
    is the WATCHDOG register (0 disables it), and abort_cycle the error cycle
    of a CTRL.abort, from 0 (S) on. pipe is SE_TIMING.pipe, the scan-enable
    stages between the port and the flops.
    """
    if not 0 <= pipe <= SE_PIPE_MAX:
        raise ValueError(f"scan-enable pipeline of {pipe} stages, at most {SE_PIPE_MAX}")
    if abort_cycle is not None and abort_cycle < 0:
        raise ValueError(f"an abort in cycle {abort_cycle} comes before S, so no session starts to stop")
    if ingress is None:
        ingress = TesterIngress(stream_words)
    word_bits = ingress.word_bits
    timing = Timing(ingress_log=ingress.log, pipe=pipe)
    action_count = len(actions)
    action_cycles = [0] * action_count
    stream_geometry = [p.per_slice for p in patterns if p.stream]

    # decoder and queues
    window = 0
    next_action = 0
    commands = deque()
    completed = NO_COMMAND
    records = 0
    expects = 0
    behind_stream = False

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
    earliest = 1 + pipe + setup
    timing.scan_enable.append((1 + pipe, 1))
    committed = False
    last_progress = 0
    shift_pulses = []
    last_shift_unloads = False
    unload_ends = []
    final_cycle = None

    cycle = 0
    error_code = 0
    if abort_cycle == 0:
        # An abort in S stops the session before the decoder, the assembler or
        # the sequencer acts. Only the start rise, registered in S, is left.
        stop_after_error(timing, 0, ERROR_ABORT, hold, pipe, [], [], False)
        return timing
    # A decode or stream error detected in cycle d is registered, and d + 1 is
    # its error cycle. No stream word moves in d + 1, and after a decode error
    # the decoder takes and pushes nothing in it either.
    registered = 0
    while True:
        cycle += 1
        phase = (cycle - 1) & 3
        if cycle - last_progress > DEADLOCK_CYCLES:
            raise RuntimeError(f"no progress since cycle {last_progress}")
        decoder_held = registered in DECODE_ERRORS

        # ingress
        exhausted = ingress.exhausted()
        moved, stream_error = ingress.cycle(cycle, phase, window, closed=bool(registered))

        # decoder
        taken = consumed = decode_error = 0
        starved = False
        if next_action < action_count and not decoder_held:
            room = len(commands) + (completed != NO_COMMAND) < COMMAND_FIFO
            taken, consumed, decode_error, starved = decoder_step(actions, next_action, window, records,
                                                                  expects, room)
            if starved:
                timing.starved_cycles += 1
                behind_stream = True
                if exhausted and not stream_error:
                    stream_error = ERROR_UNDERRUN
            elif not taken:
                # a full queue or FIFO means the decoder has caught up
                behind_stream = False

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

        # launch commit, in C = L - pipe - 1
        if pipe and phase == (1 - pipe) % 4 and mode != "done":
            committed = False
            load = upcoming_load(patterns, mode, load_pattern, load_index, unload_pattern)
            launch = cycle + pipe + 1
            if load and is_launch(patterns, load) and launch >= earliest:
                launch_pattern, launch_index = load
                records_ready = records > 0 or not (launch_index == 0 and patterns[launch_pattern].stream)
                if full[take]:
                    missing = 0
                else:
                    assert fill == take
                    missing = patterns[launch_pattern].per_slice - fill_count
                    assert lbist_left == 0 or not patterns[launch_pattern].stream
                needed = fill_cycles(missing, lbist_left > 0, commands, head_done)
                committed = records_ready and needed is not None and needed <= pipe - 1
                if committed:
                    timing.scan_enable.append((launch, 0))
                if keep_shifts:
                    head_pattern = missing > 0 and not lbist_left and bool(commands) \
                        and commands[0] == PATTERN_COMMAND
                    timing.forecasts.append(Forecast(cycle, launch, launch_pattern, missing, needed, head_pattern,
                                                     records_ready, committed))

        # sequencer, phase 0 only
        shift = False
        pop_slice = pop_record = pop_expect = False
        loading = unloading = False
        if phase == 0 and mode != "done" and cycle + 2 >= earliest:
            ready = True
            if mode == "decide":
                current = patterns[unload_pattern]
                if current.alone:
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
            if pipe and loading and is_launch(patterns, (load_pattern, load_index)):
                # only a committed launch shifts
                if committed and not ready:
                    raise RuntimeError(f"launch committed for cycle {cycle + 2} finds its slice or record missing")
                ready = committed
            committed = False
            if ready:
                shift = True
                pop_slice = loading
            else:
                pop_record = pop_expect = False
                timing.stall_ticks += 1
                if keep_shifts:
                    timing.stall_decisions.append(cycle)
                if behind_stream:
                    timing.stream_bound_ticks += 1
                else:
                    timing.decoder_bound_ticks += 1

        # errors with this error cycle, winner first, then one detected now
        if registered:
            error_code = registered
        elif watchdog and cycle == watchdog:
            error_code = ERROR_TIMEOUT
        elif abort_cycle is not None and cycle == abort_cycle:
            error_code = ERROR_ABORT
        elif decode_error or stream_error:
            registered = decode_error or stream_error
            timing.detect_cycle = cycle

        # end of cycle: window
        window += moved * word_bits - consumed

        # end of cycle: decoder pushes, with commands one cycle behind
        if completed != NO_COMMAND and not decoder_held:
            commands.append(completed)
        completed = NO_COMMAND
        for _ in range(taken):
            action = actions[next_action]
            records += action.record
            expects += action.expect
            if action.command != NO_COMMAND:
                completed = action.command
            action_cycles[next_action] = cycle
            next_action += 1
        if taken:
            last_progress = cycle
            if actions[next_action - 1].codeword:
                timing.row_cycles += 1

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
                if keep_shifts:
                    timing.ready_cycles.append(cycle + 1)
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
            timing.unload_ticks += unloading
            last_shift_unloads = unloading
            shift_pulses = shift_pulses[-1:] + [pulse]
            if pop_slice:
                full[take] = False
                take ^= 1
            records -= pop_record
            expects -= pop_expect
            if loading and load_index == 0:
                timing.first_loads.append((cycle, load_pattern))
            load_event = (load_pattern, load_index) if loading else None
            unload_event = (unload_pattern, unload_index) if unloading else None
            if keep_shifts:
                timing.shifts.append((pulse, load_event, unload_event))
            if loading:
                load_index += 1
            if unloading:
                unload_index += 1
                if unload_index == patterns[unload_pattern].unloads:
                    unload_ends.append(pulse)
            if loading and load_index == patterns[load_pattern].length:
                if not patterns[load_pattern].complete:
                    raise RuntimeError(f"pattern {load_pattern} loads whole though its cube was cut short")
                descriptor = patterns[load_pattern].descriptor
                fall, pulses, last_pulse = capture_schedule(descriptor, pulse, setup, hold)
                if not (pipe and descriptor.los):
                    # a committed launch has its fall already
                    timing.scan_enable.append((fall, 0))
                timing.scan_enable.append((last_pulse + hold, 1))
                timing.captures.extend((load_pattern, c, d) for c, d in pulses)
                earliest = last_pulse + hold + setup
                mode = "decide"
                unload_pattern, unload_index = load_pattern, 0
            elif mode == "unload" and unload_index == patterns[unload_pattern].unloads:
                if patterns[unload_pattern].last:
                    final_cycle = pulse + 2
                    mode = "done"
                else:
                    mode = "load"
                    load_pattern, load_index = unload_pattern + 1, 0

        if error_code or cycle == final_cycle:
            break

    timing.action_cycles = action_cycles[:next_action]
    timing.last_shift = shift_pulses[-1] if shift_pulses else None
    if error_code:
        stop_after_error(timing, cycle, error_code, hold, pipe, shift_pulses, unload_ends, last_shift_unloads)
    else:
        # an error detected in the cycle of the final compare comes too late
        timing.detect_cycle = None
        timing.final_cycle = final_cycle
        timing.done_cycle = final_cycle + 1
        timing.scan_enable_low = timing.last_shift + hold
        timing.scan_enable.append((timing.scan_enable_low, 0))
        timing.gates_open = timing.scan_enable_low + 1
        timing.last_capture = max((c for _, c, _ in timing.captures), default=None)
        timing.registers = dict(STALLS=timing.stall_ticks, SHIFTS=timing.shift_ticks,
                                PATTERNS=len(unload_ends), CYCLES=final_cycle)
        timing.scan_enable_port = port_edges(timing.scan_enable, pipe)
    return timing


def tp_changes(timing):
    """Cycles from which tp_enable takes a pattern's vector, (cycle, pattern),
    and the cycle from which it reads 0 again, (cycle, None).

    A pattern's vector shows from n + 1, n being the decision cycle of its
    first load shift. tp_enable reads 0 from k + 1 after the last flush pulse
    k, and from e + 1 at a stop in cycle e.
    """
    changes = [(cycle + 1, pattern) for cycle, pattern in timing.first_loads]
    if timing.error_code:
        changes.append((timing.error_cycle + 1, None))
    else:
        changes.append((timing.final_cycle - 1, None))
    return changes


def stop_after_error(timing, error_cycle, error_code, hold, pipe, shift_pulses, unload_ends, last_shift_unloads):
    """Drop what an error in cycle e cancels, and close scan enable and the gates.

    The sequencer decides nothing after e, and no pulse occurs after e + 1, so
    a shift decided in cycle e (pulse e + 2) is neither pulsed nor counted.
    An edge registered by e is on scan_enable by e + 1 and still reaches the
    flops.
    """
    limit = error_cycle + 1
    if shift_pulses and shift_pulses[-1] > limit:
        shift_pulses = shift_pulses[:-1]
        timing.shift_ticks -= 1
        timing.unload_ticks -= last_shift_unloads
    timing.shifts = [s for s in timing.shifts if s[0] <= limit]
    timing.first_loads = [(cycle, p) for cycle, p in timing.first_loads if cycle < error_cycle]
    timing.captures = [c for c in timing.captures if c[1] <= limit]
    ports = port_edges(timing.scan_enable, pipe)
    edges = [edge for edge, port in zip(timing.scan_enable, ports) if port[0] <= limit]
    timing.last_shift = shift_pulses[-1] if shift_pulses else None
    timing.last_capture = max((c for _, c, _ in timing.captures), default=None)
    pulses = [p for p in (timing.last_shift, timing.last_capture) if p is not None]
    last_pulse = max(pulses) if pulses else None

    # a: scan enable at the flops low, m: the gates may open after it
    if edges[-1][1] == 1:
        low = error_cycle + 2 + pipe
        if last_pulse is not None:
            low = max(low, last_pulse + hold)
        edges.append((low, 0))
    low = edges[-1][0]
    gates = max(low, error_cycle + 2)
    if last_pulse is not None:
        gates = max(gates, last_pulse + hold)
    timing.scan_enable = edges
    timing.scan_enable_port = port_edges(edges, pipe)

    timing.error_code = error_code
    timing.error_cycle = error_cycle
    if timing.detect_cycle is None:
        timing.detect_cycle = error_cycle
    timing.done_cycle = error_cycle + 2
    timing.scan_enable_low = gates
    timing.gates_open = gates + 1
    timing.final_cycle = 0
    timing.registers = dict(STALLS=timing.stall_ticks, SHIFTS=timing.shift_ticks,
                            PATTERNS=sum(1 for p in unload_ends if p <= limit), CYCLES=error_cycle)
