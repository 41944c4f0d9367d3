"""Readout: NCO law, windows, sums and discriminator outcomes per tone."""

import math
from dataclasses import dataclass, field

import numpy as np

from . import regmap as rm

SAT24_MAX = (1 << 23) - 1
SAT24_MIN = -(1 << 23)
ACC_MAX = (1 << 47) - 1
ACC_MIN = -(1 << 47)


def _dsp():
    from . import dsp
    return dsp


def sat24(value):
    return max(SAT24_MIN, min(SAT24_MAX, value))


def projection(i, q, settings):
    """P = A*sat24(I >>> SHIFT) + B*sat24(Q >>> SHIFT), exact."""
    shift = min(settings.shift, 24)
    return settings.coef_a * sat24(i >> shift) + settings.coef_b * sat24(q >> shift)


class NcoLaw:
    """F and PH in force per sample for one tone or channel in one run."""

    def __init__(self, freq, phase, freq_cmds, phase_cmds):
        self.freq0 = freq & 0xFFFFFFFF
        self.phase0 = phase & 0xFFFFFFFF
        self.freq_cmds = sorted((sample, value & 0xFFFFFFFF) for sample, value in freq_cmds)
        self.phase_cmds = sorted((sample, value & 0xFFFFFFFF) for sample, value in phase_cmds)

    def final(self):
        freq = self.freq_cmds[-1][1] if self.freq_cmds else self.freq0
        phase = self.phase_cmds[-1][1] if self.phase_cmds else self.phase0
        return freq, phase

    def phases(self, samples):
        samples = np.asarray(samples, dtype=np.uint64)
        freq = np.full(samples.shape, self.freq0, dtype=np.uint64)
        phase = np.full(samples.shape, self.phase0, dtype=np.uint64)
        for start, value in self.freq_cmds:
            freq[samples >= start] = value
        for start, value in self.phase_cmds:
            phase[samples >= start] = value
        return _dsp().nco_phase(samples, freq, phase)

    def carrier(self, samples):
        return _dsp().nco_ideal(self.phases(samples))


@dataclass
class ExpectedRecord:
    run: int
    tone: int
    number: int
    start: int
    close: int
    length: int
    truncated: bool = False
    aborted: bool = False
    i: float = 0.0
    q: float = 0.0
    tol: float = 0.0
    settings: list = field(default_factory=list)
    states: set = field(default_factory=set)
    leaks: set = field(default_factory=set)
    issue: object = None
    observed: object = None

    @property
    def seq(self):
        return self.number % rm.SEQ_MOD

    @property
    def count(self):
        return self.close - self.start + 1

    @property
    def close_word(self):
        return self.close >> 3

    @property
    def state(self):
        if len(self.states) == 1:
            return next(iter(self.states))
        return None if self.observed is None else self.observed.state

    @property
    def leak(self):
        if len(self.leaks) == 1:
            return next(iter(self.leaks))
        return None if self.observed is None else self.observed.leak

    def describe(self):
        flags = ("T" if self.truncated else "") + ("A" if self.aborted else "")
        return (f"run {self.run} tone {self.tone} seq {self.seq} samples {self.start}..{self.close}"
                f"{' ' + flags if flags else ''}")

    def check(self, record):
        """Differences between a received record and this expectation."""
        errors = []
        if record.tone != self.tone:
            errors.append(f"tone {record.tone}, expected {self.tone}")
        if record.seq != self.seq:
            errors.append(f"seq {record.seq}, expected {self.seq}")
        if record.truncated != int(self.truncated):
            errors.append(f"TRUNCATED {record.truncated}, expected {int(self.truncated)}")
        if record.aborted != int(self.aborted):
            errors.append(f"ABORTED {record.aborted}, expected {int(self.aborted)}")
        if record.reserved:
            errors.append(f"bits 127:120 are {record.reserved:#x}, expected zero")
        if abs(record.i - self.i) > self.tol:
            errors.append(f"I {record.i} is {record.i - self.i:+.0f} from {self.i:.0f}, bound {self.tol:.0f}")
        if abs(record.q - self.q) > self.tol:
            errors.append(f"Q {record.q} is {record.q - self.q:+.0f} from {self.q:.0f}, bound {self.tol:.0f}")
        if record.state not in self.states:
            errors.append(f"state {record.state}, expected {sorted(self.states)}")
        if record.leak not in self.leaks:
            errors.append(f"leak {record.leak}, expected {sorted(self.leaks)}")
        dsp = _dsp()
        consistent = False
        for s in self.settings:
            state, leak = dsp.discriminate(record.i, record.q, s.shift, s.coef_a, s.coef_b, s.thr0, s.thr1)
            if (int(state), int(leak)) == (record.state, record.leak):
                consistent = True
        if not consistent:
            errors.append(f"state {record.state} leak {record.leak} do not follow from the record's own I and Q"
                          f" under the live settings {self.settings}")
        return errors

    def integral_error(self, record):
        """Largest integral error as a fraction of the bound."""
        if self.tol == 0:
            return 0.0 if (record.i, record.q) == (0, 0) else math.inf
        return max(abs(record.i - self.i), abs(record.q - self.q)) / self.tol


def outcome_options(i, q, tol, settings):
    """States and leakage flags possible for an integral within tol of (i, q)."""
    i_range = (max(ACC_MIN, math.ceil(i - tol)), min(ACC_MAX, math.floor(i + tol)))
    q_range = (max(ACC_MIN, math.ceil(q - tol)), min(ACC_MAX, math.floor(q + tol)))
    values = [projection(a, b, settings) for a in i_range for b in q_range]
    low, high = min(values), max(values)

    def options(threshold):
        if low > threshold:
            return {1}
        if high <= threshold:
            return {0}
        return {0, 1}

    return options(settings.thr0), options(settings.thr1)


class ToneReadout:
    """Windows of one tone in one run and their expected records."""

    def __init__(self, build, regs, run, tone, commands, law, adc):
        self.tone = tone
        self.run = run
        self.law = law
        self.records = []
        self.overlaps = []
        windows = sorted((issue.sample, (issue.instr.arg & 0xFFFF) + 1, issue)
                         for issue in commands if issue.instr.opcode == rm.OP_WINDOW)
        line = build.line_of(tone)
        last_sample = None if run.stop_word is None else 8 * run.stop_word + 7
        for number, (start, length, issue) in enumerate(windows):
            record = ExpectedRecord(run.index, tone, number, start, start + length - 1, length, issue=issue)
            if self.records and self.records[-1].close >= start:
                previous = self.records[-1]
                previous.close = start - 1
                previous.truncated = True
                previous.aborted = False
                self.overlaps.append(run.cycle_of_word(start >> 3))
            if last_sample is not None and record.close > last_sample:
                record.close = last_sample
                record.aborted = True
            self.records.append(record)
        for record in self.records:
            samples = np.arange(record.start, record.close + 1, dtype=np.int64)
            x = adc.effective(line, record.start, record.close)
            c, s = law.carrier(samples)
            record.i, record.q = (float(v) for v in _dsp().integrate_ideal(x, c, s))
            record.tol = float(_dsp().integral_tolerance(record.count))
            # A commit accepted 16 cycles before the close word's ADC cycle or earlier is
            # used, one accepted 32 cycles after it or later is not, and either set may
            # judge the result in between
            close_cycle = run.cycle_of_word(record.close_word)
            record.settings = regs.disc_live[tone].candidates(close_cycle - rm.DISC_COMMIT_SEEN,
                                                              close_cycle + rm.DISC_COMMIT_UNSEEN - 1)
            for settings in record.settings:
                states, leaks = outcome_options(record.i, record.q, record.tol, settings)
                record.states |= states
                record.leaks |= leaks
