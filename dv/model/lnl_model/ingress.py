"""Stream ingress of the cycle predictor, and the tester build's deserializer."""

STREAM_FIFO_WORDS = 128
WINDOW_BITS = 128
CHANNEL_BITS = 16
WINDOW_LANES = 4
TAKE_PHASE = 2


def tick_of(cycle):
    return (cycle + 3) // 4


class Ingress:
    """What the predictor asks of a stream source, once per cycle.

    cycle() gets the cycle, its phase and the window count at the start of the
    cycle, and returns the number of words that move into the window at the end
    of the cycle (each word_bits wide) and the error code detected in the
    cycle, or None. In a closed cycle, the one after a decode or stream error
    is detected, the window takes no word and nothing is detected.
    exhausted() tells whether every stream word has been delivered by the end
    of the previous cycle. The predictor calls exhausted() before cycle() in
    every cycle.
    """

    word_bits = CHANNEL_BITS

    def __init__(self):
        self.log = {}

    def cycle(self, cycle, phase, window_count, closed=False):
        raise NotImplementedError

    def exhausted(self):
        return False


class TesterIngress(Ingress):
    """Channel words sampled once a tick into the 128-word stream FIFO.

    Without taking, as in an LBIST-only session, no tick after the sync word
    is taken. words_taken counts every taken tick, also past the stream.
    """

    word_bits = CHANNEL_BITS

    def __init__(self, stream_words, taking=True):
        super().__init__()
        self.stream_words = stream_words
        self.taking = taking
        self.fifo = 0
        self.words_taken = 0
        self.log = {"taken_ticks": [], "word_cycles": []}

    def cycle(self, cycle, phase, window_count, closed=False):
        fifo = self.fifo
        moved = 0 if closed else min(fifo, WINDOW_LANES, (WINDOW_BITS - window_count) // CHANNEL_BITS)

        # a taken tick writes its word at the end of the phase-2 cycle
        push = self.taking and phase == TAKE_PHASE and fifo < STREAM_FIFO_WORDS
        self.words_taken += push
        if push and len(self.log["taken_ticks"]) < self.stream_words:
            self.log["taken_ticks"].append((tick_of(cycle), cycle))
        word_cycles = self.log["word_cycles"]
        for _ in range(moved):
            if len(word_cycles) < self.stream_words:
                word_cycles.append(cycle)
        self.fifo = fifo + push - moved
        return moved, None


class ScriptedIngress(Ingress):
    """Words moved and errors raised on given cycles, for directed cases.

    With ends set, every stream word counts as delivered once the last
    scripted delivery has moved.
    """

    def __init__(self, moves, errors=None, word_bits=1, ends=False):
        super().__init__()
        self.word_bits = word_bits
        self.moves = dict(moves)
        self.errors = dict(errors or {})
        self.last_move = max(self.moves, default=0)
        self.ends = ends
        self.now = 0
        self.log = {"window_counts": []}

    def cycle(self, cycle, phase, window_count, closed=False):
        self.now = cycle
        self.log["window_counts"].append(window_count)
        if closed:
            return 0, None
        return self.moves.get(cycle, 0), self.errors.get(cycle)

    def exhausted(self):
        return self.ends and self.now >= self.last_move


class FillingIngress(Ingress):
    """Tops the window up to its 128 bits in every cycle and never runs dry."""

    word_bits = 1

    def cycle(self, cycle, phase, window_count, closed=False):
        return 0 if closed else WINDOW_BITS - window_count, None
