"""Readout line reference model."""

import numpy as np

from model import dsp

SAMPLES_PER_WORD = 8
CMD_LEAD = 15
RESULT_LATENCY = 13
TAG_MASK = (1 << 24) - 1

# A COMMIT accepted in cycle c reaches the live set in cycle c + 1. A result of close word W
# must use the old set when W <= c - 32 and the new one when W >= c + 16, so it is judged by a
# set in force in one cycle from W - 15 to W + 32.
RECORD_SET_FIRST = 1 - 16
RECORD_SET_LAST = 32


class ReadoutModel:
    """Expected results of a scenario, from the specification's rules."""

    def __init__(self, scenario, nco_state):
        self.sc = scenario
        self.nco_start = list(nco_state)
        self.stop_end = SAMPLES_PER_WORD * scenario.stop_word + 7
        count = SAMPLES_PER_WORD * scenario.words
        self.x = scenario.adc.astype(np.float64).copy()
        for word in scenario.gaps:
            self.x[SAMPLES_PER_WORD * word : SAMPLES_PER_WORD * (word + 1)] = 0.0
        self.cos = []
        self.sin = []
        self.nco_end = []
        samples = np.arange(count)
        for tone in range(scenario.tones):
            freq = np.full(count, self.nco_start[tone][0], dtype=np.int64)
            phase = np.full(count, self.nco_start[tone][1], dtype=np.int64)
            for table, values in (
                (scenario.freq_cmds[tone], freq),
                (scenario.phase_cmds[tone], phase),
            ):
                for word in sorted(table):
                    if word <= scenario.stop_word:
                        offset, value = table[word]
                        values[SAMPLES_PER_WORD * word + offset :] = value
            c, s = dsp.nco_ideal(dsp.nco_phase(samples, freq, phase))
            self.cos.append(c)
            self.sin.append(s)
            self.nco_end.append((int(freq[-1]), int(phase[-1])))
        self.results = []
        self.truncations = [0] * scenario.tones
        for tone in range(scenario.tones):
            self._windows(tone)

    def _windows(self, tone):
        table = self.sc.windows[tone]
        starts = [
            (SAMPLES_PER_WORD * word + offset, length)
            for word, group in sorted(table.items())
            if word <= self.sc.stop_word
            for offset, length in sorted(group.items())
        ]
        for index, (start, length) in enumerate(starts):
            end = start + length - 1
            truncated = aborted = False
            if index + 1 < len(starts) and starts[index + 1][0] <= end:
                end = starts[index + 1][0] - 1
                truncated = True
            if end == self.stop_end and not truncated:
                raise AssertionError(
                    f"{self.sc.name}: window at {start} ends on the stop word's last sample, "
                    "which the specification leaves open"
                )
            if end > self.stop_end:
                end = self.stop_end
                aborted = True
            if truncated:
                self.truncations[tone] += 1
            i_sum, q_sum = dsp.integrate_ideal(
                self.x[start : end + 1],
                self.cos[tone][start : end + 1],
                self.sin[tone][start : end + 1],
            )
            close_word = end // SAMPLES_PER_WORD
            self.results.append(
                {
                    "tone": tone,
                    "seq": index & 0xFFFF,
                    "start": start,
                    "end": end,
                    "length": end - start + 1,
                    "word": close_word & TAG_MASK,
                    "offset": end % SAMPLES_PER_WORD,
                    "truncated": int(truncated),
                    "aborted": int(aborted),
                    "i": i_sum,
                    "q": q_sum,
                    "cycle": close_word + RESULT_LATENCY,
                    "cfgs": self.sc.allowed_cfgs(tone, close_word),
                    "record_cfgs": self.sc.allowed_cfgs(
                        tone, close_word, RECORD_SET_FIRST, RECORD_SET_LAST
                    ),
                }
            )
