"""Run timeline from CTRL writes."""

from dataclasses import dataclass, field

from .regmap import (CTRL_START, CTRL_STOP, IDLE_WORD, PREROLL, START_TO_PREROLL, STATUS_RUNNING,
                     STATUS_START_HELD, STATUS_STOPPING, STOP_DRAIN, STOP_TO_STOP_CYCLE)


@dataclass
class Run:
    """One run. `first` is the first pre-roll cycle (W = -16) and `w0` the cycle
    in which W reads 0."""

    index: int
    start_accept: int
    first: int
    held: bool = False
    stop_accept: int | None = None
    notes: list = field(default_factory=list)

    @property
    def w0(self):
        return self.first + PREROLL

    @property
    def stop_cycle(self):
        return None if self.stop_accept is None else self.stop_accept + STOP_TO_STOP_CYCLE

    @property
    def stop_word(self):
        """W in the stop cycle, negative for a STOP that lands in the pre-roll."""
        return None if self.stop_accept is None else self.stop_cycle - self.w0

    @property
    def drain_end(self):
        return None if self.stop_accept is None else self.stop_cycle + STOP_DRAIN

    @property
    def idle_from(self):
        return None if self.stop_accept is None else self.drain_end + 1

    def cycle_of_word(self, word):
        return self.w0 + word

    def running(self, cycle):
        """RUNNING: from the first pre-roll cycle to the stop cycle."""
        return cycle >= self.first and (self.stop_cycle is None or cycle <= self.stop_cycle)

    def prerolling(self, cycle):
        return self.running(cycle) and cycle < self.w0

    def converting(self, cycle):
        """Running cycles from W = 0 on, the ones counted against the converter ports."""
        return self.running(cycle) and cycle >= self.w0

    def stopping(self, cycle):
        return self.stop_cycle is not None and self.stop_cycle < cycle <= self.drain_end

    def active(self, cycle):
        return self.running(cycle) or self.stopping(cycle)

    def word_applies(self, word):
        """A command for this word takes effect in this run."""
        return self.stop_word is None or word <= self.stop_word


class Timebase:
    """Incremental run state, fed with CTRL writes in acceptance order."""

    def __init__(self):
        self.runs = []
        self.notes = []

    def ctrl(self, cycle, value):
        """A CTRL write acts on the state of the cycle in which it is accepted."""
        if value & CTRL_STOP:
            run = self.run_at(cycle)
            if run is not None and run.running(cycle) and run.stop_accept is None:
                run.stop_accept = cycle
            else:
                self.notes.append(f"STOP accepted in cycle {cycle} while not running is ignored")
            return
        if not value & CTRL_START:
            return
        if self.runs and self.runs[-1].first > cycle:
            self.notes.append(f"START in cycle {cycle} while a start is pending or held is ignored")
            return
        run = self.run_at(cycle)
        if run is None:
            self.runs.append(Run(len(self.runs), cycle, cycle + START_TO_PREROLL))
        elif run.stop_accept is None:
            self.notes.append(f"START in cycle {cycle} while running is ignored")
        else:
            # A START in the stop cycle itself is taken as held, like one in the drain
            self.runs.append(Run(len(self.runs), cycle, run.idle_from, held=True))

    def run_at(self, cycle):
        """Run that is running (pre-roll included) or draining in this cycle."""
        for run in reversed(self.runs):
            if run.active(cycle):
                return run
        return None

    def state(self, cycle):
        run = self.run_at(cycle)
        if run is None:
            return "idle"
        return "running" if run.running(cycle) else "stopping"

    def word(self, cycle):
        """W as read in this cycle: zero while idle, negative in the pre-roll."""
        run = self.run_at(cycle)
        return 0 if run is None else cycle - run.w0

    def run_for_issue(self, cycle):
        """Run in which a command issued in this cycle takes effect: the running
        one, or the next one while idle or draining."""
        run = self.run_at(cycle)
        if run is not None and run.running(cycle):
            return run
        for run in self.runs:
            if run.first > cycle:
                return run
        return None

    def running_word(self, cycle):
        """W(c) of the issue rules: W while running, -16 while idle or draining."""
        run = self.run_at(cycle)
        return cycle - run.w0 if run is not None and run.running(cycle) else IDLE_WORD

    def status(self, cycle):
        """STATUS as held in this cycle: RUNNING, STOPPING and START_HELD."""
        value = 0
        run = self.run_at(cycle)
        if run is not None:
            value |= STATUS_RUNNING if run.running(cycle) else STATUS_STOPPING
        for held in self.runs:
            if held.held and held.start_accept < cycle < held.first:
                value |= STATUS_START_HELD
        return value

    def next_run_start(self, cycle):
        """First pre-roll cycle of the next run, from which commands are delivered."""
        for run in self.runs:
            if run.first > cycle:
                return run.first
        return None
