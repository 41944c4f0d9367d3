"""Instruction queues: push, issue, lateness, WAIT_BRANCH stall and skip."""

from collections import deque
from dataclasses import dataclass

from . import regmap as rm
from .registers import ModelAmbiguity


@dataclass
class Issue:
    queue: int
    cycle: int
    push_cycle: int
    instr: rm.Instruction
    status: str
    late: bool = False
    sample: int | None = None
    run: object = None
    arm: object = None

    @property
    def word(self):
        return None if self.sample is None else self.sample >> 3

    @property
    def offset(self):
        return None if self.sample is None else self.sample & 7

    def applies(self):
        """The command takes effect: it was accepted and its word is not after the stop word."""
        return (self.status == "command" and self.run is not None
                and self.run.word_applies(self.word))


@dataclass
class Discard:
    queue: int
    cycle: int
    push_cycle: int
    instr: rm.Instruction
    reason: str


class QueueModel:
    """One queue, stepped cycle by cycle from its pushes."""

    def __init__(self, queue, timebase, events, horizon, arm_resolver=None):
        self.queue = queue
        self.drive = queue >= rm.DRIVE_QUEUE_FIRST
        self.legal = rm.DRIVE_OPCODES if self.drive else rm.TONE_OPCODES
        self.timebase = timebase
        self.events = sorted(events, key=lambda event: event[1])
        self.horizon = horizon
        self.arm_resolver = arm_resolver
        self.issues = []
        self.discards = []
        self.refused = []
        self.late_unsure = 0
        self.illegal_unsure = 0
        self.levels = [(-1, 0)]
        self.notes = []
        self._run()

    # Count errors
    @property
    def late(self):
        return sum(1 for issue in self.issues if issue.late)

    @property
    def illegal(self):
        return sum(1 for issue in self.issues if issue.status in ("illegal", "dropped"))

    def commands(self):
        return [issue for issue in self.issues if issue.applies()]

    def level(self, cycle):
        """LEVEL as held in this cycle."""
        value = 0
        for when, level in self.levels:
            if when < cycle:
                value = level
        return value

    # Step the issue process
    def _run(self):
        timebase = self.timebase
        flushes = {run.stop_cycle: run for run in timebase.runs if run.stop_cycle is not None}
        pushes = [event for event in self.events if event[0] == "push"]
        clears = [event for event in self.events if event[0] == "clear"]
        event_cycles = sorted({event[1] for event in pushes}
                              | {event[1] + 1 for event in clears}
                              | set(flushes))
        fifo = deque()
        pending = []
        used = set()
        skip_left = 0
        waiting = None
        push_index = 0
        clear_index = 0
        last_issue = None
        cycle = event_cycles[0] if event_cycles else self.horizon + 1

        while cycle <= self.horizon:
            word_now = timebase.running_word(cycle)
            level_before = len(fifo)

            # Flush every queue at the end of the stop cycle, which issues nothing
            if cycle in flushes:
                stop_run = flushes[cycle]
                kept = deque()
                for push_cycle, instr in fifo:
                    if push_cycle <= stop_run.stop_accept:
                        self.discards.append(Discard(self.queue, cycle, push_cycle, instr, "stop"))
                    else:
                        kept.append((push_cycle, instr))
                fifo = kept
                pending = []
                waiting = None
                skip_left = 0

            # Resume after the branch outcome
            if waiting is not None and waiting.resume_cycle == cycle:
                if waiting.taken:
                    skip_left = waiting.skip
                    while skip_left and fifo:
                        push_cycle, instr = fifo.popleft()
                        self.discards.append(Discard(self.queue, cycle, push_cycle, instr, "skip"))
                        skip_left -= 1
                waiting = None

            # Clear one cycle after the write
            while clear_index < len(clears) and clears[clear_index][1] + 1 <= cycle:
                clear_cycle = clears[clear_index][1]
                if last_issue is not None and last_issue >= clear_cycle:
                    raise ModelAmbiguity(
                        f"queue {self.queue}: CLEAR in cycle {clear_cycle} meets an issue in cycle {last_issue}")
                for push_cycle, instr in fifo:
                    self.discards.append(Discard(self.queue, cycle, push_cycle, instr, "clear"))
                fifo.clear()
                clear_index += 1

            # Take this cycle's push
            while push_index < len(pushes) and pushes[push_index][1] <= cycle:
                _, push_cycle, instr, write = pushes[push_index]
                push_index += 1
                if skip_left:
                    skip_left -= 1
                    self.discards.append(Discard(self.queue, cycle, push_cycle, instr, "skip"))
                elif len(fifo) >= rm.QUEUE_DEPTH:
                    if self._head_ready(fifo, cycle, word_now, pending, waiting) is not None:
                        raise ModelAmbiguity(f"queue {self.queue}: push to a full queue in cycle {cycle}"
                                             " meets an issue")
                    write.resp = rm.RESP_SLVERR
                    self.refused.append((push_cycle, instr))
                else:
                    self._prune(pending, cycle)
                    if len(fifo) + len(pending) >= rm.QUEUE_DEPTH:
                        raise ModelAmbiguity(f"queue {self.queue}: push in cycle {cycle} finds {len(fifo)}"
                                             f" instructions waiting and {len(pending)} pending; whether"
                                             " pending ones fill the queue is not specified")
                    fifo.append((push_cycle, instr))

            # Issue the head
            issued = False
            if cycle not in flushes and waiting is None:
                head = self._head_ready(fifo, cycle, word_now, pending, waiting)
                if head is not None:
                    push_cycle, instr = fifo.popleft()
                    issue = self._issue(cycle, push_cycle, instr, word_now, used)
                    self.issues.append(issue)
                    last_issue = cycle
                    issued = True
                    if issue.status == "command":
                        pending.append(issue)
                        if instr.opcode == rm.OP_WAIT_BRANCH:
                            waiting = self._arm(issue)

            # Record LEVEL, which shows a change from the next cycle on
            if len(fifo) != level_before:
                self.levels.append((cycle, len(fifo)))

            # Jump over quiet stretches
            cycle = self._next_cycle(cycle, issued, fifo, waiting, pending, event_cycles)

    def _released(self, issue, cycle):
        # An issued instruction counts against the limit of nine until the cycle in
        # which it reaches its unit, CMD_LEAD words ahead of its word. Nothing is
        # delivered while idle or draining.
        run = issue.run
        return (run is not None and run.running(cycle)
                and issue.word - rm.CMD_LEAD <= cycle - run.w0)

    def _prune(self, pending, cycle):
        pending[:] = [issue for issue in pending if not self._released(issue, cycle)]

    def _head_ready(self, fifo, cycle, word_now, pending, waiting):
        if not fifo or waiting is not None:
            return None
        push_cycle, instr = fifo[0]
        if cycle < push_cycle + rm.PUSH_TO_ISSUE:
            return None
        if instr.word > word_now + rm.LEAD + rm.AHEAD:
            return None
        self._prune(pending, cycle)
        if len(pending) >= rm.PENDING_LIMIT:
            return None
        return _Head(push_cycle, instr)

    def _issue(self, cycle, push_cycle, instr, word_now, used):
        run = self.timebase.run_for_issue(cycle)
        if instr.opcode not in self.legal:
            return Issue(self.queue, cycle, push_cycle, instr, "illegal", run=run)
        late = instr.word < word_now + rm.LEAD
        sample = (((word_now + rm.LEAD) << 3) | instr.offset) if late else instr.sample
        # WINDOW is limited per sample, every other kind per word
        slot = sample if instr.opcode == rm.OP_WINDOW else sample >> 3
        key = (None if run is None else run.index, instr.opcode, slot)
        if key in used:
            return Issue(self.queue, cycle, push_cycle, instr, "dropped", late, sample, run)
        used.add(key)
        return Issue(self.queue, cycle, push_cycle, instr, "command", late, sample, run)

    def _arm(self, issue):
        if self.arm_resolver is None:
            raise ModelAmbiguity(f"queue {self.queue}: WAIT_BRANCH without a branch model")
        issue.arm = self.arm_resolver(self.queue, issue)
        return issue.arm

    def _next_cycle(self, cycle, issued, fifo, waiting, pending, event_cycles):
        following = cycle + 1
        later = [c for c in event_cycles if c > cycle]
        bound = min(later) if later else self.horizon + 1
        if waiting is not None:
            if waiting.resume_cycle is not None and waiting.resume_cycle > cycle:
                bound = min(bound, waiting.resume_cycle)
            return max(following, bound)
        if not fifo:
            return max(following, bound)
        if issued:
            return following
        push_cycle, instr = fifo[0]
        target = max(following, push_cycle + rm.PUSH_TO_ISSUE)
        run = self.timebase.run_at(following)
        if run is None or not run.running(following):
            # Nothing is delivered while idle or draining, so a full pending list waits for the run
            if instr.word > rm.IDLE_WORD + rm.LEAD + rm.AHEAD or len(pending) >= rm.PENDING_LIMIT:
                start = self.timebase.next_run_start(cycle)
                target = max(target, start if start is not None else self.horizon + 1)
        else:
            target = max(target, run.w0 + instr.word - rm.LEAD - rm.AHEAD)
            if run.stop_cycle is not None and target > run.stop_cycle:
                target = min(target, run.stop_cycle + 1)
        return max(following, min(target, bound))


@dataclass
class _Head:
    push_cycle: int
    instr: rm.Instruction


class RateTracker:
    """Keeps the rate bound over a time-ordered program as it grows.

    `excess` is the largest count less length over the runs of consecutive
    words ending at the last word, and the program is on time while it stays
    at most RATE_RESERVE."""

    def __init__(self):
        self.word = None
        self.excess = -1
        self.base = 0

    def excess_if(self, word, count=1):
        """Excess at `word` after adding `count` instructions there."""
        if self.word is not None and word < self.word:
            raise ValueError("the rate bound applies to instructions in time order")
        if word == self.word:
            return self.excess + count
        before = -1 if self.word is None else max(-1, self.excess - (word - self.word - 1))
        return count - 1 + max(0, before)

    def fits(self, word, count=1):
        return self.excess_if(word, count) <= rm.RATE_RESERVE

    def add(self, word, count=1):
        self.excess = self.excess_if(word, count)
        self.word = word
        return self.excess


def rate_excess(words):
    """Excess after each instruction of a time-ordered list of instruction words."""
    tracker = RateTracker()
    return [tracker.add(word) for word in words]


def first_late(words):
    """Index of the first instruction that the rate bound makes late, or None.

    It is the first one that, with the instructions before it, makes k + 9 in k
    consecutive words ending at its own word."""
    for index, excess in enumerate(rate_excess(words)):
        if excess > rm.RATE_RESERVE:
            return index
    return None
