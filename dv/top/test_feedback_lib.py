"""Branch-path programs, stimulus and port measurements."""

import os
from dataclasses import dataclass, field

import numpy as np

from env import verify
from model import regmap as rm
from model.dsp import PLAYER_TOLERANCE
from model.script import Script
from model.stimulus import AdcStimulus

BUILD = rm.BUILDS[os.environ.get("ETQ_BUILD", "large")]
ENTRIES = rm.TABLE_ENTRIES
LAST_ENTRY = ENTRIES - 1
THR_MAX = (1 << 47) - 1
THR_MIN = -(1 << 47)
RESUME = 36

# ADC levels inside and outside windows
LEVEL = (4000, 12000)
NOISE = 300
OUTSIDE = 3000

# Drive side: four waveforms per channel, each at most three words long
WAVES = 4
WAVE_LENGTH = (16, 24)
ENVELOPE_SAMPLES = 16 * (WAVES - 1) + WAVE_LENGTH[1]
FIRST_SAMPLE = (20000, 0)
# A first sample below this is not taken as a clear pulse edge
EDGE = 64
SEARCH_WORDS = 48


@dataclass
class ToneSettings:
    shift: int
    coef_a: int
    coef_b: int
    leak: str

    @property
    def thr1(self):
        return {"follow": 0, "never": THR_MAX, "always": THR_MIN}[self.leak]

    def leak_bit(self, state):
        return {"follow": state, "never": 0, "always": 1}[self.leak]


@dataclass
class Window:
    tone: int
    start: int
    length: int
    state: int | None = None

    @property
    def close(self):
        return self.start + self.length - 1

    @property
    def close_word(self):
        return self.close >> 3

    def describe(self):
        return f"tone {self.tone} {self.start}..{self.close} ({self.close_word}.{self.close & 7})"


@dataclass(frozen=True)
class Entry:
    mask: int
    value: int
    actions: tuple = ()
    enable: int = 1

    def matches(self, rv):
        return bool(self.enable) and ((rv ^ self.value) & self.mask) == 0

    @property
    def channels(self):
        return {channel for channel, _ in self.actions}


@dataclass
class ArmPlan:
    channel: int
    sample: int
    tones: tuple
    first: int = 0
    last: int = LAST_ENTRY
    timeout: int = 0
    skip: int = 0
    extra_mask: int = 0
    kinds: tuple = ("taken", "any")
    target: int | None = None
    word: int | None = None
    entry: int | None = None
    timed_out: bool = False
    tags: dict = field(default_factory=dict)

    @property
    def mask(self):
        value = self.extra_mask
        for tone in self.tones:
            value |= 1 << tone
        return value

    def instruction(self):
        return rm.wait_branch(self.sample, self.mask, self.first, self.last, self.timeout, skip=self.skip)

    def describe(self):
        return (f"arm ch {self.channel} at {self.sample >> 3}.{self.sample & 7} tones {list(self.tones)}"
                f" entries {self.first}..{self.last}")


class DesignError(Exception):
    """The test's own program breaks a rule that it relies on."""


class Bench:
    """One run's program: settings, table, windows, waits and timed pushes."""

    def __init__(self, build, seed, shift=(12, 20), table=True):
        self.build = build
        self.rng = np.random.default_rng(seed)
        rng = self.rng
        self.tones = {}
        for tone in range(build.n_tones):
            coef_a = int(rng.integers(1, 1 << 17)) * int(rng.choice([-1, 1]))
            coef_b = int(rng.integers(-abs(coef_a), abs(coef_a) + 1))
            self.tones[tone] = ToneSettings(int(rng.integers(shift[0], shift[1] + 1)), coef_a, coef_b,
                                            str(rng.choice(["follow", "never", "always"])))
        # Carriers at multiples of 1/8 and phases at odd multiples of 22.5 degrees keep
        # every sample's cosine and sine above 0.38, so a pulse's first sample is never small.
        self.carriers = {c: (int(rng.integers(8)) << 29, (2 * int(rng.integers(8)) + 1) << 28)
                         for c in range(build.n_drive)}
        self.waves = {}
        self.envelopes = {}
        for channel in range(build.n_drive):
            for wave in range(WAVES):
                self.waves[(channel, wave)] = (wave, int(rng.integers(WAVE_LENGTH[0], WAVE_LENGTH[1] + 1)))
            phase = np.cumsum(rng.uniform(0.1, 0.5, ENVELOPE_SAMPLES))
            magnitude = rng.uniform(6000, 16000, ENVELOPE_SAMPLES)
            samples = [(int(m * np.cos(p)), int(m * np.sin(p))) for m, p in zip(magnitude, phase)]
            for wave in range(WAVES):
                samples[16 * wave] = FIRST_SAMPLE
            self.envelopes[channel] = samples
        self.table = {index: self.random_entry(index) if table else Entry(0, 0, (), 0) for index in range(ENTRIES)}
        self.windows = []
        self.tone_windows = {tone: [] for tone in range(build.n_tones)}
        self.line_free = {line: 8 * 16 for line in range(build.n_lines)}
        self.drive = {c: [rm.set_freq(8 * 16, self.carriers[c][0]), rm.set_phase(8 * 16, self.carriers[c][1])]
                      for c in range(build.n_drive)}
        self.tone_extra = {tone: [] for tone in range(build.n_tones)}
        self.arms = []
        self.timed = []
        self.deferred = set()

    # Build the branch table
    def random_entry(self, index, secondary=0.25):
        rng = self.rng
        build = self.build
        count = int(rng.choice([1, 1, 2, 2, 3]))
        mask = value = 0
        for tone in rng.choice(build.n_tones, size=min(count, build.n_tones), replace=False):
            tone = int(tone)
            state = int(rng.integers(2))
            # A leakage literal follows the tone's leak setting, so the entry can match
            bit, flag = (16 + tone, self.tones[tone].leak_bit(state)) if rng.random() < 0.2 else (tone, state)
            mask |= 1 << bit
            value |= flag << bit
        actions = {index % build.n_drive: int(rng.integers(WAVES))}
        if rng.random() < secondary:
            actions.setdefault(int(rng.integers(build.n_drive)), int(rng.integers(WAVES)))
        return Entry(mask, value, tuple(sorted(actions.items())))

    def tones_of(self, index):
        mask = self.table[index].mask
        return {t for t in range(self.build.n_tones) if (mask >> t | mask >> (16 + t)) & 1}

    def entries_for(self, channel):
        return [e for e, entry in self.table.items() if channel in entry.channels]

    def set_entry(self, index, mask, value, actions, enable=1):
        self.table[index] = Entry(mask, value, tuple(sorted(actions.items())), enable)

    # Place windows
    def window(self, tone, start, length, state=None):
        line = self.build.line_of(tone)
        if start < self.line_free[line]:
            raise DesignError(f"window on tone {tone} at {start} overlaps the line's previous window")
        previous = self.tone_windows[tone]
        if previous and previous[-1].start >> 3 == start >> 3:
            raise DesignError(f"two windows of tone {tone} start in word {start >> 3}")
        window = Window(tone, start, length, int(self.rng.integers(2)) if state is None else state)
        self.windows.append(window)
        self.tone_windows[tone].append(window)
        self.line_free[line] = window.close + 1
        return window

    def place(self, tone, length, earliest_close, offset=None, gap=0):
        """Window on the tone closing at or after a sample, optionally at a given offset."""
        line = self.build.line_of(tone)
        start = self.line_free[line] + gap
        previous = self.tone_windows[tone]
        while True:
            close = max(start + length - 1, earliest_close)
            if offset is not None:
                close += (offset - close) % 8
            start = close - length + 1
            if previous and previous[-1].start >> 3 >= start >> 3:
                start = 8 * ((previous[-1].start >> 3) + 1)
                continue
            if start < self.line_free[line]:
                start = self.line_free[line]
                continue
            return self.window(tone, start, length)

    def satisfying(self, tone, sample):
        """First window of the tone closing at or after the sample."""
        for window in sorted(self.tone_windows[tone], key=lambda w: w.close):
            if window.close >= sample:
                return window
        return None

    def satisfied_word(self, arm):
        if not arm.tones:
            return arm.sample >> 3
        closes = []
        for tone in arm.tones:
            window = self.satisfying(tone, arm.sample)
            if window is None:
                return None
            closes.append(window.close_word)
        return max(closes)

    def rv_after(self, word):
        value = 0
        for tone, windows in self.tone_windows.items():
            done = [w for w in windows if w.close_word <= word]
            if not done:
                continue
            latest = max(done, key=lambda w: w.close)
            if latest.state is None:
                raise DesignError(f"state of {latest.describe()} is not chosen")
            value |= latest.state << tone
            value |= self.tones[tone].leak_bit(latest.state) << (16 + tone)
        return value

    # Choose entry ranges
    def pick_range(self, kind, match, target, used):
        rng = self.rng

        if kind == "any":
            kind, target = "taken", None

        def free(e):
            channels = self.table[e].channels
            return not channels & used and (target is None or target in channels)

        def lowest_start(e):
            before = [j for j in range(e) if match[j]]
            return before[-1] + 1 if before else 0

        matched = [e for e in range(ENTRIES) if match[e]]
        if kind == "entry0":
            if match[0] and free(0):
                return 0, int(rng.integers(0, ENTRIES)), 0
        elif kind == "entry63":
            start = lowest_start(LAST_ENTRY)
            if match[LAST_ENTRY] and free(LAST_ENTRY):
                return start, LAST_ENTRY, LAST_ENTRY
        elif kind == "first":
            options = [e for e in matched if 0 < e < LAST_ENTRY and free(e)]
            if options:
                e = int(rng.choice(options))
                return e, int(rng.integers(e + 1, ENTRIES)), e
        elif kind == "last":
            options = [e for e in matched if e > 0 and not match[e - 1] and free(e)]
            if options:
                e = int(rng.choice(options))
                return lowest_start(e), e, e
        elif kind == "several":
            options = [e for e in matched if e > 0 and not match[e - 1] and free(e)
                       and sum(1 for j in matched if j > e) >= 2]
            if options:
                e = int(rng.choice(options))
                later = [j for j in matched if j > e]
                return lowest_start(e), int(rng.integers(later[1], ENTRIES)), e
        elif kind == "taken":
            options = [e for e in matched if free(e)]
            if options:
                e = int(rng.choice(options))
                return int(rng.integers(lowest_start(e), e + 1)), int(rng.integers(e, ENTRIES)), e
        elif kind == "none":
            gaps = [e for e in range(ENTRIES) if not match[e]]
            if gaps:
                e = int(rng.choice(gaps))
                low = high = e
                while low > 0 and not match[low - 1]:
                    low -= 1
                while high < LAST_ENTRY and not match[high + 1]:
                    high += 1
                first = int(rng.integers(low, e + 1))
                return first, int(rng.integers(e, high + 1)), None
        elif kind == "empty":
            first = int(rng.integers(1, ENTRIES))
            return first, int(rng.integers(0, first)), None
        else:
            raise ValueError(kind)
        return None

    def resolve(self, windows, arms, tries=3000, least_taken=None):
        """Choose the states of new windows and every arm's entry range."""
        rng = self.rng
        for _ in range(tries):
            for window in windows:
                window.state = int(rng.integers(2))
            used = set()
            picks = []
            for arm in arms:
                rv = self.rv_after(arm.word)
                match = [self.table[e].matches(rv) for e in range(ENTRIES)]
                pick = None
                for kind in arm.kinds:
                    pick = self.pick_range(kind, match, arm.target, used)
                    if pick is not None:
                        arm.tags["kind"] = kind
                        break
                if pick is None:
                    break
                if pick[2] is not None:
                    used |= self.table[pick[2]].channels
                picks.append(pick)
            if len(picks) < len(arms):
                continue
            taken = sum(1 for pick in picks if pick[2] is not None)
            if least_taken is not None and taken < least_taken:
                continue
            for arm, (first, last, entry) in zip(arms, picks):
                arm.first, arm.last, arm.entry = first, last, entry
            return
        raise DesignError(f"no states and ranges fit {[a.describe() for a in arms]}")

    # Add waits
    def settle(self, arm):
        """Outcome of a wait from the windows placed so far and their states."""
        word = self.satisfied_word(arm)
        deadline = (arm.sample >> 3) + arm.timeout
        arm.tags["deadline"] = deadline
        if word is None or word > deadline:
            arm.word, arm.entry, arm.timed_out = None, None, True
            return
        arm.word, arm.timed_out = word, False
        rv = self.rv_after(word)
        arm.entry = next((e for e in range(arm.first, arm.last + 1) if self.table[e].matches(rv)), None)

    def arm(self, arm, timeout_margin=None, push_word=None):
        """Append a WAIT_BRANCH to its channel's queue, or push it while running from
        `push_word` on. With a margin, the timeout is the margin past the satisfaction word."""
        if timeout_margin is not None:
            arm.timeout = self.satisfied_word(arm) - (arm.sample >> 3) + timeout_margin
        planned = arm.entry
        self.settle(arm)
        if planned is not None and arm.entry != planned:
            raise DesignError(f"{arm.describe()}: entry {arm.entry} wins, not {planned}")
        self.arms.append(arm)
        if push_word is None:
            self.drive[arm.channel].append(arm)
        else:
            self.push_at(push_word, arm.channel, arm.instruction())
        return arm

    def resume_word(self, arm):
        """Word of the hand-off cycle, when the queue takes up its program again."""
        return (arm.tags["deadline"] if arm.timed_out else arm.word) + rm.HANDOFF

    def segment(self, word, tones, last_tone, last_offset, lengths, arm_specs, gap=(0, 4),
                least_taken=None):
        """Windows on the tones, the last-closing one at the given offset, and arms at `word`
        that await them. Returns the arms; their words are the satisfaction words."""
        rng = self.rng
        earliest = 8 * (word + 1)
        windows = []
        others = [t for t in tones if t != last_tone]
        rng.shuffle(others)
        for tone in others:
            windows.append(self.place(tone, lengths[tone], earliest, gap=int(rng.integers(*gap))))
        if last_tone is not None:
            latest = max([w.close for w in windows], default=earliest - 1)
            windows.append(self.place(last_tone, lengths[last_tone], latest + 1, offset=last_offset))
        arms = []
        for spec in arm_specs:
            spec = dict(spec)
            spec.setdefault("tones", tuple(tones))
            offset = spec.pop("offset", int(rng.integers(8)))
            margin = spec.pop("margin", int(rng.integers(1, 200)))
            arm = ArmPlan(sample=8 * word + offset, **spec)
            arm.word = self.satisfied_word(arm)
            arm.timeout = arm.word - word + margin
            arm.tags["deadline"] = word + arm.timeout
            arm.tags["last_tone"] = max(arm.tones, key=lambda t: self.satisfying(t, arm.sample).close,
                                        default=None)
            arms.append(arm)
        self.resolve(windows, arms, least_taken=least_taken)
        for arm in arms:
            self.arm(arm)
        return arms

    # Timed register work while running
    def at(self, word, action):
        self.timed.append((word, len(self.timed), action))

    def push_at(self, word, channel, instr):
        async def push(env):
            s = Script(self.build)
            s.push_drive(channel, instr)
            await env.perform(s)
        self.at(word, push)

    # Stimulus
    def adc(self):
        rng = self.rng
        build = self.build
        end = max([w.close for w in self.windows], default=0) + 64
        signals = {}
        for line in range(build.n_lines):
            signals[line] = rng.integers(-OUTSIDE, OUTSIDE + 1, end).astype(np.int64)
        for window in self.windows:
            if window.state is None:
                window.state = int(rng.integers(2))
            settings = self.tones[window.tone]
            level = int(rng.integers(*LEVEL))
            sign = 1 if (window.state == 1) == (settings.coef_a > 0) else -1
            x = sign * level + rng.integers(-NOISE, NOISE + 1, window.length)
            signals[build.line_of(window.tone)][window.start:window.close + 1] = x
            self._check_band(window, x)
        return AdcStimulus(build.n_lines, signals)

    def _check_band(self, window, x):
        """Keep the projection outside the specification's unpredictable band."""
        settings = self.tones[window.tone]
        shift = min(settings.shift, 24)
        total = int(np.sum(x))
        worst = float("inf")
        for cosine in (32765, 32767):
            i = total * cosine
            q = 2 * int(np.sum(np.abs(x)))
            for q_value in (q, -q):
                i24 = max(-(1 << 23), min((1 << 23) - 1, i >> shift))
                q24 = max(-(1 << 23), min((1 << 23) - 1, q_value >> shift))
                projection = settings.coef_a * i24 + settings.coef_b * q24
                if (projection > 0) != bool(window.state):
                    raise DesignError(f"{window.describe()} does not give state {window.state}")
                worst = min(worst, abs(projection))
        band = (abs(settings.coef_a) + abs(settings.coef_b)) * ((window.length << 16) >> shift) + 2
        if worst <= band:
            raise DesignError(f"{window.describe()}: projection {worst} within the band {band}")

    def script(self):
        build = self.build
        s = Script(build)
        for channel in range(build.n_drive):
            s.envelope(channel, self.envelopes[channel])
            for wave in range(WAVES):
                s.waveform(channel, wave, *self.waves[(channel, wave)])
        for tone, settings in self.tones.items():
            s.discriminator(tone, shift=settings.shift, coef_a=settings.coef_a, coef_b=settings.coef_b,
                            thr0=0, thr1=settings.thr1)
        for index, entry in sorted(self.table.items()):
            if entry != Entry(0, 0, (), 0):
                s.entry(index, entry.mask, entry.value, dict(entry.actions), entry.enable)
        for tone in range(build.n_tones):
            program = [(w.start, rm.window(w.start, w.length)) for w in self.tone_windows[tone]]
            program += self.tone_extra[tone]
            for _, instr in sorted(program, key=lambda item: item[0]):
                s.push_tone(tone, instr)
        for channel, program in self.drive.items():
            for item in program:
                s.push_drive(channel, item.instruction() if isinstance(item, ArmPlan) else item)
        return s

    def end_word(self):
        words = [a.word for a in self.arms if a.word is not None]
        words += [w.close_word for w in self.windows]
        return max(words, default=0) + SEARCH_WORDS + 8


def single_tone_table(bench, first=0):
    """Entry first + t starts channel t when tone t reads 1."""
    for tone in range(bench.build.n_tones):
        bench.set_entry(first + tone, 1 << tone, 1 << tone, {tone % bench.build.n_drive: tone % WAVES})


async def run_bench(sequence, bench, name, end_word=None, extra_cycles=0):
    """Load the program, start, carry out the timed work, stop and check every port."""
    adc = bench.adc()
    env = sequence.bench(adc)
    await env.start()
    end_word = end_word or bench.end_word()
    script = bench.script()
    writes = sum(1 for op in script.ops if op[0] == "write")
    budget = 4 * writes + end_word + 40 * len(bench.timed) + rm.STOP_DRAIN + 2000 + extra_cycles

    async def steps():
        env.log.info(f"{name}: {writes} setup writes, {len(bench.windows)} windows, {len(bench.arms)} waits,"
                     f" run to word {end_word}")
        await env.perform(script)
        await env.write(rm.REG_CTRL, rm.CTRL_START)
        for word, _, action in sorted(bench.timed, key=lambda item: item[:2]):
            await env.until_word(word)
            await action(env)
        await env.until_word(end_word)
        return await verify(env, name)

    prediction = await env.run(steps(), max_cycles=budget)
    return env, prediction


# Compare the plan with the model
def check_plan(env, bench, prediction):
    """Every planned wait must be armed where planned and resolve as planned."""
    problems = []
    by_key = {(a.channel, a.word, a.offset): a for a in prediction.arms if a.word is not None}
    for plan in bench.arms:
        model = by_key.get((plan.channel, plan.sample >> 3, plan.sample & 7))
        if model is None:
            problems.append(f"{plan.describe()}: the model has no such arm")
            continue
        plan.tags["model"] = model
        want_word = None if plan.timed_out else plan.word
        if model.satisfied_word != want_word or model.timed_out != plan.timed_out:
            problems.append(f"{plan.describe()}: model satisfied at {model.satisfied_word}"
                            f" (timed out {model.timed_out}), program gives {want_word}"
                            f" (timed out {plan.timed_out})")
        if not plan.timed_out and model.entry != plan.entry:
            problems.append(f"{plan.describe()}: model entry {model.entry}, program gives {plan.entry}")
        if model.result_vector is not None and not plan.timed_out:
            rv = bench.rv_after(plan.word)
            if model.result_vector != rv:
                problems.append(f"{plan.describe()}: model RV {model.result_vector:#010x}, program {rv:#010x}")
    for problem in problems:
        env.log.error(f"plan: {problem}")
    return problems


# Measure at the ports
@dataclass
class Figure:
    arm: object
    channel: int
    close_word: int
    latency: int | None
    offset: int | None

    def good(self):
        return self.latency == rm.FEEDBACK_LATENCY and self.offset == 0


def first_nonzero(env, run, channel, first_cycle, last_cycle):
    for cycle in range(first_cycle, last_cycle + 1):
        word = env.dac_word(cycle, channel)
        if word is None:
            return cycle, None
        for offset, value in enumerate(word):
            if value:
                return cycle, offset
    return None, None


def pulse_guard(prediction, run, channel, close_cycle, start_cycle, offset=0):
    """Reason why the DAC cannot show a start's first sample cleanly, or None."""
    for cycle in range(close_cycle, start_cycle + 1):
        want = prediction.dac_word(channel, cycle)
        limit = 8 if cycle < start_cycle else offset
        if not np.isnan(want[:limit]).all():
            return f"channel {channel} is not silent in cycle {cycle}"
    edge = prediction.dac_word(channel, start_cycle)[offset]
    if np.isnan(edge) or abs(edge) < EDGE + PLAYER_TOLERANCE:
        return f"channel {channel} first sample {edge} is too small"
    return None


def measure(env, prediction, close_words=None, strict=True):
    """Latency from close word to the first DAC sample of every taken arm's starts.

    `close_words` maps a model arm to the close word taken from the window program.
    With `strict`, a start whose edge cannot be seen cleanly is an error of the test.
    """
    figures = []
    skipped = []
    for arm in prediction.arms:
        if not arm.taken or arm.cancelled:
            continue
        run = arm.run
        close_word = arm.satisfied_word if close_words is None else close_words[id(arm)]
        if close_word is None:
            skipped.append(f"{arm.describe()}: the window program gives no close word")
            continue
        close_cycle = run.cycle_of_word(close_word)
        for channel, _, word in arm.starts:
            player = prediction.players.get((run.index, channel))
            mine = [s for s in player.starts if s.source == "feedback" and s.owner is arm] if player else []
            if not mine:
                skipped.append(f"arm ch {arm.channel}: start on channel {channel} not played (collision or stop)")
                continue
            start_cycle = run.cycle_of_word(word)
            reason = pulse_guard(prediction, run, channel, close_cycle, start_cycle)
            if reason:
                skipped.append(f"arm ch {arm.channel} word {close_word}: {reason}")
                continue
            cycle, offset = first_nonzero(env, run, channel, close_cycle, close_cycle + SEARCH_WORDS)
            latency = None if cycle is None else cycle - close_cycle
            figures.append(Figure(arm, channel, close_word, latency, offset))
    if strict and skipped:
        raise DesignError(f"{len(skipped)} starts cannot be measured: {skipped[:4]}")
    return figures, skipped


def edge(env, prediction, channel, sample, from_cycle):
    """Word and offset of the first nonzero DAC sample from a cycle on, for a pulse that
    the model starts on `sample` after silence."""
    run = prediction.runs[0]
    start_cycle = run.cycle_of_word(sample >> 3)
    reason = pulse_guard(prediction, run, channel, from_cycle, start_cycle, sample & 7)
    if reason:
        raise DesignError(f"pulse at {sample >> 3}.{sample & 7}: {reason}")
    cycle, offset = first_nonzero(env, run, channel, from_cycle, start_cycle + SEARCH_WORDS)
    word = None if cycle is None else cycle - run.w0
    return word, offset


def report(env, figures, label):
    """Log every figure and the summary line, and return the failures."""
    log = env.log
    failures = []
    for figure in figures:
        arm = figure.arm
        where = "none" if figure.latency is None else f"W + {figure.latency}, sample {figure.offset}"
        log.info(f"{label}: arm ch {arm.channel} at {arm.word}.{arm.offset} tones {list(arm.tones)}"
                 f" entry {arm.entry}, close word {figure.close_word}: channel {figure.channel}"
                 f" first DAC sample at {where}")
        if not figure.good():
            failures.append(f"arm ch {arm.channel} close word {figure.close_word} channel {figure.channel}:"
                            f" first sample at {where}, expected W + {rm.FEEDBACK_LATENCY} sample 0")
    latencies = [f.latency for f in figures if f.latency is not None]
    branches = len({id(f.arm) for f in figures})
    low = min(latencies) if latencies else "none"
    high = max(latencies) if latencies else "none"
    log.info(f"{label}: feedback latency min/max = {low}/{high} cycles over {branches} branches"
             f" ({len(figures)} conditional pulses)")
    for failure in failures:
        log.error(f"{label}: {failure}")
    return failures


def close_words_of(bench, prediction):
    """Close words from the window program, keyed by model arm."""
    words = {}
    for arm in prediction.arms:
        if arm.word is None:
            continue
        plan = ArmPlan(arm.channel, 8 * arm.word + arm.offset, arm.tones)
        words[id(arm)] = bench.satisfied_word(plan)
    return words


def summarize_by(env, figures, label, key):
    """Summary lines per value of a sweep key."""
    groups = {}
    for figure in figures:
        groups.setdefault(key(figure), []).append(figure)
    for value in sorted(groups, key=str):
        latencies = [f.latency for f in groups[value] if f.latency is not None]
        low = min(latencies) if latencies else "none"
        high = max(latencies) if latencies else "none"
        env.log.info(f"{label} {value}: latency min/max = {low}/{high} cycles over"
                     f" {len({id(f.arm) for f in groups[value]})} branches")
