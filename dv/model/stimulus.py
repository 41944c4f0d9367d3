"""Converter stimulus shared by the model and the testbench."""

import numpy as np

from .regmap import SAMPLES_PER_WORD


class AdcStimulus:
    """ADC samples per line by absolute sample number, the same in every run.

    `valid[line][w]` False makes the word of W = w a tvalid gap. Words past the
    arrays are zero and valid.
    """

    def __init__(self, n_lines, samples=None, valid=None):
        self.n_lines = n_lines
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
        """tvalid of the word of W = word. The pre-roll's words (W < 0) are ignored
        by the block and offered as valid zeros."""
        flags = self.valid[line]
        return True if word < 0 or word >= len(flags) else bool(flags[word])

    def port_word(self, line, word):
        """Samples presented at the port in the cycle that reads W = word."""
        data = self.samples[line]
        base = word * SAMPLES_PER_WORD
        out = np.zeros(SAMPLES_PER_WORD, dtype=np.int64)
        if 0 <= base < len(data):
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
