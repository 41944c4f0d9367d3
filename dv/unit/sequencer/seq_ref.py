"""Timebase and queue issue reference, from the interface specification's rules."""

from collections import deque
from dataclasses import dataclass, field

LEAD = 16
AHEAD = 8
CMD_LEAD = LEAD - 1
PENDING_LIMIT = AHEAD + 1
STOP_DRAIN = 64
WORD_BITS = 61
WORD_MASK = (1 << WORD_BITS) - 1
TAG_BITS = 24
TAG_MASK = (1 << TAG_BITS) - 1

# A push given to the sequencer in cycle P is the PUSH3 write accepted in cycle P - 1,
# and the specification lets it issue from the fourth cycle after that write.
PUSH_TO_ISSUE = 3

OP_PLAY = 0x01
OP_WINDOW = 0x02
OP_SET_FREQ = 0x03
OP_SET_PHASE = 0x04
OP_WAIT_BRANCH = 0x05

TONE_OPCODES = {OP_WINDOW: "window", OP_SET_FREQ: "freq", OP_SET_PHASE: "phase"}
DRIVE_OPCODES = {OP_PLAY: "play", OP_SET_FREQ: "freq", OP_SET_PHASE: "phase",
                 OP_WAIT_BRANCH: "wait"}


@dataclass
class Instr:
    sample: int
    opcode: int
    arg: int = 0
    skip: int = 0
    tone_mask: int = 0
    name: str = ""

    @property
    def word(self):
        return self.sample >> 3

    @property
    def offset(self):
        return self.sample & 7

    def pack(self):
        return ((self.arg & 0xFFFFFFFF) << 96 | (self.tone_mask & 0xFFFF) << 80
                | (self.skip & 0xFF) << 72 | (self.opcode & 0xFF) << 64
                | (self.sample & ((1 << 64) - 1)))


@dataclass
class Schedule:
    """Inputs by cycle: pushes, START and STOP pulses, outcomes."""

    pushes: dict = field(default_factory=dict)
    starts: set = field(default_factory=set)
    stops: set = field(default_factory=set)
    outcomes: dict = field(default_factory=dict)
    horizon: int = 0

    def push(self, cycle, queue, instr):
        assert cycle not in self.pushes, f"two pushes in cycle {cycle}"
        assert cycle - 1 not in self.pushes and cycle + 1 not in self.pushes, \
            f"pushes in consecutive cycles at {cycle}"
        self.pushes[cycle] = (queue, instr)
        self.horizon = max(self.horizon, cycle)

    def push_program(self, cycle, queue, instrs, spacing=8):
        for instr in instrs:
            while cycle in self.pushes or cycle - 1 in self.pushes or cycle + 1 in self.pushes:
                cycle += 1
            self.push(cycle, queue, instr)
            cycle += spacing
        return cycle

    def start(self, cycle):
        self.starts.add(cycle)
        self.horizon = max(self.horizon, cycle)

    def stop(self, cycle):
        self.stops.add(cycle)
        self.horizon = max(self.horizon, cycle)

    def outcome(self, cycle, channel, taken, timeout=False):
        self.outcomes.setdefault(cycle, {})[channel] = (taken, timeout)
        self.horizon = max(self.horizon, cycle)


@dataclass
class TimebaseCycle:
    word: int
    running: bool
    start: bool
    preroll: bool
    stop: bool
    stopping: bool
    idle: bool
    start_held: bool

    @property
    def signed_word(self):
        return self.word - (1 << WORD_BITS) if self.word >> (WORD_BITS - 1) else self.word


def timebase(schedule, cycles):
    """Timebase outputs in cycles 0 to cycles - 1, cycle 0 being the first out of reset."""
    out = []
    state = "idle"
    word = 0
    drain = 0
    held = False
    start_pulse = False
    preroll = 0
    for cycle in range(cycles):
        out.append(TimebaseCycle(
            word=word & WORD_MASK, running=state in ("run", "stop"), start=start_pulse,
            preroll=state in ("run", "stop") and preroll > 0, stop=state == "stop",
            stopping=state == "drain", idle=state == "idle", start_held=held))
        start_in = cycle in schedule.starts
        stop_in = cycle in schedule.stops
        start_pulse = False
        if state == "idle":
            word = 0
            if start_in:
                state, word, preroll, start_pulse = "run", -LEAD, LEAD, True
        elif state == "run":
            word += 1
            preroll = max(preroll - 1, 0)
            if stop_in:
                state = "stop"
        elif state == "stop":
            word += 1
            preroll = 0
            state, drain = "drain", 0
            held = held or start_in
        else:
            word += 1
            held = held or start_in
            if drain == STOP_DRAIN - 1:
                if held:
                    state, word, preroll, start_pulse = "run", -LEAD, LEAD, True
                else:
                    state, word = "idle", 0
                held = False
            else:
                drain += 1
    return out


@dataclass
class Issue:
    queue: int
    cycle: int
    instr: Instr
    kind: str
    late: bool
    target: int | None
    dropped: bool
    illegal: bool


@dataclass
class Command:
    cycle: int
    queue: int
    kind: str
    word: int
    offset: int
    instr: Instr


class QueueReference:
    """One queue stepped cycle by cycle under the issue rules."""

    def __init__(self, queue, n_tones):
        self.queue = queue
        self.drive = queue >= n_tones
        self.legal = DRIVE_OPCODES if self.drive else TONE_OPCODES
        self.fifo = deque()
        self.pending = []
        self.waiting = False
        self.skip = 0
        self.skip_debt = 0
        self.issues = []
        self.commands = []
        self.late_cycles = []
        self.illegal_cycles = []

    def push(self, cycle, instr):
        if self.skip_debt:
            self.skip_debt -= 1
            return
        self.fifo.append((cycle, instr))

    def step(self, cycle, tb, outcome):
        running = tb.running and not tb.stop
        view = tb.signed_word if running else -LEAD

        # Deliver the commands of word W + CMD_LEAD, never in the stop cycle
        if running:
            due = [entry for entry in self.pending if entry[0] - CMD_LEAD == view]
            for target, kind, instr in due:
                self.commands.append(Command(cycle, self.queue, kind, target, instr.offset, instr))
            self.pending = [entry for entry in self.pending if entry[0] - CMD_LEAD > view]

        # Resume on the outcome, discarding the skipped instructions
        if outcome is not None:
            assert self.waiting, f"queue {self.queue}: outcome in cycle {cycle} without a wait"
            self.waiting = False
            taken, timed_out = outcome
            if taken and not timed_out:
                count = self.skip
                while count and self.fifo:
                    self.fifo.popleft()
                    count -= 1
                self.skip_debt = count

        if tb.stop:
            return

        # Issue the oldest instruction
        if self.waiting or not self.fifo:
            return
        push_cycle, instr = self.fifo[0]
        if cycle < push_cycle + PUSH_TO_ISSUE:
            return
        if instr.word > view + LEAD + AHEAD:
            return
        if len(self.pending) >= PENDING_LIMIT:
            return
        self.fifo.popleft()
        kind = self.legal.get(instr.opcode)
        if kind is None:
            self.issues.append(Issue(self.queue, cycle, instr, None, False, None, False, True))
            self.illegal_cycles.append(cycle + 1)
            return
        late = instr.word < view + LEAD
        target = view + LEAD if late else instr.word
        dropped = any(entry[0] == target and entry[1] == kind
                      and (kind != "window" or entry[2].offset == instr.offset)
                      for entry in self.pending)
        self.issues.append(Issue(self.queue, cycle, instr, kind, late, target, dropped, dropped))
        if late:
            self.late_cycles.append(cycle + 1)
        if dropped:
            self.illegal_cycles.append(cycle + 1)
            return
        self.pending.append((target, kind, instr))
        if kind == "wait":
            self.waiting = True
            self.skip = instr.skip

    def flush(self, stop_cycle):
        """Flush at the end of the stop cycle, keeping pushes given after it."""
        self.fifo = deque(item for item in self.fifo if item[0] > stop_cycle)
        self.pending = []
        self.waiting = False
        self.skip = 0
        self.skip_debt = 0


def run_reference(schedule, n_tones, n_drive, cycles):
    """Timebase outputs and every queue's issues, commands and events."""
    tb = timebase(schedule, cycles)
    queues = [QueueReference(q, n_tones) for q in range(n_tones + n_drive)]
    for cycle in range(cycles):
        if cycle in schedule.pushes:
            queue, instr = schedule.pushes[cycle]
            queues[queue].push(cycle, instr)
        outcomes = schedule.outcomes.get(cycle, {})
        for ref in queues:
            channel = ref.queue - n_tones
            ref.step(cycle, tb[cycle], outcomes.get(channel) if ref.drive else None)
        if tb[cycle].stop:
            for ref in queues:
                ref.flush(cycle)
    return tb, queues


def bound_first_late(words):
    """Index of the first instruction that the rate bound names late, or None.

    words lists the instruction words in queue order, in time order from word 0 on.
    """
    for index, word in enumerate(words):
        for first in range(0, word + 1):
            count = sum(1 for w in words[:index + 1] if first <= w <= word)
            if count > (word - first + 1) + AHEAD:
                return index
    return None
