"""Sequencer agents: items, drivers and monitors of the timebase and sequencer ports."""

import os

from cocotb.triggers import ReadOnly, RisingEdge
from pyuvm import (
    ConfigDB,
    uvm_agent,
    uvm_analysis_port,
    uvm_driver,
    uvm_monitor,
    uvm_sequence_item,
    uvm_sequencer,
    uvm_transaction,
)

from bench_clock import EdgeClock

RESET_CYCLES = 4
CLOCK_NS = 2
CMD_W = 60
WAIT_W = 72
WINDOW_W = 160
OUTCOME_W = 3


def build():
    """Tone and channel counts of the build, given by the manifest."""
    return int(os.environ.get("SEQ_TONES", "4")), int(os.environ.get("SEQ_DRIVE", "4"))


def read(handle, what, cycle):
    value = handle.value
    try:
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
    except ValueError as error:
        raise AssertionError(f"unknown bits on {what} in cycle {cycle}: {error}") from error


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def decode_cmd(value):
    """valid, word tag, offset, argument of an etq_cmd_t."""
    return field(value, 59, 1), field(value, 35, 24), field(value, 32, 3), field(value, 0, 32)


def decode_wait(value):
    return (field(value, 71, 1), field(value, 47, 24), field(value, 44, 3),
            (field(value, 28, 16), field(value, 22, 6), field(value, 16, 6), field(value, 0, 16)))


def decode_window(value):
    """start bits, word tag and lengths minus one of an etq_window_cmd_t."""
    return (field(value, 152, 8), field(value, 128, 24),
            [field(value, 16 * offset, 16) for offset in range(8)])


class BenchClock(EdgeClock):
    """Edge-numbered clock of the sequencer bench. Cycle k of a run is driven right
    after edge origin + k and sampled before the next edge."""

    def __init__(self, dut):
        super().__init__(dut, CLOCK_NS)
        self.length = 0

    def cycle(self):
        """Cycle of the run in progress at the latest edge, or None outside every run."""
        if self.origin is None:
            return None
        cycle = self.edge() - self.origin
        return cycle if 0 <= cycle < self.length else None

    async def to_cycle(self, cycle):
        """Wait for the edge of cycle `cycle` of the run. Fails when that edge has passed."""
        while self.edge() < self.origin + cycle:
            await RisingEdge(self.dut.i_clk)
        if self.edge() != self.origin + cycle:
            raise AssertionError(f"driver out of step: cycle {cycle} due, now at edge "
                                 f"{self.edge() - self.origin} of the run")


# Items


class ResetItem(uvm_sequence_item):
    """Hold i_rst_n low, with START and STOP low, for RESET_CYCLES edges."""

    def __init__(self, name="reset"):
        super().__init__(name)


class ControlItem(uvm_sequence_item):
    """START and STOP pulses of one cycle, out of reset."""

    def __init__(self, name, cycle, start=False, stop=False):
        super().__init__(name)
        self.cycle = cycle
        self.start = start
        self.stop = stop


class PushItem(uvm_sequence_item):
    """The push port in one cycle. Without a push only valid is lowered, and the
    queue and instruction fields keep their last values, unless `quiet` clears them."""

    def __init__(self, name, cycle, queue=None, instr=None, quiet=False):
        super().__init__(name)
        self.cycle = cycle
        self.queue = queue
        self.instr = instr
        self.quiet = quiet


class OutcomeItem(uvm_sequence_item):
    """Branch outcomes of every drive channel in one cycle, packed as etq_outcome_t."""

    def __init__(self, name, cycle, outcome):
        super().__init__(name)
        self.cycle = cycle
        self.outcome = outcome


# Transactions published by the monitors


class TimebaseSample(uvm_transaction):
    """The timebase outputs in one cycle of a run."""

    def __init__(self, cycle, values):
        super().__init__("timebase")
        self.cycle = cycle
        # word, running, start, preroll, stop, stopping, idle, start_held
        self.values = values


class CommandSample(uvm_transaction):
    """Commands on every bus and the LATE and ILLEGAL events in one cycle of a run."""

    def __init__(self, cycle, commands, late, illegal):
        super().__init__("commands")
        self.cycle = cycle
        self.commands = commands
        self.late = late
        self.illegal = illegal


# Drivers


class ControlDriver(uvm_driver):
    """Drives reset and the START and STOP pulses of the timebase."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")

    def quiet(self):
        self.dut.i_start.value = 0
        self.dut.i_stop.value = 0

    async def run_phase(self):
        self.dut.i_rst_n.value = 0
        self.quiet()
        while True:
            item = await self.seq_item_port.get_next_item()
            if isinstance(item, ResetItem):
                self.dut.i_rst_n.value = 0
                self.quiet()
                for _ in range(RESET_CYCLES):
                    await RisingEdge(self.dut.i_clk)
            else:
                await self.clock.to_cycle(item.cycle)
                self.dut.i_rst_n.value = 1
                self.dut.i_start.value = int(item.start)
                self.dut.i_stop.value = int(item.stop)
            self.seq_item_port.item_done()


class PushDriver(uvm_driver):
    """Drives the push port as the register file does on a PUSH3 write."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")

    def quiet(self):
        dut = self.dut
        dut.i_push_valid.value = 0
        dut.i_push_queue.value = 0
        dut.i_push_instr.value = 0
        dut.i_clear.value = 0

    async def run_phase(self):
        self.quiet()
        while True:
            item = await self.seq_item_port.get_next_item()
            await self.clock.to_cycle(item.cycle)
            if item.quiet:
                self.quiet()
            elif item.instr is None:
                self.dut.i_push_valid.value = 0
            else:
                self.dut.i_push_valid.value = 1
                self.dut.i_push_queue.value = item.queue
                self.dut.i_push_instr.value = item.instr.pack()
            self.seq_item_port.item_done()


class OutcomeDriver(uvm_driver):
    """Drives the branch outcomes as the branch unit does."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")

    async def run_phase(self):
        self.dut.i_outcome.value = 0
        while True:
            item = await self.seq_item_port.get_next_item()
            await self.clock.to_cycle(item.cycle)
            self.dut.i_outcome.value = item.outcome
            self.seq_item_port.item_done()


# Monitors


class TimebaseMonitor(uvm_monitor):
    """Publishes the timebase outputs in every cycle of a run."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")
        self.ap = uvm_analysis_port("ap", self)

    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            cycle = self.clock.cycle()
            if cycle is None:
                continue
            self.ap.write(TimebaseSample(cycle, (
                read(dut.o_word, "o_word", cycle), read(dut.o_running, "o_running", cycle),
                read(dut.o_start, "o_start", cycle), read(dut.o_preroll, "o_preroll", cycle),
                read(dut.o_stop, "o_stop", cycle), read(dut.o_stopping, "o_stopping", cycle),
                read(dut.o_idle, "o_idle", cycle), read(dut.o_start_held, "o_start_held", cycle))))


class CommandMonitor(uvm_monitor):
    """Decodes every valid command on the window, tone, drive and wait buses, and
    the LATE and ILLEGAL events, in every cycle of a run."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")
        self.ap = uvm_analysis_port("ap", self)
        self.n_tones, self.n_drive = build()
        self.n_queues = self.n_tones + self.n_drive

    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            cycle = self.clock.cycle()
            if cycle is None:
                continue
            commands = self.sample_commands(cycle)
            late = read(dut.o_late, "o_late", cycle)
            illegal = read(dut.o_illegal, "o_illegal", cycle)
            self.ap.write(CommandSample(
                cycle, commands,
                [(cycle, q) for q in range(self.n_queues) if late >> q & 1],
                [(cycle, q) for q in range(self.n_queues) if illegal >> q & 1]))

    def sample_commands(self, cycle):
        dut = self.dut
        seen = []
        windows = read(dut.o_window_cmd, "o_window_cmd", cycle)
        buses = [("freq", dut.o_tone_freq_cmd, 0, self.n_tones),
                 ("phase", dut.o_tone_phase_cmd, 0, self.n_tones),
                 ("play", dut.o_play_cmd, self.n_tones, self.n_drive),
                 ("freq", dut.o_drive_freq_cmd, self.n_tones, self.n_drive),
                 ("phase", dut.o_drive_phase_cmd, self.n_tones, self.n_drive)]
        for tone in range(self.n_tones):
            starts, word, lengths = decode_window(field(windows, WINDOW_W * tone, WINDOW_W))
            for offset in range(8):
                if starts >> offset & 1:
                    seen.append((cycle, tone, "window", word, offset, lengths[offset]))
        for kind, handle, first, count in buses:
            value = read(handle, kind, cycle)
            for index in range(count):
                valid, word, offset, arg = decode_cmd(field(value, CMD_W * index, CMD_W))
                if valid:
                    seen.append((cycle, first + index, kind, word, offset, arg))
        waits = read(dut.o_wait_cmd, "o_wait_cmd", cycle)
        for channel in range(self.n_drive):
            valid, word, offset, payload = decode_wait(field(waits, WAIT_W * channel, WAIT_W))
            if valid:
                seen.append((cycle, self.n_tones + channel, "wait", word, offset, payload))
        return seen


# Agents


class ActiveAgent(uvm_agent):
    """A sequencer and the class's driver, and the class's monitors if any."""

    driver_type = None
    monitor_types = {}

    def build_phase(self):
        super().build_phase()
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = self.driver_type("driver", self)
        self.monitors = {name: kind(name, self) for name, kind in self.monitor_types.items()}

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


class ControlAgent(ActiveAgent):
    """Reset and the timebase's START and STOP, with the monitor of its outputs."""

    driver_type = ControlDriver
    monitor_types = {"monitor": TimebaseMonitor}


class PushAgent(ActiveAgent):
    """The push port of the queues, with the monitor of what they issue."""

    driver_type = PushDriver
    monitor_types = {"monitor": CommandMonitor}


class OutcomeAgent(ActiveAgent):
    """The branch outcomes."""

    driver_type = OutcomeDriver
