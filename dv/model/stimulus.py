"""Converter stimulus shared by the model and the testbench."""

import numpy as np

from .regmap import SAMPLES_PER_WORD, set_freq, set_phase, window
from .sequencer import RateTracker


class AdcStimulus:
    """ADC samples per line by absolute sample number, the same in every run.

    `valid[line][w]` False makes the word of W = w a tvalid gap. Words past the
    arrays are zero and valid. The pre-roll's words (W < 0) carry
    `preroll_fill` in every sample with tvalid `preroll_valid`, which the
    block ignores.
    """

    def __init__(self, n_lines, samples=None, valid=None, preroll_valid=True, preroll_fill=0):
        self.n_lines = n_lines
        self.preroll_valid = preroll_valid
        self.preroll_fill = preroll_fill
        self.samples = {}
        self.valid = {}
        for line in range(n_lines):
            data = np.zeros(0, dtype=np.int64) if samples is None or line not in samples else samples[line]
            data = np.asarray(data, dtype=np.int64)
            if np.any(data < -32768) or np.any(data > 32767):
                raise ValueError("ADC samples must fit in 16 bits")
            self.samples[line] = data
            self.valid[line] = (np.ones(0, dtype=bool) if valid is None or line not in valid
                                else np.asarray(valid[line], dtype=bool))

    def word_valid(self, line, word):
        """tvalid of the word of W = word."""
        if word < 0:
            return self.preroll_valid
        flags = self.valid[line]
        return True if word >= len(flags) else bool(flags[word])

    def port_word(self, line, word):
        """Samples presented at the port in the cycle that reads W = word."""
        data = self.samples[line]
        base = word * SAMPLES_PER_WORD
        out = np.zeros(SAMPLES_PER_WORD, dtype=np.int64)
        if word < 0:
            out[:] = self.preroll_fill
        elif base < len(data):
            chunk = data[base:base + SAMPLES_PER_WORD]
            out[:len(chunk)] = chunk
        return out

    def effective(self, line, first, last):
        """x(n) for first <= n <= last as the mixer sees it: gap words read as zero."""
        count = last - first + 1
        data = self.samples[line]
        out = np.zeros(count, dtype=np.int64)
        stop = min(last + 1, len(data))
        if stop > first:
            out[:stop - first] = data[first:stop]
        flags = self.valid[line]
        if len(flags):
            words = np.arange(first, last + 1) // SAMPLES_PER_WORD
            inside = words < len(flags)
            gap = np.zeros(count, dtype=bool)
            gap[inside] = ~flags[words[inside]]
            out[gap] = 0
        return out

    def gap_words(self, line, first_word, last_word):
        flags = self.valid[line]
        if last_word < first_word or not len(flags):
            return []
        upper = min(last_word, len(flags) - 1)
        return [w for w in range(first_word, upper + 1) if not flags[w]]


class ToneTrain:
    """Random window program of one tone queue that keeps to the rate bound.

    Windows follow each other back to back or after a short gap, several may
    start in one word, and each length from 1 to 16 samples appears at least
    once among the short ones. Long windows up to `longest` samples are mixed
    in. A window that would break the rate bound moves to the start of a
    later word, so every instruction of the program is on time when it is
    pushed before START. Retunes, when asked for, share a window's sample.
    """

    def __init__(self, rng, first_sample=0, longest=4096, long_share=0.1, gap_share=0.2, retune_share=0.0):
        self.rng = rng
        self.sample = first_sample
        self.longest = longest
        self.long_share = long_share
        self.gap_share = gap_share
        self.retune_share = retune_share
        self.tracker = RateTracker()
        self.instructions = []
        self.windows = []
        self.freq_cmds = []
        self.phase_cmds = []
        self.moved = 0
        self._lengths = []
        self._retuned_words = set()

    def _short_length(self):
        # Deal every length from 1 to 16 before repeating one
        if not self._lengths:
            self._lengths = [int(v) for v in self.rng.permutation(np.arange(1, 17))]
        return self._lengths.pop()

    def _length(self):
        if self.rng.random() < self.long_share:
            return int(self.rng.integers(17, self.longest + 1))
        return self._short_length()

    def add(self, length=None, start=None):
        """Append one window, moved later where the rate bound needs it."""
        length = self._length() if length is None else length
        if start is None:
            start = self.sample
            if self.windows and self.rng.random() < self.gap_share:
                start += int(self.rng.integers(1, 12))
        start = max(start, self.sample)
        retune = None
        if self.rng.random() < self.retune_share:
            retune = str(self.rng.choice(["freq", "phase"]))
        count = 2 if retune else 1
        while not self.tracker.fits(start >> 3, count) or (retune and start >> 3 in self._retuned_words):
            start = 8 * ((start >> 3) + 1)
            self.moved += 1
        if retune == "freq":
            value = int(self.rng.integers(-(1 << 31), 1 << 31)) & 0xFFFFFFFF
            self.instructions.append(set_freq(start, value))
            self.freq_cmds.append((start, value))
        elif retune == "phase":
            value = int(self.rng.integers(1 << 32))
            self.instructions.append(set_phase(start, value))
            self.phase_cmds.append((start, value))
        if retune:
            self._retuned_words.add(start >> 3)
        self.instructions.append(window(start, length))
        self.windows.append((start, length))
        self.tracker.add(start >> 3, count)
        self.sample = start + length
        return start, length

    def burst(self, count, length=1):
        """Windows of one short length back to back, several starting in one word."""
        for _ in range(count):
            start = self.sample
            self.add(length, start)
        return self

    def fill(self, count, burst_share=0.1):
        added = 0
        while added < count:
            if self.rng.random() < burst_share:
                size = min(count - added, int(self.rng.integers(2, 9)))
                self.burst(size, int(self.rng.integers(1, 3)))
                added += size
            else:
                self.add()
                added += 1
        return self

    def lengths(self):
        return sorted({length for _, length in self.windows})

    def starts_per_word(self):
        per_word = {}
        for start, _ in self.windows:
            per_word[start >> 3] = per_word.get(start >> 3, 0) + 1
        return max(per_word.values()) if per_word else 0
