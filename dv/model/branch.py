"""Branch unit: result vector, arms, table evaluation and feedback starts."""

from dataclasses import dataclass, field

from . import regmap as rm
from .registers import ModelAmbiguity


@dataclass
class ArmOutcome:
    queue: int
    issue: object
    run: object = None
    word: int | None = None
    offset: int | None = None
    tones: tuple = ()
    first: int = 0
    last: int = 0
    timeout: int = 0
    skip: int = 0
    satisfied_word: int | None = None
    resume_cycle: int | None = None
    taken: bool = False
    timed_out: bool = False
    cancelled: bool = False
    entry: int | None = None
    result_vector: int | None = None
    starts: list = field(default_factory=list)
    counted: list = field(default_factory=list)

    @property
    def channel(self):
        return self.queue - rm.DRIVE_QUEUE_FIRST

    @property
    def deadline(self):
        return None if self.word is None else self.word + self.timeout

    def describe(self):
        if self.cancelled:
            what = "cancelled"
        elif self.timed_out:
            what = f"timed out at deadline word {self.deadline}"
        else:
            what = (f"satisfied at word {self.satisfied_word}, "
                    + (f"taken by entry {self.entry}" if self.taken else "not taken"))
        return (f"arm of channel {self.channel} at sample {8 * self.word + self.offset}"
                f" tones {list(self.tones)}: {what}" if self.word is not None else
                f"arm of channel {self.channel}: never armed")


class BranchModel:
    def __init__(self, build, regs, records_by_run):
        self.build = build
        self.regs = regs
        self.records_by_run = records_by_run
        self.arms = []

    def _results(self, run, tone):
        return sorted((r for r in self.records_by_run.get(run.index, {}).get(tone, []) if not r.aborted),
                      key=lambda r: r.close)

    def result_vector(self, run, word):
        """RV after the given word, with None bits where a state is not known."""
        value = 0
        unknown = 0
        for tone in range(self.build.n_tones):
            latest = None
            for record in self._results(run, tone):
                if record.close_word <= word:
                    latest = record
            if latest is None:
                continue
            for bit, flag in ((tone, latest.state), (16 + tone, latest.leak)):
                if flag is None:
                    unknown |= 1 << bit
                elif flag:
                    value |= 1 << bit
        return value, unknown

    def resolve(self, queue, issue):
        instr = issue.instr
        arm = ArmOutcome(queue, issue, run=issue.run, skip=instr.skip)
        self.arms.append(arm)
        if not issue.applies():
            arm.cancelled = True
            return arm
        run = issue.run
        arm.word, arm.offset = issue.word, issue.offset
        arm.tones = tuple(t for t in range(self.build.n_tones) if instr.tone_mask >> t & 1)
        arm.first = instr.arg & 0x3F
        arm.last = (instr.arg >> 8) & 0x3F
        arm.timeout = (instr.arg >> 16) & 0xFFFF
        armed_sample = issue.sample

        closes = []
        for tone in arm.tones:
            counting = [r for r in self._results(run, tone) if r.close >= armed_sample]
            if not counting:
                closes = None
                break
            arm.counted.append(counting[0])
            closes.append(counting[0].close_word)
        if closes is not None:
            satisfied = max(closes) if closes else arm.word
            if satisfied <= arm.deadline:
                arm.satisfied_word = satisfied
        if arm.satisfied_word is None:
            outcome_word = arm.deadline + rm.HANDOFF
            arm.timed_out = True
        else:
            outcome_word = arm.satisfied_word + rm.HANDOFF
        if not run.word_applies(outcome_word):
            arm.cancelled = True
            arm.timed_out = False
            return arm
        arm.resume_cycle = run.cycle_of_word(outcome_word)
        if arm.timed_out:
            return arm
        self._evaluate(arm)
        return arm

    def _evaluate(self, arm):
        run = arm.run
        value, unknown = self.result_vector(run, arm.satisfied_word)
        arm.result_vector = value
        cycle = run.cycle_of_word(arm.satisfied_word)
        winner = None
        for index in range(arm.first, arm.last + 1):
            # A commit accepted by the cycle of the satisfying word is seen, and one
            # accepted within the following 31 cycles may be
            options = self.regs.table[index].candidates(cycle, cycle + rm.TABLE_COMMIT_WORDS - 1)
            matches = []
            for entry in options:
                if not entry.enable:
                    matches.append(False)
                    continue
                if ((value ^ entry.value) & entry.mask & ~unknown) != 0:
                    matches.append(False)
                elif entry.mask & unknown:
                    raise ModelAmbiguity(
                        f"{arm.describe()}: entry {index} depends on a result whose state is not known")
                else:
                    matches.append(True)
            if any(matches) and not all(matches):
                raise ModelAmbiguity(f"{arm.describe()}: entry {index} is committed within"
                                     f" {rm.TABLE_COMMIT_WORDS} words of the evaluation")
            if all(matches):
                actions = {self._action(entry) for entry in options}
                if len(actions) > 1:
                    raise ModelAmbiguity(f"{arm.describe()}: entry {index} action changes within"
                                         f" {rm.TABLE_COMMIT_WORDS} words of the evaluation")
                winner = (index, options[0])
                break
        if winner is None:
            return
        arm.taken = True
        arm.entry, entry = winner
        start_word = arm.satisfied_word + rm.FEEDBACK_LATENCY
        for channel in range(self.build.n_drive):
            if entry.act_enable >> channel & 1:
                arm.starts.append((channel, entry.act_wave[channel], start_word))

    def _action(self, entry):
        return tuple((c, entry.act_wave[c]) for c in range(self.build.n_drive) if entry.act_enable >> c & 1)
