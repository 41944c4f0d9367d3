"""Shared readout bench components."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge
from pyuvm import (
    ConfigDB,
    uvm_analysis_port,
    uvm_component,
    uvm_driver,
    uvm_env,
    uvm_sequence,
    uvm_sequence_item,
    uvm_sequencer,
    uvm_test,
)


class BenchContext:
    """The test's name and the item in force, shared by the driver and the monitor."""

    def __init__(self):
        self.name = ""
        self.item = None


class CycleItem(uvm_sequence_item):
    """Inputs of one cycle. The last item of a stretch carries the event that its checks set."""

    kind = "cycle"
    spans = False
    observe = True

    def __init__(self, name, last=False):
        super().__init__(name)
        self.last = last
        self.done = Event() if last else None


class ResetItem(uvm_sequence_item):
    """Reset held over a number of rising edges. Nothing is sampled in it."""

    kind = "reset"
    spans = True
    observe = False
    last = False
    done = None

    def __init__(self, name, cycles):
        super().__init__(name)
        self.cycles = cycles


class CycleSequence(uvm_sequence):
    """Base of the scenarios: items go to the driver one cycle at a time."""

    def __init__(self, name="scenario"):
        super().__init__(name)
        self.env = None
        self.dut = None
        self.count = 0

    @property
    def board(self):
        return self.env.scoreboard

    def begin(self, name):
        """Name the test in every message of the environment."""
        self.env.context.name = name

    async def send(self, item):
        await self.start_item(item)
        await self.finish_item(item)
        self.count += 1


class CycleMonitor(uvm_component):
    """Samples the outputs at the end of every cycle that the driver starts.

    The driver must start one item at every rising edge, except while a reset item is held
    and after the last item of a stretch, where the sequence waits for its checks.
    """

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.context = ConfigDB().get(self, "", "CONTEXT")
        self.ap = uvm_analysis_port("ap", self)

    def sample(self, item):
        raise NotImplementedError

    def unsampled(self, item):
        raise NotImplementedError

    async def run_phase(self):
        dut = self.dut
        previous = None
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            item = self.context.item
            if item is None:
                continue
            if item is previous:
                if item.spans or item.done is not None:
                    continue
                raise AssertionError(
                    f"{self.context.name}: no input driven in the cycle after {item.get_name()}"
                )
            previous = item
            self.ap.write(self.sample(item) if item.observe else self.unsampled(item))


class CycleDriver(uvm_driver):
    """Applies one item per clock cycle, after the rising edge that starts the cycle."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.context = ConfigDB().get(self, "", "CONTEXT")

    async def reset(self, item):
        raise NotImplementedError

    def apply(self, item):
        raise NotImplementedError

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            if item.kind == "reset":
                await self.reset(item)
            else:
                await RisingEdge(self.dut.i_clk)
                self.apply(item)
                self.context.item = item
            self.seq_item_port.item_done()


class CycleEnv(uvm_env):
    """One driver on a sequencer, and a monitor that feeds the predictor and the scoreboard."""

    driver_class = None
    monitor_class = None
    predictor_class = None
    scoreboard_class = None

    def build_phase(self):
        self.context = ConfigDB().get(self, "", "CONTEXT")
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = self.driver_class("driver", self)
        self.monitor = self.monitor_class("monitor", self)
        self.predictor = self.predictor_class("predictor", self)
        self.scoreboard = self.scoreboard_class("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.monitor.ap.connect(self.predictor.analysis_export)
        self.monitor.ap.connect(self.scoreboard.analysis_export)
        self.predictor.ap.connect(self.scoreboard.expected_export)


class CycleTest(uvm_test):
    """Builds the environment, starts the clock and runs the class's `sequence` on it."""

    env_class = None
    sequence = None

    def build_phase(self):
        self.dut = cocotb.top
        self.context = BenchContext()
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "CONTEXT", self.context)
        self.env = self.env_class("env", self)

    async def run_phase(self):
        self.raise_objection()
        cocotb.start_soon(Clock(self.dut.i_clk, 2, unit="ns").start())
        sequence = self.sequence("scenario")
        sequence.env = self.env
        sequence.dut = self.dut
        try:
            await sequence.start(self.env.sequencer)
        finally:
            self.drop_objection()
