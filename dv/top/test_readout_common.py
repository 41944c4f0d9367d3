"""Shared steps of the readout tests at the top."""

import os

import numpy as np

from model import dsp
from model import regmap as rm
from model.readout import NcoLaw, outcome_options
from model.registers import DiscSettings

BUILD = rm.BUILDS[os.environ.get("ETQ_BUILD", "large")]
FULL_SCALE = 1 << 30
OUTSTANDING_WRITES = 32
FIRST_WORD = rm.LEAD


def last_tone():
    return BUILD.n_tones - 1


def tones_of_line(line):
    return [t for t in range(BUILD.n_tones) if BUILD.line_of(t) == line]


def clip16(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def random_frequency(rng, negative=None):
    """Frequency word of either sign, or of the sign asked for."""
    value = int(rng.integers(1, 1 << 31))
    if negative is None:
        negative = bool(rng.integers(2))
    return (-value if negative else value) & 0xFFFFFFFF


async def load(env, script):
    """Perform a script's writes back to back in order, a few in flight at once."""
    writes = []
    for kind, a, b in script.ops:
        if kind == "wait":
            await env.write_many(writes, OUTSTANDING_WRITES)
            writes = []
            await env.cycles(a)
            continue
        writes.append((a, b))
    await env.write_many(writes, OUTSTANDING_WRITES)
    script.ops = []


class ToneProgram:
    """Instructions of one tone queue with the windows and NCO law they set."""

    def __init__(self, tone):
        self.tone = tone
        self.instructions = []
        self.windows = []
        self.freq_cmds = []
        self.phase_cmds = []

    def set_freq(self, sample, freq):
        self.instructions.append(rm.set_freq(sample, freq))
        self.freq_cmds.append((sample, freq))

    def set_phase(self, sample, phase):
        self.instructions.append(rm.set_phase(sample, phase))
        self.phase_cmds.append((sample, phase))

    def window(self, sample, length):
        self.instructions.append(rm.window(sample, length))
        self.windows.append((sample, length))

    def law(self):
        return NcoLaw(0, 0, self.freq_cmds, self.phase_cmds)

    def ordered(self):
        """Instructions in time order, keeping the push order within one sample."""
        return sorted(self.instructions, key=lambda instr: instr.sample)

    def push(self, script, ordered=True):
        for instr in (self.ordered() if ordered else self.instructions):
            script.push_tone(self.tone, instr)

    def last_close(self):
        return max(start + length - 1 for start, length in self.windows)


class DriveProgram:
    """Instructions of one drive queue with the NCO law they set."""

    def __init__(self, channel):
        self.channel = channel
        self.instructions = []
        self.freq_cmds = []
        self.phase_cmds = []

    def set_freq(self, sample, freq):
        self.instructions.append(rm.set_freq(sample, freq))
        self.freq_cmds.append((sample, freq))

    def set_phase(self, sample, phase):
        self.instructions.append(rm.set_phase(sample, phase))
        self.phase_cmds.append((sample, phase))

    def play(self, sample, wave):
        self.instructions.append(rm.play(sample, wave))

    def wait_branch(self, sample, tone_mask, first, last, timeout, skip=0):
        self.instructions.append(rm.wait_branch(sample, tone_mask, first, last, timeout, skip))

    def law(self):
        return NcoLaw(0, 0, self.freq_cmds, self.phase_cmds)

    def push(self, script):
        for instr in sorted(self.instructions, key=lambda instr: instr.sample):
            script.push_drive(self.channel, instr)


def shifted_law(program, sample, delay=1):
    """The program's law with every command on `sample` applied `delay` samples later."""
    def move(commands):
        return [(s + delay if s == sample else s, value) for s, value in commands]
    return NcoLaw(0, 0, move(program.freq_cmds), move(program.phase_cmds))


def ideal_integral(adc, tone, law, start, length):
    """Ideal I and Q of a window and the allowed error, from the model's NCO law."""
    samples = np.arange(start, start + length, dtype=np.int64)
    x = adc.effective(BUILD.line_of(tone), start, start + length - 1)
    c, s = law.carrier(samples)
    i_sum, q_sum = dsp.integrate_ideal(x, c, s)
    return i_sum, q_sum, float(dsp.integral_tolerance(length))


def _project(settings, i_value, q_value, shift):
    i24 = dsp.sat(int(i_value) >> shift, dsp.DISC_IN_BITS)
    q24 = dsp.sat(int(q_value) >> shift, dsp.DISC_IN_BITS)
    return settings.coef_a * i24 + settings.coef_b * q24


def _spans(integrals, settings):
    """Projection ranges to keep clear of thresholds: every projection that the
    integral's tolerance box can reach, widened to the specification's band E
    around the ideal projection."""
    shift = min(settings.shift, dsp.SHIFT_MAX)
    spans = []
    for i_sum, q_sum, tol in integrals:
        corners = [_project(settings, a, b, shift)
                   for a in (np.ceil(i_sum - tol), np.floor(i_sum + tol))
                   for b in (np.ceil(q_sum - tol), np.floor(q_sum + tol))]
        ideal = _project(settings, np.floor(i_sum), np.floor(q_sum), shift)
        band = (abs(settings.coef_a) + abs(settings.coef_b)) * (int(tol) >> shift) + 2
        spans.append((min(corners + [ideal - band]), max(corners + [ideal + band])))
    return spans


def _gaps(spans):
    """Open stretches between the projection ranges, widest first, as (low, high)."""
    merged = []
    for low, high in sorted(spans):
        if merged and low <= merged[-1][1] + 2:
            merged[-1][1] = max(merged[-1][1], high)
        else:
            merged.append([low, high])
    gaps = [(merged[k][1], merged[k + 1][0]) for k in range(len(merged) - 1)]
    return sorted(gaps, key=lambda gap: gap[1] - gap[0], reverse=True), merged[0][0], merged[-1][1]


def choose_discriminator(rng, integrals):
    """Settings under which every window's state and leakage flag is predictable.

    Each threshold sits in an open stretch between the projection ranges, so
    no projection lies within the unpredictable band of a threshold, and the
    model confirms that every outcome is settled.
    """
    largest = max(max(abs(i), abs(q)) + tol for i, q, tol in integrals)
    shift = int(min(dsp.SHIFT_MAX, max(0, int(largest).bit_length() - 21)))
    coef_a = int(rng.integers(-(1 << 17), 1 << 17))
    coef_b = int(rng.integers(-(1 << 17), 1 << 17))
    trial = DiscSettings(shift, coef_a, coef_b, 0, 0)
    gaps, lowest, highest = _gaps(_spans(integrals, trial))
    thresholds = [(low + high) // 2 for low, high in gaps[:2]]
    while len(thresholds) < 2:
        thresholds.append(lowest - 1000 if len(thresholds) == 0 else highest + 1000)
    thr0, thr1 = (int(v) for v in thresholds)
    settings = DiscSettings(shift, coef_a, coef_b, thr0, thr1)
    for i_sum, q_sum, tol in integrals:
        states, leaks = outcome_options(i_sum, q_sum, tol, settings)
        assert len(states) == 1 and len(leaks) == 1, "threshold choice left an outcome open"
    return settings


def program_discriminators(script, rng, adc, programs):
    """Write predictable discriminator settings for every programmed tone."""
    chosen = {}
    for program in programs:
        if not program.windows:
            continue
        law = program.law()
        integrals = [ideal_integral(adc, program.tone, law, start, length) for start, length in program.windows]
        settings = choose_discriminator(rng, integrals)
        script.discriminator(program.tone, settings.shift, settings.coef_a, settings.coef_b,
                             settings.thr0, settings.thr1)
        chosen[program.tone] = settings
    return chosen


def check_windows(log, prediction, programs):
    """Every programmed window opens on its own sample, gives one record, and is predictable."""
    problems = []
    for program in programs:
        records = prediction.records[program.tone]
        wanted = sorted(program.windows)
        got = [(record.start, record.length) for record in records]
        if got != wanted:
            problems.append(f"tone {program.tone}: model windows {got[:6]}... differ from the program"
                            f" {wanted[:6]}...")
            continue
        for record in records:
            if record.issue.late or record.truncated or record.aborted:
                problems.append(f"{record.describe()}: late, truncated or aborted")
            if len(record.states) != 1 or len(record.leaks) != 1:
                problems.append(f"{record.describe()}: projection inside the unpredictable band")
            if record.observed is None:
                problems.append(f"{record.describe()}: no record received")
    for problem in problems[:12]:
        log.error(problem)
    assert not problems, f"{len(problems)} window problems"


def worst_error(prediction, tones=None):
    """Worst integral error as a fraction of the bound, and the record that has it."""
    worst = (0.0, None)
    for tone, records in prediction.records.items():
        if tones is not None and tone not in tones:
            continue
        for record in records:
            if record.observed is not None:
                error = record.integral_error(record.observed)
                if error >= worst[0]:
                    worst = (error, record)
    return worst


async def read_errors(env):
    """ERROR and every counter as read over the register port."""
    error, resp = await env.read(rm.REG_ERROR)
    assert resp == rm.RESP_OKAY, f"ERROR read answered {resp}"
    counts = []
    for counter in range(rm.COUNTERS):
        value, resp = await env.read(rm.REG_COUNT_BASE + 4 * counter)
        assert resp == rm.RESP_OKAY, f"COUNT[{counter}] read answered {resp}"
        counts.append(value)
    return error, counts


async def expect_clean(env, prediction):
    """Check a regular test: no late or dropped instruction, ERROR and every counter zero."""
    for queue, model in prediction.queues.items():
        for issue in model.issues:
            assert issue.status == "command" and not issue.late, \
                f"queue {queue}: {issue.instr.describe()} is {issue.status}{' and late' if issue.late else ''}"
    error, counts = await read_errors(env)
    named = {rm.COUNT_NAMES[k]: v for k, v in enumerate(counts) if v}
    env.log.info(f"ERROR {error:#05x}, counters {named or 'all zero'}")
    assert error == 0, f"ERROR is {error:#05x}, expected zero"
    assert not named, f"counters {named}, expected zero"


def describe_worst(prediction, tones=None):
    error, record = worst_error(prediction, tones)
    if record is None:
        return "no records"
    got = record.observed
    absolute = max(abs(got.i - record.i), abs(got.q - record.q))
    return (f"worst integral error {error:.4f} of the bound ({absolute:.0f} LSB,"
            f" {absolute / (record.count * FULL_SCALE):.3e} of full scale) in {record.describe()}")
