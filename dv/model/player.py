"""Pulse player: start arbitration, waveform lookup and DAC samples."""

from dataclasses import dataclass

import numpy as np

from . import regmap as rm
from .registers import ModelAmbiguity

# Envelope writes this many cycles before a DAC word are in the RAM for sure
ENV_SETTLE = 40

# One word that must be exactly zero, shared and read-only
SILENT = np.full(8, np.nan)
SILENT.flags.writeable = False


def _dsp():
    from . import dsp
    return dsp


@dataclass
class Start:
    channel: int
    sample: int
    wave: int
    source: str
    owner: object = None
    wave_start: int = 0
    length: int = 0
    end: int = 0

    @property
    def word(self):
        return self.sample >> 3


def arbitrate(plays, feedback):
    """Resolve starts per word: feedback beats PLAY, the lower arm beats a higher one.

    Returns the surviving starts and the dropped ones.
    """
    kept = []
    dropped = []
    by_word = {}
    for start in sorted(feedback, key=lambda s: (s.word, s.owner.queue)):
        if start.word in by_word:
            dropped.append(start)
        else:
            by_word[start.word] = start
            kept.append(start)
    for start in plays:
        if start.word in by_word:
            dropped.append(start)
        else:
            kept.append(start)
    kept.sort(key=lambda s: s.sample)
    return kept, dropped


class ChannelPlayer:
    """DAC samples of one channel in one run."""

    def __init__(self, regs, run, channel, starts, law, last_word):
        self.channel = channel
        self.run = run
        self.starts = starts
        self.law = law
        self.words = last_word + 1
        self.ideal = np.full(self.words * 8, np.nan)
        limit = self.words * 8
        for index, start in enumerate(starts):
            cycle = run.cycle_of_word(start.word)
            # A write accepted in cycle c is used from first words in cycle c + 13 on
            options = regs.waves[(channel, start.wave)].candidates(cycle - rm.WAVE_WRITE_USED,
                                                                   cycle - rm.WAVE_WRITE_USED)
            start.wave_start, start.length = options[0]
            end = start.sample + start.length
            if index + 1 < len(starts):
                end = min(end, starts[index + 1].sample)
            start.end = min(end, limit)
            if start.end > start.sample:
                self._play(regs, start)

    def _play(self, regs, start):
        samples = np.arange(start.sample, start.end, dtype=np.int64)
        index = (16 * start.wave_start + samples - start.sample) % rm.ENV_SAMPLES
        ei = np.zeros(len(samples), dtype=np.int64)
        eq = np.zeros(len(samples), dtype=np.int64)
        groups = self._groups(regs, start, samples, index)
        for position, k in enumerate(index):
            ei[position], eq[position] = groups[k // 8][k % 8]
        c, s = self.law.carrier(samples)
        self.ideal[samples] = _dsp().player_ideal(ei, eq, c, s)

    def _groups(self, regs, start, samples, index):
        history = regs.env_groups[self.channel]
        result = {}
        for group in np.unique(index // 8):
            words = samples[index // 8 == group] >> 3
            first = self.run.cycle_of_word(int(words.min()))
            last = self.run.cycle_of_word(int(words.max()))
            writes = history.get(int(group), [])
            settled = [data for cycle, data in writes if cycle <= first - ENV_SETTLE]
            unsettled = [data for cycle, data in writes if first - ENV_SETTLE < cycle <= last]
            options = ([settled[-1]] if settled else []) + unsettled
            if not options or any(data is None for data in options):
                raise ModelAmbiguity(f"channel {self.channel}: envelope group {int(group)} is not loaded"
                                     f" for the pulse at sample {start.sample}")
            if any(data != options[0] for data in options):
                raise ModelAmbiguity(f"channel {self.channel}: envelope group {int(group)} is rewritten"
                                     f" while the pulse at sample {start.sample} plays")
            result[int(group)] = options[0]
        return result

    def word(self, word):
        """Ideal samples of one word, NaN where the sample must be exactly zero."""
        if word < 0 or word >= self.words:
            return SILENT
        return self.ideal[8 * word:8 * word + 8]


# Cycles from a pulse's first group read to its first DAC word
GROUP_READ_LEAD = 10


class BankHold:
    """Cycles in which playback holds each bank of one channel, from the group reads of its pulses."""

    def __init__(self):
        self.held = (set(), set())

    def add_run(self, pulses):
        """Add one run's pulses, each as (cycle of its first DAC word, word, offset, first group, length),
        in start order."""
        for index, (cycle, word, offset, group, length) in enumerate(pulses):
            count = -(-length // 8)

            # Cut the reads at the next start
            if index + 1 < len(pulses):
                _, next_word, next_offset, _, _ = pulses[index + 1]
                distance = next_word - word
                count = min(count, distance + 1 if next_offset > offset else distance)
            for i in range(count):
                when = cycle - GROUP_READ_LEAD + i
                # The first group moves a cycle earlier when the earlier pulse reads bank 0 in its cycle
                if i == 0 and when in self.held[0]:
                    when -= 1
                self.held[(group + i) % 2].add(when)

    def first_free(self, bank, first, last, taken=None):
        """First cycle from `first` to `last` in which the bank is free and the player places nothing else."""
        for cycle in range(first, last + 1):
            if cycle not in self.held[bank] and cycle != taken:
                return cycle
        return None
