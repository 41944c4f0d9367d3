"""Branch unit testbench components."""

from collections import Counter, defaultdict
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from pyuvm import (
    ConfigDB,
    uvm_agent,
    uvm_analysis_port,
    uvm_component,
    uvm_driver,
    uvm_env,
    uvm_monitor,
    uvm_sequence,
    uvm_sequence_item,
    uvm_sequencer,
    uvm_subscriber,
    uvm_test,
)

from branch_bench import (
    OUTCOME_W,
    RESET_CYCLES,
    RESULT_W,
    START_W,
    WAIT_W,
    build,
    guarded,
    pack_result,
    pack_table,
    pack_wait,
    read_unsigned,
)
from branch_ref import BranchReference, Signature

CLOCK_NS = 2


class BenchContext:
    """The cycle that the timebase driver has started, shared with the monitor.

    cycle is None in cycles that are not sampled, and -1 in the sampled cycles of reset.
    ticks holds the index of the item that each input driver applied last.
    """

    def __init__(self):
        self.cycle = None
        self.reset = True
        self.ticks = {}


class TimebaseItem(uvm_sequence_item):
    """Reset and timebase inputs of one cycle."""

    def __init__(self, name, cycle, reset, word=0, running=False, start=False, stop=False):
        super().__init__(name)
        self.tick = None
        self.cycle = cycle
        self.reset = reset
        self.word = word
        self.running = running
        self.start = start
        self.stop = stop


class BusItem(uvm_sequence_item):
    """The packed value of one input bus in one cycle, None to hold the last value."""

    def __init__(self, name, value):
        super().__init__(name)
        self.tick = None
        self.value = value


class CycleDriver(uvm_driver):
    """Applies one item per clock cycle, right after the rising edge that starts the cycle."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.context = ConfigDB().get(self, "", "CONTEXT")

    def idle(self):
        raise NotImplementedError

    def apply(self, item):
        raise NotImplementedError

    async def run_phase(self):
        self.idle()
        while True:
            item = await self.seq_item_port.get_next_item()
            await RisingEdge(self.dut.i_clk)
            self.apply(item)
            self.context.ticks[self.get_parent().get_name()] = item.tick
            self.seq_item_port.item_done()


class TimebaseDriver(CycleDriver):
    """Drives i_rst_n, i_word, i_running, i_start and i_stop."""

    def idle(self):
        self.dut.i_rst_n.value = 0
        self._timebase(TimebaseItem("idle", None, True))

    def _timebase(self, item):
        dut = self.dut
        dut.i_word.value = item.word
        dut.i_running.value = int(item.running)
        dut.i_start.value = int(item.start)
        dut.i_stop.value = int(item.stop)

    def apply(self, item):
        self.dut.i_rst_n.value = int(not item.reset)
        self._timebase(item)
        self.context.cycle = item.cycle
        self.context.reset = item.reset


class BusDriver(CycleDriver):
    """Drives one packed input bus, named by the agent."""

    def build_phase(self):
        super().build_phase()
        self.handle = getattr(self.dut, self.get_parent().port)

    def idle(self):
        self.handle.value = 0

    def apply(self, item):
        if item.value is not None:
            self.handle.value = item.value


class InputAgent(uvm_agent):
    """Sequencer and driver of one input interface."""

    driver_class = BusDriver
    port = None

    def build_phase(self):
        super().build_phase()
        self.sequencer = uvm_sequencer.create("sequencer", self)
        self.driver = self.driver_class.create("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


class TimebaseAgent(InputAgent):
    driver_class = TimebaseDriver


class ResultAgent(InputAgent):
    port = "i_result"


class WaitAgent(InputAgent):
    port = "i_wait_cmd"


class TableAgent(InputAgent):
    port = "i_table"


@dataclass
class Observation:
    """The decoded outputs of one sampled cycle."""

    cycle: int
    reset: bool
    signature: Signature


class OutputMonitor(uvm_monitor):
    """Samples o_outcome, o_fb_start, o_timeout and o_collision in every cycle the driver tags."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.context = ConfigDB().get(self, "", "CONTEXT")
        self.n_drive = build()[1]
        self.ap = uvm_analysis_port("ap", self)

    def sample(self, cycle):
        dut = self.dut
        outcome = read_unsigned(dut.o_outcome, "o_outcome", cycle)
        start = read_unsigned(dut.o_fb_start, "o_fb_start", cycle)
        timeout = read_unsigned(dut.o_timeout, "o_timeout", cycle)
        collision = read_unsigned(dut.o_collision, "o_collision", cycle)
        outcomes = {}
        starts = {}
        for channel in range(self.n_drive):
            field = outcome >> (OUTCOME_W * channel) & 0x7
            if field & 0x4:
                outcomes[channel] = (bool(field & 0x2), bool(field & 0x1))
            field = start >> (START_W * channel) & 0xFF
            if field & 0x80:
                offset = field >> 4 & 0x7
                wave = field & 0xF
                starts[channel] = wave if offset == 0 else f"wave {wave} at offset {offset}"
        return Signature(
            tuple(sorted(outcomes.items())),
            tuple(sorted(starts.items())),
            tuple(c for c in range(self.n_drive) if timeout >> c & 1),
            tuple(c for c in range(self.n_drive) if collision >> c & 1),
        )

    async def run_phase(self):
        context = self.context
        last = -1
        while True:
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            cycle = context.cycle
            if cycle is None:
                continue

            # Every input driver must apply one item of the same cycle at every edge
            ticks = set(context.ticks.values())
            assert len(ticks) == 1, f"input drivers out of step in cycle {cycle}: {context.ticks}"
            if cycle >= 0:
                assert cycle == last + 1, f"timebase driver in cycle {cycle} after cycle {last}"
                last = cycle
            self.ap.write(Observation(cycle, context.reset, self.sample(cycle)))


class OutputAgent(uvm_agent):
    """Passive agent of the outcome and feedback start ports."""

    def build_phase(self):
        super().build_phase()
        self.monitor = OutputMonitor.create("monitor", self)


@dataclass
class Prediction:
    plan: object
    reference: BranchReference


class BranchPredictor(uvm_component):
    """Predicts the outputs of a plan with the reference and publishes the prediction."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def predict(self, plan):
        plan.finish()
        reference = BranchReference(plan)
        self.ap.write(Prediction(plan, reference))
        return reference


class BranchScoreboard(uvm_subscriber):
    """Records every output cycle and compares it with the prediction of the plan."""

    def build_phase(self):
        self.expected_export = uvm_subscriber.uvm_AnalysisImp("expected_export", self, self.expect)
        self.prediction = None
        self.observed = {}

    def expect(self, prediction):
        self.prediction = prediction
        self.observed = {}

    def write(self, observation):
        signature = observation.signature
        if observation.reset:
            assert signature.empty(), f"outputs during reset: {signature.describe()}"
            return
        if not signature.empty():
            self.observed[observation.cycle] = signature

    def check(self):
        """Compare the recorded outputs with the reference and print figures."""
        assert self.prediction is not None, "no prediction for the run"
        plan = self.prediction.plan
        reference = self.prediction.reference

        # Match every cycle with outputs, seen or expected
        allowed, arms_by_cycle = reference.allowed()
        problems = []
        for cycle in sorted(set(allowed) | set(self.observed)):
            seen = self.observed.get(cycle, Signature())
            options = allowed.get(cycle, {Signature()})
            if seen in options:
                continue
            word, running, _, _, run = plan.cycles[cycle]
            where = f"cycle {cycle} (run {run}, word {word}, {'running' if running else 'not running'})"
            expected = " | ".join(sorted(o.describe() for o in options))
            problems.append(f"{where}: expected {expected}; seen {seen.describe()}")
            for arm in arms_by_cycle.get(cycle, []):
                problems.append(f"    {arm.describe()}")

        self._figures(plan, reference)
        for line in problems[:40]:
            print(f"{plan.name}: MISMATCH {line}")
        assert not problems, f"{plan.name}: {len(problems)} mismatch lines against the reference"

    def _figures(self, plan, reference):
        kinds = Counter()
        for arm in reference.arms:
            if arm.kind == "decided":
                taken = {index is not None for index, _ in arm.candidates}
                kinds["taken" if taken == {True} else "not taken" if taken == {False} else "either"] += 1
            else:
                kinds[arm.kind] += 1
        starts = sum(len(s.starts) for s in self.observed.values())
        collisions = sum(len(s.collisions) for s in self.observed.values())
        summary = ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items()))
        print(
            f"{plan.name}: {len(reference.arms)} arms ({summary}); seen {starts} feedback starts, "
            f"{collisions} collisions"
        )
        latencies = self.handoff_latencies(plan, reference)
        if latencies:
            spread = sorted(Counter(latencies).items())
            print(f"{plan.name}: hand-off cycle minus satisfying close word, seen {spread}")

    def outcomes_per_arm(self, reference):
        """Seen outcomes on each arm's channel from its arrival to the next wait on that channel."""
        seen = defaultdict(list)
        for cycle, signature in self.observed.items():
            for channel, _ in signature.outcomes:
                seen[channel].append(cycle)
        arms = defaultdict(list)
        for arm in reference.arms:
            arms[arm.wait.channel].append(arm)
        counts = []
        for channel, channel_arms in arms.items():
            channel_arms.sort(key=lambda a: a.arrival)
            ends = [a.arrival for a in channel_arms[1:]] + [None]
            for arm, end in zip(channel_arms, ends):
                hits = [c for c in seen[channel] if c > arm.arrival and (end is None or c <= end)]
                counts.append((arm, len(hits)))
        return counts

    def handoff_latencies(self, plan, reference):
        """Seen distance from the satisfying close word to the outcome, per decided arm."""
        outcome_cycles = defaultdict(list)
        for cycle, signature in self.observed.items():
            for channel, _ in signature.outcomes:
                outcome_cycles[channel].append(cycle)
        latencies = []
        for arm in reference.arms:
            if arm.kind != "decided" or arm.outcome_cycle is None:
                continue
            after = [c for c in outcome_cycles[arm.wait.channel] if c > arm.arrival]
            if after:
                latencies.append(min(after) - arm.run.cycle(arm.satisfied))
        return latencies


class BranchEnv(uvm_env):
    def build_phase(self):
        self.timebase = TimebaseAgent.create("timebase", self)
        self.results = ResultAgent.create("results", self)
        self.waits = WaitAgent.create("waits", self)
        self.table = TableAgent.create("table", self)
        self.outputs = OutputAgent.create("outputs", self)
        self.predictor = BranchPredictor.create("predictor", self)
        self.scoreboard = BranchScoreboard.create("scoreboard", self)

    def connect_phase(self):
        self.outputs.monitor.ap.connect(self.scoreboard.analysis_export)
        self.predictor.ap.connect(self.scoreboard.expected_export)


class LaneSequence(uvm_sequence):
    """Runs a list of items on one agent's sequencer, one item per cycle."""

    def __init__(self, name, items):
        super().__init__(name)
        self.items = items

    async def body(self):
        for tick, item in enumerate(self.items):
            item.tick = tick
            await self.start_item(item)
            await self.finish_item(item)


class BranchSequence(uvm_sequence):
    """A scenario on the branch unit. Its body builds a plan and runs it with run_plan."""

    def __init__(self, name="scenario"):
        super().__init__(name)
        self.env = None
        self.dut = None

    def lanes(self, plan):
        """Items of every input agent, cycle by cycle: reset, the plan, then idle inputs."""
        n_tones, n_drive = build()
        timebase, results, waits, tables = [], [], [], []

        def add(tick, result, wait, table):
            timebase.append(tick)
            results.append(BusItem("result", result))
            waits.append(BusItem("wait", wait))
            tables.append(BusItem("table", table))

        # Hold reset, then release it with idle inputs
        for cycle in range(RESET_CYCLES):
            add(TimebaseItem("reset", -1 if cycle else None, True), 0, 0, None)
        add(TimebaseItem("release", None, False), 0, 0, None)

        # Draw the junk of each cycle in cycle order, results before waits
        previous_table = None
        for cycle in range(len(plan.cycles)):
            word, running, start, stop, _ = plan.cycles[cycle]
            tick = TimebaseItem("timebase", cycle, False, word, running, start, stop)

            # Pack the results that arrive in this cycle
            result = 0
            if plan.junk:
                for slot in range(n_tones):
                    junk = plan.rng.getrandbits(RESULT_W - 1)
                    result |= junk << (RESULT_W * slot)
            for record in plan.arrivals.get(cycle, []):
                slot = record.tone
                result &= ~(((1 << RESULT_W) - 1) << (RESULT_W * slot))
                result |= pack_result(record) << (RESULT_W * slot)

            # Pack the wait commands
            wait = 0
            if plan.junk:
                for channel in range(n_drive):
                    wait |= plan.rng.getrandbits(WAIT_W - 1) << (WAIT_W * channel)
            for _, command in plan.waits.get(cycle, []):
                wait &= ~(((1 << WAIT_W) - 1) << (WAIT_W * command.channel))
                wait |= pack_wait(command) << (WAIT_W * command.channel)

            # Write the live table only when it changes
            table = plan.table_at(cycle)
            packed = pack_table(table) if table is not previous_table else None
            previous_table = table
            add(tick, result, wait, packed)

        add(TimebaseItem("idle", None, False), 0, 0, None)
        return timebase, results, waits, tables

    async def drive(self, plan):
        """Run the items of every agent side by side, so that each driver applies one a cycle."""
        env = self.env
        agents = (env.timebase, env.results, env.waits, env.table)
        tasks = [
            cocotb.start_soon(LaneSequence(f"{agent.get_name()}_lane", items).start(agent.sequencer))
            for agent, items in zip(agents, self.lanes(plan))
        ]
        for task in tasks:
            await task
        print(f"{plan.name}: drove {len(plan.cycles)} cycles, {len(plan.runs)} runs")

    async def run_plan(self, plan, intent=None):
        """Check the test's intent on the prediction, then reset, drive and compare."""
        reference = self.env.predictor.predict(plan)
        if intent is not None:
            intent(reference)
        scoreboard = self.env.scoreboard

        async def body():
            await self.drive(plan)
            scoreboard.check()

        await guarded(self.dut, body(), len(plan.cycles) + 100, plan.name)
        return scoreboard, reference


class BranchTest(uvm_test):
    """Builds the environment, starts the clock and runs the class's `sequence` on it."""

    sequence = None

    def build_phase(self):
        self.context = BenchContext()
        ConfigDB().set(None, "*", "DUT", cocotb.top)
        ConfigDB().set(None, "*", "CONTEXT", self.context)
        self.env = BranchEnv.create("env", self)

    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
        sequence = self.sequence.create("scenario")
        sequence.env = self.env
        sequence.dut = dut
        try:
            await sequence.start()
        finally:
            self.drop_objection()
