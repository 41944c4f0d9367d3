"""Branch unit reference and stimulus plan."""

import itertools
import random
from collections import defaultdict
from dataclasses import dataclass, field

SAMPLES_PER_WORD = 8
RESULT_LATENCY = 13
CMD_LEAD = 15
HANDOFF = 20
FEEDBACK_LATENCY = 32
COMMIT_WORDS = 32
STOP_DRAIN = 64
TABLE_ENTRIES = 64
MAX_TONES = 16
MAX_DRIVE = 16
TAG_MASK = (1 << 24) - 1


@dataclass(frozen=True)
class Entry:
    """One branch table entry."""

    enable: bool = False
    mask: int = 0
    value: int = 0
    act_enable: int = 0
    act_wave: tuple = (0,) * MAX_DRIVE

    def matches(self, vector):
        return self.enable and ((vector ^ self.value) & self.mask) == 0


def entry(mask, value, starts=None, enable=True):
    """Entry that starts waves on channels, starts given as {channel: wave}."""
    starts = starts or {}
    waves = [0] * MAX_DRIVE
    enables = 0
    for channel, wave in starts.items():
        waves[channel] = wave
        enables |= 1 << channel
    return Entry(enable, mask & 0xFFFFFFFF, value & 0xFFFFFFFF, enables, tuple(waves))


def empty_table():
    return (Entry(),) * TABLE_ENTRIES


@dataclass
class Result:
    """One window result as it reaches the branch unit."""

    tone: int
    word: int
    offset: int
    state: bool
    leak: bool = False
    aborted: bool = False
    truncated: bool = False
    seq: int = 0
    i: int = 0
    q: int = 0

    @property
    def sample(self):
        return SAMPLES_PER_WORD * self.word + self.offset


@dataclass
class Wait:
    """One WAIT_BRANCH command for a drive channel's arm."""

    channel: int
    word: int
    offset: int
    mask: int
    first: int = 0
    last: int = TABLE_ENTRIES - 1
    timeout: int = 64
    label: str = ""

    @property
    def sample(self):
        return SAMPLES_PER_WORD * self.word + self.offset

    @property
    def deadline(self):
        return self.word + self.timeout


@dataclass
class Run:
    """One run from its START cycle to the end of its drain."""

    plan: object
    index: int
    first_cycle: int
    stop_word: int
    busy: dict = field(default_factory=dict)
    next_channel: int = 0

    def cycle(self, word):
        return self.first_cycle + word

    def channel(self, word, last_outcome_word):
        """Channel whose arm is free when a wait for word arrives, rotating over channels.

        last_outcome_word bounds the word of the new arm's outcome.
        """
        arrival = word - CMD_LEAD
        for step in range(self.plan.n_drive):
            channel = (self.next_channel + step) % self.plan.n_drive
            if self.busy.get(channel, -1) < arrival:
                self.busy[channel] = last_outcome_word
                self.next_channel = channel + 1
                return channel
        raise AssertionError(f"plan error: no free arm for a wait on word {word}")

    def result(self, tone, word, offset, state, leak=False, aborted=False, truncated=False):
        assert 0 <= tone < self.plan.n_tones, f"tone {tone} absent"
        assert 0 <= offset < SAMPLES_PER_WORD
        assert 0 <= word <= self.stop_word, f"result closes in word {word} after the stop word"
        same = [r for r in self.plan.run_results[self.index][tone] if r.word == word]
        assert len(same) < SAMPLES_PER_WORD, f"ninth result of tone {tone} in word {word}"
        assert all(r.offset != offset for r in same), "two results on one sample"
        rng = self.plan.rng
        record = Result(
            tone,
            word,
            offset,
            bool(state),
            bool(leak),
            bool(aborted),
            bool(truncated),
            rng.getrandbits(16),
            rng.getrandbits(48),
            rng.getrandbits(48),
        )
        self.plan.run_results[self.index][tone].append(record)
        return record

    def wait(self, channel, word, offset, mask, first=0, last=TABLE_ENTRIES - 1, timeout=64, label=""):
        assert 0 <= channel < self.plan.n_drive, f"channel {channel} absent"
        arrival = word - CMD_LEAD
        assert 0 <= arrival < self.stop_word, f"wait for word {word} arrives outside the run"
        command = Wait(channel, word, offset, mask & 0xFFFF, first, last, timeout, label)
        self.plan.waits[self.cycle(arrival)].append((self, command))
        return command

    def table(self, word, table):
        self.plan.set_table(self.cycle(word), table)


class Plan:
    """Cycle schedule of the branch unit's inputs."""

    def __init__(self, name, n_tones, n_drive, seed):
        self.name = name
        self.n_tones = n_tones
        self.n_drive = n_drive
        self.rng = random.Random(seed)
        self.cycles = []
        self.runs = []
        self.run_results = []
        self.arrivals = defaultdict(list)
        self.waits = defaultdict(list)
        self.tables = [(0, empty_table())]
        self.junk = False

    def idle(self, count):
        for _ in range(count):
            self.cycles.append((0, False, False, False, None))

    def run(self, words):
        """Add a run of words running cycles, the last being the stop cycle, and its drain."""
        first = len(self.cycles)
        index = len(self.runs)
        stop = words - 1
        for word in range(words + STOP_DRAIN):
            running = word <= stop
            self.cycles.append((word, running, word == 0, word == stop, index))
        run = Run(self, index, first, stop)
        self.runs.append(run)
        self.run_results.append([[] for _ in range(self.n_tones)])
        return run

    def set_table(self, cycle, table):
        assert len(table) == TABLE_ENTRIES
        assert cycle >= self.tables[-1][0], "table changes must be added in time order"
        self.tables.append((cycle, tuple(table)))

    def table_at(self, cycle):
        current = self.tables[0][1]
        for start, table in self.tables:
            if start <= cycle:
                current = table
        return current

    def finish(self):
        """Deliver the last close of each tone and word, as the fixed path does."""
        for run, run_results in zip(self.runs, self.run_results):
            for tone_results in run_results:
                by_word = defaultdict(list)
                for record in tone_results:
                    by_word[record.word].append(record)
                for word, records in by_word.items():
                    last = max(records, key=lambda r: r.offset)
                    self.arrivals[run.cycle(word + RESULT_LATENCY)].append(last)


@dataclass
class Arm:
    """Expected life of one arm."""

    run: Run
    wait: Wait
    arrival: int
    satisfied: int | None = None
    outcome_cycle: int | None = None
    kind: str = ""
    optional: bool = False
    vector: int = 0
    candidates: list = field(default_factory=list)

    def describe(self):
        wait = self.wait
        head = (
            f"arm {wait.channel} {wait.label} (run {self.run.index}, wait on word {wait.word} "
            f"offset {wait.offset}, mask {wait.mask:#06x}, entries {wait.first}..{wait.last}, "
            f"deadline {wait.deadline})"
        )
        if self.kind == "cancelled":
            return f"{head}: cancelled by STOP"
        if self.kind == "timeout":
            return f"{head}: timeout in cycle of word {wait.deadline + HANDOFF}"
        winners = sorted({str(c[0]) for c in self.candidates})
        return (
            f"{head}: satisfied at word {self.satisfied}, RV {self.vector:#010x}, "
            f"entry {'/'.join(winners)}"
        )


class BranchReference:
    """Outcomes and feedback starts of a plan, from the specification's rules."""

    def __init__(self, plan):
        self.plan = plan
        self.arms = []
        self._build()

    def present_tones(self):
        return (1 << self.plan.n_tones) - 1

    def vector_after(self, run, word):
        """Result vector after a word of a run, START having cleared it."""
        vector = 0
        for tone, records in enumerate(self.plan.run_results[run.index]):
            counted = [r for r in records if not r.aborted and r.word <= word]
            if not counted:
                continue
            latest = max(counted, key=lambda r: r.sample)
            vector |= int(latest.state) << tone
            vector |= int(latest.leak) << (16 + tone)
        return vector

    def satisfying_word(self, run, wait):
        tones = wait.mask & self.present_tones()
        if tones == 0:
            return wait.word
        word = None
        for tone in range(self.plan.n_tones):
            if not tones >> tone & 1:
                continue
            counting = [
                r.word
                for r in self.plan.run_results[run.index][tone]
                if not r.aborted and r.sample >= wait.sample
            ]
            if not counting:
                return None
            first = min(counting)
            word = first if word is None else max(word, first)
        return word

    def entry_versions(self, window):
        """Versions of each entry that are in force somewhere in a cycle window."""
        start, end = window
        versions = [[] for _ in range(TABLE_ENTRIES)]
        tables = [self.plan.table_at(start)]
        tables += [t for c, t in self.plan.tables if start < c <= end]
        for table in tables:
            for index, item in enumerate(table):
                if item not in versions[index]:
                    versions[index].append(item)
        return versions

    def evaluate(self, vector, first, last, versions):
        """Possible winners (index, entry), index None for no match."""
        winners = []
        prefix_can_miss = True
        for index in range(first, last + 1):
            if not prefix_can_miss:
                break
            hits = [v for v in versions[index] if v.matches(vector)]
            misses = [v for v in versions[index] if not v.matches(vector)]
            winners += [(index, v) for v in hits]
            prefix_can_miss = bool(misses)
        if prefix_can_miss:
            winners.append((None, None))
        return winners

    def _build(self):
        plan = self.plan
        busy = {}
        for arrival in sorted(plan.waits):
            for run, wait in plan.waits[arrival]:
                previous = busy.get(wait.channel)
                if previous is not None:
                    assert previous < arrival, (
                        f"plan error: wait on channel {wait.channel} arrives in cycle {arrival} "
                        f"before the outcome of its previous arm in cycle {previous}"
                    )
                arm = self._arm(run, wait, arrival)
                busy[wait.channel] = arm.outcome_cycle if arm.outcome_cycle is not None else arrival
                if arm.kind == "cancelled":
                    busy[wait.channel] = run.cycle(run.stop_word)
                self.arms.append(arm)

    def _arm(self, run, wait, arrival):
        arm = Arm(run, wait, arrival)
        word = self.satisfying_word(run, wait)
        if word is not None and word <= wait.deadline:
            arm.satisfied = word
            outcome_word = word + HANDOFF
            arm.vector = self.vector_after(run, word)
            window = (run.cycle(word) - COMMIT_WORDS, run.cycle(word) + HANDOFF - 1)
            versions = self.entry_versions(window)
            arm.candidates = self.evaluate(arm.vector, wait.first, wait.last, versions)
            arm.kind = "decided"
        else:
            outcome_word = wait.deadline + HANDOFF
            arm.kind = "timeout"
        if outcome_word > run.stop_word:
            arm.kind = "cancelled"
            return arm
        # An outcome registered in the stop cycle itself is left open
        arm.optional = outcome_word == run.stop_word
        arm.outcome_cycle = run.cycle(outcome_word)
        return arm

    def allowed(self):
        """Allowed output signatures by cycle."""
        by_cycle = defaultdict(list)
        for arm in self.arms:
            if arm.outcome_cycle is not None:
                by_cycle[arm.outcome_cycle].append(arm)
        allowed = {}
        for cycle, arms in by_cycle.items():
            choices = []
            for arm in arms:
                options = []
                if arm.kind == "timeout":
                    options.append(("timeout", None, None))
                else:
                    options += [("decided", index, item) for index, item in arm.candidates]
                if arm.optional:
                    options.append(("absent", None, None))
                choices.append(options)
            signatures = set()
            for combination in itertools.product(*choices):
                signatures.add(self._signature(arms, combination))
            allowed[cycle] = signatures
        return allowed, by_cycle

    def _signature(self, arms, combination):
        outcomes = {}
        timeouts = set()
        starts = {}
        collisions = set()
        order = sorted(zip(arms, combination), key=lambda pair: pair[0].wait.channel)
        for arm, (kind, index, item) in order:
            channel = arm.wait.channel
            if kind == "absent":
                continue
            if kind == "timeout":
                outcomes[channel] = (False, True)
                timeouts.add(channel)
                continue
            outcomes[channel] = (index is not None, False)
            if index is None:
                continue
            for target in range(self.plan.n_drive):
                if not item.act_enable >> target & 1:
                    continue
                if target in starts:
                    collisions.add(target)
                else:
                    starts[target] = item.act_wave[target]
        return Signature(
            tuple(sorted(outcomes.items())),
            tuple(sorted(starts.items())),
            tuple(sorted(timeouts)),
            tuple(sorted(collisions)),
        )


@dataclass(frozen=True)
class Signature:
    """Branch outputs in one cycle: outcomes, starts, timeouts and collisions."""

    outcomes: tuple = ()
    starts: tuple = ()
    timeouts: tuple = ()
    collisions: tuple = ()

    def empty(self):
        return not (self.outcomes or self.starts or self.timeouts or self.collisions)

    def describe(self):
        parts = []
        for channel, (taken, timeout) in self.outcomes:
            what = "timeout" if timeout else ("taken" if taken else "not taken")
            parts.append(f"outcome[{channel}] {what}")
        parts += [f"start[{channel}] wave {wave}" for channel, wave in self.starts]
        parts += [f"timeout[{channel}]" for channel in self.timeouts]
        parts += [f"collision[{channel}]" for channel in self.collisions]
        return ", ".join(parts) if parts else "nothing"
