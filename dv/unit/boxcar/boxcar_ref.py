"""Boxcar reference: window results of one tone, from the Windows section of the specification."""

from dataclasses import dataclass, field

import numpy as np

SAMPLES_PER_WORD = 8
LEAD = 16
CMD_LEAD = LEAD - 1
PRODUCT_LATENCY = 3
BOXCAR_LATENCY = 8
STOP_DRAIN = 64
WORD_COUNT_W = 61
TAG_W = 24
SEQ_W = 16
ACC_W = 48
MAX_LENGTH = 1 << 16
PRODUCT_LIMIT = 1 << 30
# o_overlap rises within this many cycles of the cycle of the truncating start's word
OVERLAP_WINDOW = 4


@dataclass(frozen=True)
class Close:
    """One window result as the boxcar gives it in the entry of its close offset."""

    seq: int
    truncated: bool
    aborted: bool
    i: int
    q: int

    def describe(self):
        flags = "".join(f for f, on in (("T", self.truncated), ("A", self.aborted)) if on)
        return f"seq {self.seq} {flags or '-'} i {self.i} q {self.q}"


@dataclass
class Window:
    start: int
    length: int
    seq: int = 0
    end: int = 0
    truncated: bool = False
    aborted: bool = False


@dataclass
class Run:
    """One START to STOP: window starts as programmed, the stop word and the products."""

    starts: dict
    stop_word: int
    prod_i: np.ndarray
    prod_q: np.ndarray
    first_cycle: int = 0
    # First cycle of a reset that cuts the run short, if any
    reset_cycle: int = None
    windows: list = field(default_factory=list)

    def cycle(self, word):
        """Cycle in which the timebase reads the word (the START cycle reads -16)."""
        return self.first_cycle + LEAD + word

    @property
    def stop_cycle(self):
        return self.cycle(self.stop_word)

    @property
    def last_cycle(self):
        if self.reset_cycle is not None:
            return self.reset_cycle - 1
        return self.stop_cycle + STOP_DRAIN

    def seen(self, cycle):
        """Whether an output in this cycle leaves before a reset that cuts the run short."""
        return self.reset_cycle is None or cycle <= self.reset_cycle


def integrate(run):
    """Apply the Windows rules to a run and return its windows in start order."""
    stop_last = SAMPLES_PER_WORD * run.stop_word + SAMPLES_PER_WORD - 1
    # Commands for words after the stop word never take effect
    starts = sorted(s for s in run.starts if s // SAMPLES_PER_WORD <= run.stop_word)
    cumulative_i = np.concatenate(([0], np.cumsum(run.prod_i, dtype=np.int64)))
    cumulative_q = np.concatenate(([0], np.cumsum(run.prod_q, dtype=np.int64)))
    windows = []
    for index, start in enumerate(starts):
        length = run.starts[start]
        assert 1 <= length <= MAX_LENGTH
        window = Window(start, length, seq=index % (1 << SEQ_W))
        window.end = start + length - 1
        # A later start cuts the window at the sample before it
        if index + 1 < len(starts) and starts[index + 1] <= window.end:
            window.end = starts[index + 1] - 1
            window.truncated = True
        # STOP ends a window that would run past the stop word
        if window.end > stop_last:
            window.end = stop_last
            window.aborted = True
        window.i = int(cumulative_i[window.end + 1] - cumulative_i[window.start])
        window.q = int(cumulative_q[window.end + 1] - cumulative_q[window.start])
        windows.append(window)
    run.windows = windows
    return windows


class BoxcarReference:
    """Expected o_close entries and o_overlap events of a whole plan, by cycle."""

    def __init__(self, runs):
        self.closes = {}
        self.tags = {}
        self.overlaps = []
        self.windows = 0
        self.truncated = 0
        self.aborted = 0
        for run in runs:
            windows = integrate(run)
            for index, window in enumerate(windows):
                word = window.end // SAMPLES_PER_WORD
                cycle = run.cycle(word) + BOXCAR_LATENCY
                if window.truncated:
                    cutter = run.cycle(windows[index + 1].start // SAMPLES_PER_WORD)
                    # An overlap event this close to a reset may or may not be seen
                    assert run.seen(cutter + OVERLAP_WINDOW + 1) or not run.seen(cutter - 1), \
                        "test intent: a truncation lies too close to the reset"
                    if run.seen(cutter):
                        self.truncated += 1
                        self.overlaps.append(cutter)
                if not run.seen(cycle):
                    continue
                self.windows += 1
                entry = self.closes.setdefault(cycle, {})
                offset = window.end % SAMPLES_PER_WORD
                assert offset not in entry, "two windows cannot close on one sample"
                entry[offset] = Close(window.seq, window.truncated, window.aborted, window.i,
                                      window.q)
                self.tags[cycle] = word % (1 << TAG_W)
                if window.aborted:
                    self.aborted += 1
        self.overlaps.sort()
