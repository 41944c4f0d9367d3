"""Sequencer environment: sequences, scoreboard, base sequence and base test."""

from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge, gather, select
from pyuvm import uvm_env, uvm_scoreboard, uvm_sequence, uvm_subscriber

from bench_clock import ClockedTest
from seq_bench import (
    OUTCOME_W,
    RESET_CYCLES,
    BenchClock,
    ControlAgent,
    ControlItem,
    OutcomeAgent,
    OutcomeItem,
    PushAgent,
    PushItem,
    ResetItem,
    build,
)
from seq_ref import TAG_MASK, run_reference

# Cycles the watchdog allows a run beyond its reset and its cycles
WATCHDOG_MARGIN = 100


def expected_payload(command):
    instr = command.instr
    if command.kind == "window":
        return instr.arg & 0xFFFF
    if command.kind == "wait":
        arg = instr.arg
        return (instr.tone_mask & 0xFFFF, arg & 0x3F, (arg >> 8) & 0x3F, (arg >> 16) & 0xFFFF)
    return instr.arg & 0xFFFFFFFF


def compare(name, what, expected, seen):
    want = Counter(expected)
    got = Counter(seen)
    missing = sorted((want - got).elements())
    extra = sorted((got - want).elements())
    assert not missing and not extra, (
        f"{name}: {what} differ; expected but not seen {missing[:6]}"
        f"{' ...' if len(missing) > 6 else ''}; seen but not expected {extra[:6]}"
        f"{' ...' if len(extra) > 6 else ''}")


# Sequences of the agents


class ResetSequence(uvm_sequence):
    async def body(self):
        item = ResetItem()
        await self.start_item(item)
        await self.finish_item(item)


class ScheduleSequence(uvm_sequence):
    """One agent's inputs in every cycle of a run, then quiet inputs in the cycle after."""

    def __init__(self, name, schedule, cycles):
        super().__init__(name)
        self.schedule = schedule
        self.cycles = cycles

    def item(self, cycle):
        raise NotImplementedError

    def quiet_item(self, cycle):
        raise NotImplementedError

    async def body(self):
        for cycle in range(self.cycles):
            item = self.item(cycle)
            await self.start_item(item)
            await self.finish_item(item)
        item = self.quiet_item(self.cycles)
        await self.start_item(item)
        await self.finish_item(item)


class ControlSequence(ScheduleSequence):
    """START and STOP of the schedule."""

    def item(self, cycle):
        return ControlItem(f"cycle_{cycle}", cycle, cycle in self.schedule.starts,
                           cycle in self.schedule.stops)

    def quiet_item(self, cycle):
        return ControlItem("quiet", cycle)


class PushSequence(ScheduleSequence):
    """Pushes of the schedule."""

    def item(self, cycle):
        if cycle in self.schedule.pushes:
            queue, instr = self.schedule.pushes[cycle]
            return PushItem(f"cycle_{cycle}", cycle, queue, instr)
        return PushItem(f"cycle_{cycle}", cycle)

    def quiet_item(self, cycle):
        return PushItem("quiet", cycle, quiet=True)


class OutcomeSequence(ScheduleSequence):
    """Branch outcomes of the schedule."""

    def item(self, cycle):
        outcome = 0
        for channel, (taken, timed_out) in self.schedule.outcomes.get(cycle, {}).items():
            outcome |= (4 | int(taken) << 1 | int(timed_out)) << (OUTCOME_W * channel)
        return OutcomeItem(f"cycle_{cycle}", cycle, outcome)

    def quiet_item(self, cycle):
        return OutcomeItem("quiet", cycle, 0)


# Scoreboard


class TimebaseBoard(uvm_subscriber):
    """Keeps the timebase outputs of every cycle of the run."""

    def build_phase(self):
        self.clear()

    def clear(self):
        self.seen = []

    def write(self, sample):
        assert sample.cycle == len(self.seen), f"timebase sample of cycle {sample.cycle} after {len(self.seen)}"
        self.seen.append(sample.values)


class CommandBoard(uvm_subscriber):
    """Keeps the commands and events of every cycle of the run."""

    def build_phase(self):
        self.clear()

    def clear(self):
        self.commands = []
        self.late = []
        self.illegal = []
        self.cycles = 0

    def write(self, sample):
        assert sample.cycle == self.cycles, f"command sample of cycle {sample.cycle} after {self.cycles}"
        self.cycles += 1
        self.commands += sample.commands
        self.late += sample.late
        self.illegal += sample.illegal


class SequencerScoreboard(uvm_scoreboard):
    """Compares the timebase, every command and every event of a run with the
    reference of the issue rules."""

    def build_phase(self):
        self.timebase = TimebaseBoard("timebase", self)
        self.commands = CommandBoard("commands", self)
        self.n_tones, self.n_drive = build()

    def begin(self, schedule, cycles):
        """Predict the run and empty the boards."""
        self.expected = run_reference(schedule, self.n_tones, self.n_drive, cycles)
        self.cycles = cycles
        self.timebase.clear()
        self.commands.clear()

    def check(self, name):
        tb_ref, queues = self.expected
        cycles = self.cycles
        assert len(self.timebase.seen) == cycles and self.commands.cycles == cycles, (
            f"{name}: {len(self.timebase.seen)} timebase and {self.commands.cycles} command samples "
            f"for {cycles} cycles")
        self._check_timebase(name, tb_ref, self.timebase.seen)
        expected_cmds = []
        expected_late = []
        expected_illegal = []
        for ref in queues:
            for command in ref.commands:
                expected_cmds.append((command.cycle, ref.queue, command.kind,
                                      command.word & TAG_MASK, command.offset,
                                      expected_payload(command)))
            expected_late += [(cycle, ref.queue) for cycle in ref.late_cycles if cycle < cycles]
            expected_illegal += [(cycle, ref.queue) for cycle in ref.illegal_cycles
                                 if cycle < cycles]
        seen = self.commands
        compare(name, "commands", expected_cmds, seen.commands)
        compare(name, "LATE events", expected_late, seen.late)
        compare(name, "ILLEGAL events", expected_illegal, seen.illegal)
        cocotb.top._log.info("%s: %d commands, %d LATE, %d ILLEGAL, all as the reference", name,
                             len(seen.commands), len(seen.late), len(seen.illegal))
        return tb_ref, queues

    def _check_timebase(self, name, tb_ref, seen):
        names = ("word", "running", "start", "preroll", "stop", "stopping", "idle", "start_held")
        errors = []
        for cycle, (ref, got) in enumerate(zip(tb_ref, seen)):
            want = (ref.word, int(ref.running), int(ref.start), int(ref.preroll), int(ref.stop),
                    int(ref.stopping), int(ref.idle), int(ref.start_held))
            for label, a, b in zip(names, want, got):
                if a != b:
                    errors.append(f"cycle {cycle}: {label} expected {a:#x}, seen {b:#x}")
        assert not errors, f"{name}: timebase differs in {len(errors)} places: " + "; ".join(
            errors[:8])


class SequencerEnv(uvm_env):
    def build_phase(self):
        self.control = ControlAgent("control", self)
        self.push = PushAgent("push", self)
        self.outcome = OutcomeAgent("outcome", self)
        self.scoreboard = SequencerScoreboard("scoreboard", self)

    def connect_phase(self):
        self.control.monitors["monitor"].ap.connect(self.scoreboard.timebase.analysis_export)
        self.push.monitors["monitor"].ap.connect(self.scoreboard.commands.analysis_export)


# Base sequence and base test


async def watchdog(clock, limit, name):
    """Fail the test when a run goes past its cycle budget."""
    for _ in range(limit):
        await RisingEdge(clock)
    raise AssertionError(f"{name}: cycle watchdog expired after {limit} cycles")


class SequencerSequence(uvm_sequence):
    """A scenario on the timebase and the sequencer. Its body builds schedules and
    runs each with `run_and_check`."""

    def __init__(self, name="scenario"):
        super().__init__(name)
        self.env = None
        self.dut = cocotb.top
        self.n_tones, self.n_drive = build()
        self.n_queues = self.n_tones + self.n_drive

    async def run_and_check(self, schedule, extra, name):
        return await self.run(schedule, schedule.horizon + extra, name)

    async def run(self, schedule, cycles, name):
        """Reset, drive the schedule for `cycles` cycles, check every output and
        return the reference's timebase and queues."""
        env = self.env
        clock = env.clock
        self.dut._log.info("%s: %d cycles, %d pushes", name, cycles, len(schedule.pushes))

        async def body():
            await ResetSequence("reset").start(env.control.sequencer)
            env.scoreboard.begin(schedule, cycles)
            clock.origin = clock.edge() + 1
            clock.length = cycles
            await gather(ControlSequence("control", schedule, cycles).start(env.control.sequencer),
                         PushSequence("push", schedule, cycles).start(env.push.sequencer),
                         OutcomeSequence("outcome", schedule, cycles).start(env.outcome.sequencer),
                         self.progress(name, cycles))
            return env.scoreboard.check(name)

        limit = RESET_CYCLES + cycles + WATCHDOG_MARGIN
        _, result = await select(body(), watchdog(self.dut.i_clk, limit, name))
        return result

    async def progress(self, name, cycles):
        clock = self.env.clock
        for cycle in range(2000, cycles, 2000):
            await clock.to_cycle(cycle)
            self.dut._log.info("%s: cycle %d", name, cycle)


class SequencerTest(ClockedTest):
    env_class = SequencerEnv
    clock_class = BenchClock
