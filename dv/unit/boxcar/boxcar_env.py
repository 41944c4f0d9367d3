"""Boxcar testbench components: sequence, driver, monitor, scoreboard and base test."""

import random
from dataclasses import dataclass, field

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from pyuvm import (
    ConfigDB,
    uvm_analysis_port,
    uvm_component,
    uvm_driver,
    uvm_env,
    uvm_sequence,
    uvm_sequence_item,
    uvm_sequencer,
    uvm_subscriber,
    uvm_test,
)

from boxcar_bench import (
    LEN_W,
    PRODUCT_W,
    RESET_CYCLES,
    TAG_W,
    WORD_MASK,
    pack_products,
    pack_window_cmd,
    read_close,
    read_unsigned,
)
from boxcar_ref import OVERLAP_WINDOW, PRODUCT_LATENCY, SAMPLES_PER_WORD, BoxcarReference

CLOCK_NS = 2
JUNK_CMD_W = TAG_W + LEN_W * SAMPLES_PER_WORD


class CycleItem(uvm_sequence_item):
    """Every input of the boxcar for one cycle."""

    def __init__(self, name, cycle, reset, word, running, start, stop, command, prod_i, prod_q):
        super().__init__(name)
        self.cycle = cycle
        self.reset = reset
        self.word = word
        self.running = running
        self.start = start
        self.stop = stop
        self.command = command
        self.prod_i = prod_i
        self.prod_q = prod_q


@dataclass
class Observation:
    """The outputs of the boxcar in one cycle."""

    cycle: int
    reset: bool
    quiet_required: bool
    closes: dict = field(default_factory=dict)
    overlap: int = 0


class PlanSequence(uvm_sequence):
    """Turns a plan into cycle items: the timebase, the window starts and the mixer products."""

    def __init__(self, name, plan):
        super().__init__(name)
        self.plan = plan
        self.junk = random.Random(plan.rng.getrandbits(32))

    def _junk_word(self):
        return pack_products([self.junk.getrandbits(PRODUCT_W) for _ in range(SAMPLES_PER_WORD)])

    def _products(self, word, run):
        """Products of the word PRODUCT_LATENCY behind the timebase, junk outside the run."""
        product_word = word - PRODUCT_LATENCY
        if run is None or product_word < 0 or product_word > run.stop_word:
            return self._junk_word(), self._junk_word()
        first = SAMPLES_PER_WORD * product_word
        last = first + SAMPLES_PER_WORD
        return pack_products(run.prod_i[first:last]), pack_products(run.prod_q[first:last])

    async def body(self):
        cycles = self.plan.schedule()
        for cycle, (word, running, start, stop, command, run) in enumerate(cycles):
            if command is None:
                # Junk lengths and tag behind a zero start field
                packed = self.junk.getrandbits(JUNK_CMD_W)
            else:
                packed = pack_window_cmd(*command)
            prod_i, prod_q = self._products(word, run)
            item = CycleItem(f"cycle_{cycle}", cycle, self.plan.in_reset(cycle), word, running,
                             start, stop, packed, prod_i, prod_q)
            await self.start_item(item)
            await self.finish_item(item)
            if cycle and cycle % 20000 == 0:
                self.logger.info(f"{self.plan.name}: cycle {cycle} of {len(cycles)}")


class BoxcarDriver(uvm_driver):
    """Applies one item per clock cycle, after the rising edge that starts the cycle."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.context = ConfigDB().get(self, "", "CONTEXT")

    def idle_inputs(self):
        dut = self.dut
        dut.i_word.value = 0
        dut.i_running.value = 0
        dut.i_start.value = 0
        dut.i_stop.value = 0
        dut.i_window_cmd.value = 0
        dut.i_prod_i.value = 0
        dut.i_prod_q.value = 0

    async def run_phase(self):
        dut = self.dut
        while True:
            item = await self.seq_item_port.get_next_item()
            await RisingEdge(dut.i_clk)
            self.context.cycle = item.cycle
            self.context.reset = item.reset
            dut.i_rst_n.value = int(not item.reset)
            dut.i_word.value = item.word & WORD_MASK
            dut.i_running.value = int(item.running)
            dut.i_start.value = int(item.start)
            dut.i_stop.value = int(item.stop)
            dut.i_window_cmd.value = item.command
            dut.i_prod_i.value = item.prod_i
            dut.i_prod_q.value = item.prod_q
            self.seq_item_port.item_done()


class BoxcarMonitor(uvm_component):
    """Samples o_close and o_overlap in every cycle that the driver has started."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.context = ConfigDB().get(self, "", "CONTEXT")
        self.ap = uvm_analysis_port("ap", self)

    async def run_phase(self):
        dut = self.dut
        previous_reset = False
        last = -1
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            cycle = self.context.cycle
            if cycle is None:
                continue
            # The driver must start one cycle of the plan at every edge until it is done
            if cycle == last and self.context.finished:
                return
            assert cycle == last + 1, f"driver in cycle {cycle} after cycle {last}"
            last = cycle
            reset = self.context.reset
            observation = Observation(cycle, reset, reset and previous_reset)
            observation.closes = read_close(dut.o_close, cycle)
            observation.overlap = read_unsigned(dut.o_overlap, "o_overlap", cycle)
            previous_reset = reset
            self.ap.write(observation)


class BoxcarScoreboard(uvm_subscriber):
    """Compares every close entry and overlap event with the reference of the plan."""

    def build_phase(self):
        self.plan = ConfigDB().get(self, "", "PLAN")
        self.closes = {}
        self.overlaps = []
        self.problems = []

    def write(self, observation):
        if observation.quiet_required and (observation.closes or observation.overlap):
            self.problems.append(f"cycle {observation.cycle}: outputs during reset")
        if observation.closes:
            self.closes[observation.cycle] = observation.closes
        for _ in range(bin(observation.overlap).count("1")):
            self.overlaps.append(observation.cycle)

    def check_phase(self):
        plan = self.plan
        reference = BoxcarReference(plan.runs)
        problems = list(self.problems)
        for cycle in sorted(set(reference.closes) | set(self.closes)):
            expected = reference.closes.get(cycle, {})
            seen = self.closes.get(cycle, {})
            for offset in sorted(set(expected) | set(seen)):
                want = expected.get(offset)
                got = seen.get(offset)
                where = f"cycle {cycle} offset {offset}"
                if got is None:
                    problems.append(f"{where}: missing {want.describe()}")
                    continue
                if want is None:
                    problems.append(f"{where}: unexpected {got['close'].describe()}")
                    continue
                if got["close"] != want:
                    problems.append(f"{where}: expected {want.describe()}, seen "
                                    f"{got['close'].describe()}")
                if got["word"] != reference.tags[cycle]:
                    problems.append(f"{where}: word tag {got['word']:#x}, expected "
                                    f"{reference.tags[cycle]:#x}")
                if got["offset"] != offset or got["state"] or got["leak"]:
                    problems.append(f"{where}: offset {got['offset']}, state {got['state']}, "
                                    f"leak {got['leak']}")

        # Pair overlap events in order: each within OVERLAP_WINDOW cycles of its start's word
        if len(self.overlaps) != len(reference.overlaps):
            problems.append(f"{len(self.overlaps)} overlap events, expected "
                            f"{len(reference.overlaps)}")
        for want, got in zip(reference.overlaps, self.overlaps):
            if not 0 <= got - want <= OVERLAP_WINDOW:
                problems.append(f"overlap event in cycle {got}, expected in {want} to "
                                f"{want + OVERLAP_WINDOW}")

        seen = sum(len(entries) for entries in self.closes.values())
        busiest = max((len(entries) for entries in reference.closes.values()), default=0)
        self.logger.info(
            f"{plan.name}: {len(plan.runs)} runs, {plan.length} cycles, {reference.windows} "
            f"windows expected ({reference.truncated} truncated, {reference.aborted} aborted), "
            f"{seen} seen, {len(self.overlaps)} overlap events, up to {busiest} closes in one word")
        for line in problems[:40]:
            self.logger.error(f"{plan.name}: MISMATCH {line}")
        assert not problems, f"{plan.name}: {len(problems)} mismatches against the reference"


class BoxcarEnv(uvm_env):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = BoxcarDriver("driver", self)
        self.monitor = BoxcarMonitor("monitor", self)
        self.scoreboard = BoxcarScoreboard("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.monitor.ap.connect(self.scoreboard.analysis_export)


class BenchContext:
    """The cycle that the driver is in, shared with the monitor."""

    def __init__(self):
        self.cycle = None
        self.reset = True
        self.finished = False


class BoxcarTest(uvm_test):
    """Base test: build the plan, check its intent, reset the boxcar and run the plan."""

    def make_plan(self):
        raise NotImplementedError

    def intent(self, plan, reference):
        """Assert on the reference that the plan exercises what the test is about."""

    def build_phase(self):
        self.dut = cocotb.top
        self.plan = self.make_plan()
        self.intent(self.plan, BoxcarReference(self.plan.runs))
        self.context = BenchContext()
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "PLAN", self.plan)
        ConfigDB().set(None, "*", "CONTEXT", self.context)
        self.env = BoxcarEnv("env", self)

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        self.env.driver.idle_inputs()
        for cycle in range(RESET_CYCLES):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if cycle:
                entries = read_close(dut.o_close, -1)
                overlap = read_unsigned(dut.o_overlap, "o_overlap", -1)
                assert not entries and not overlap, f"outputs during reset: {entries} {overlap:#x}"
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    async def watchdog(self, limit):
        for _ in range(limit):
            await RisingEdge(self.dut.i_clk)
        raise AssertionError(f"{self.plan.name}: cycle watchdog expired after {limit} cycles")

    async def run_phase(self):
        self.raise_objection()
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
        watchdog = cocotb.start_soon(self.watchdog(self.plan.length + 100))
        await self.reset()
        await PlanSequence("plan", self.plan).start(self.env.sequencer)
        self.context.finished = True
        # Let the last driven cycle be sampled
        await RisingEdge(self.dut.i_clk)
        await ReadOnly()
        watchdog.cancel()
        self.drop_objection()


test = pyuvm.test
