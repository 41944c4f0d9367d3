"""Top-level testbench environment for etq_top."""

import json
import warnings

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, RisingEdge
from pyuvm import uvm_build_phase, uvm_connect_phase, uvm_env, uvm_monitor, uvm_run_phase

from model import regmap as rm
from model.stimulus import AdcStimulus
from predictor import ModelPredictor
from scoreboard import (AdcBoard, BranchBoard, Checker, DacBoard, ResultBoard, check_counters, check_irq_trace,
                        check_read_responses, check_read_values, check_write_responses)
from tb.axil import HANDSHAKE_LIMIT, IN_FLIGHT, AxilAgent, RegItem, send  # noqa: F401
from tb.common import CycleClock, WatchdogExpired, value_of, with_watchdog  # noqa: F401
from tb.converters import AdcAgent, DacAgent
from tb.stream import ResultAgent

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext.axi")

CLOCK_NS = 2
RESET_CYCLES = 16
_int = value_of


class Epoch:
    """What the testbench saw between two resets, kept when a reset ends it."""

    def __init__(self, env, last_cycle):
        self.first_cycle = env.epoch_first
        self.last_cycle = last_cycle
        self.writes = env.writes
        self.write_resps = env.write_resps
        self.reads = env.reads
        self.dac_stall = env.dac_stall
        self.frames = []


class ControlMonitor(uvm_monitor):
    """Follows i_rst_n and o_irq, and checks the port rules of reset: every ready
    and valid low in reset, ADC tready and DAC tvalid high out of it."""

    def bind(self, dut, build, errors):
        self.dut = dut
        self.build = build
        self.errors = errors
        self.reset_cycles = set()
        self.reset_start = None
        self.reset_release = None
        self.epoch_first = None
        self.irq = []
        self.reset_pin = dut.i_rst_n
        self.irq_pin = dut.o_irq
        self.quiet_in_reset = [(name, getattr(dut, name)) for name in (
            "o_s_axil_awready", "o_s_axil_wready", "o_s_axil_bvalid", "o_s_axil_arready", "o_s_axil_rvalid",
            "o_adc_tready", "o_dac_tvalid", "o_res_tvalid", "o_irq", "o_dac_tdata")]
        self.adc_ready_pin = dut.o_adc_tready
        self.dac_valid_pin = dut.o_dac_tvalid
        self.adc_ready_all = (1 << build.n_lines) - 1
        self.dac_valid_all = (1 << build.n_drive) - 1

    def sample_reset(self, cycle):
        reset_n = value_of(self.reset_pin)
        if reset_n == 0:
            if cycle - 1 not in self.reset_cycles:
                self.reset_start = cycle
                if self.epoch_first is None:
                    self.epoch_first = cycle + 1
            self.reset_cycles.add(cycle)
            self.reset_release = None
        elif reset_n == 1 and self.reset_release is None and self.reset_cycles:
            self.reset_release = cycle

    def sample_irq(self, cycle):
        self.irq.append(value_of(self.irq_pin))

    def check_rules(self, cycle):
        # Outputs in cycle k follow the reset sampled by edge k-1
        if cycle - 1 in self.reset_cycles:
            for name, pin in self.quiet_in_reset:
                if value_of(pin) != 0:
                    self.errors.append(f"cycle {cycle}: {name} is not low in reset")
        if self.reset_release is not None and cycle > self.reset_release:
            if value_of(self.adc_ready_pin) != self.adc_ready_all:
                self.errors.append(f"cycle {cycle}: o_adc_tready is not high out of reset")
            if value_of(self.dac_valid_pin) != self.dac_valid_all:
                self.errors.append(f"cycle {cycle}: o_dac_tvalid is not high out of reset")


class EtqEnv(uvm_env):
    """Agents on every port of etq_top, the model as predictor and the scoreboards.

    Set `dut`, `build` and `log` before the build phase."""

    def build_phase(self):
        self.axil = AxilAgent("axil", self)
        self.adc = AdcAgent("adc", self)
        self.dac = DacAgent("dac", self)
        self.results = ResultAgent("results", self)
        self.control = ControlMonitor("control", self)
        self.predictor = ModelPredictor("predictor", self)
        self.result_board = ResultBoard("result_board", self)
        self.dac_board = DacBoard("dac_board", self)
        self.branch_board = BranchBoard("branch_board", self)
        self.adc_board = AdcBoard("adc_board", self)
        self.clock = CycleClock(self.dut.i_clk, CLOCK_NS)
        self.protocol_errors = []
        self.started = Event()

    def connect_phase(self):
        dut = self.dut
        build = self.build
        self.axil.monitor.ap.connect(self.predictor.analysis_export)
        self.results.monitor.ap.connect(self.result_board.analysis_export)
        self.dac.monitor.ap.connect(self.dac_board.analysis_export)
        self.dac.monitor.ap.connect(self.branch_board.analysis_export)
        self.adc.monitor.ap.connect(self.adc_board.analysis_export)
        self.axil.bind(dut, self.clock)
        self.results.bind(dut, build.n_tones, self.protocol_errors, lambda: self.control.reset_release)
        self.control.bind(dut, build, self.protocol_errors)
        self.adc.bind(dut, build.n_lines, AdcStimulus(build.n_lines), lambda: self.predictor.timebase)
        self.dac.bind(dut, build.n_drive)
        self.predictor.log = self.log
        self.branch_board.n_drive = build.n_drive
        self.adc_board.n_lines = build.n_lines

    async def run_phase(self):
        # Sample every port from one loop in a fixed order, so the ADC driver
        # already knows of a START accepted by the same edge
        await self.started.wait()
        edge = RisingEdge(self.dut.i_clk)
        tick = self.clock.tick
        control = self.control
        axil = self.axil.monitor
        dac = self.dac.monitor
        results = self.results.monitor
        adc = self.adc.monitor
        adc_driver = self.adc.driver
        dac_driver = self.dac.driver
        while True:
            await edge
            cycle = tick()
            control.sample_reset(cycle)
            axil.sample(cycle)
            dac.sample(cycle)
            control.sample_irq(cycle)
            results.sample(cycle)
            control.check_rules(cycle)
            adc.sample(cycle)
            adc_driver.drive(cycle + 1)
            dac_driver.drive(cycle + 1)


class TopEnv:
    """Test-facing view of the environment, with the methods that tests call.

    Inside a pyuvm test, give the test's EtqEnv as `uvm_env`. A plain cocotb
    test gives none, and the environment is then built here and its run phase
    started by start().

    Cycle k is the clock period that ends with rising edge k. Every monitor
    samples right after the edge, so it sees the values that the edge sampled."""

    built = 0

    def __init__(self, dut, build, adc=None, log=None, uvm_env=None):
        self.dut = dut
        self.build = build
        self.log = log or dut._log
        self.epochs = []
        self.own_phases = uvm_env is None
        if uvm_env is None:
            # Name each environment of its own, so that one built here never
            # replaces the tree of a pyuvm test
            TopEnv.built += 1
            uvm_env = EtqEnv(f"top_env_{TopEnv.built}", None)
            uvm_env.dut = dut
            uvm_env.build = build
            uvm_env.log = self.log
            uvm_build_phase.traverse(uvm_env)
            uvm_connect_phase.traverse(uvm_env)
        self.uvm = uvm_env
        self.uvm.log = self.log
        self.uvm.predictor.log = self.log
        self.adc = adc or AdcStimulus(build.n_lines)

    # Views of the agents and scoreboards
    @property
    def adc(self):
        return self.uvm.adc.driver.stimulus

    @adc.setter
    def adc(self, stimulus):
        self.uvm.adc.driver.stimulus = stimulus

    @property
    def adc_idle_valid(self):
        return self.uvm.adc.driver.idle_valid

    @adc_idle_valid.setter
    def adc_idle_valid(self, function):
        self.uvm.adc.driver.idle_valid = function

    @property
    def dac_ready(self):
        return self.uvm.dac.driver.ready

    @dac_ready.setter
    def dac_ready(self, function):
        self.uvm.dac.driver.ready = function

    @property
    def dac_stall(self):
        return self.uvm.dac.driver.stall

    @property
    def axil(self):
        return self.uvm.axil.driver.master

    @property
    def stream(self):
        return self.uvm.results.sink

    @property
    def cycle(self):
        return self.uvm.clock.cycle

    @property
    def edge_cycle(self):
        return self.uvm.clock.edge_cycle

    @property
    def writes(self):
        return self.uvm.predictor.writes

    @property
    def write_resps(self):
        return self.uvm.predictor.write_resps

    @property
    def reads(self):
        return self.uvm.predictor.reads

    @property
    def timebase(self):
        return self.uvm.predictor.timebase

    @property
    def dac(self):
        return self.uvm.dac_board.trace

    @property
    def irq(self):
        return self.uvm.control.irq

    @property
    def reset_cycles(self):
        return self.uvm.control.reset_cycles

    @property
    def reset_start(self):
        return self.uvm.control.reset_start

    @property
    def reset_release(self):
        return self.uvm.control.reset_release

    @property
    def epoch_first(self):
        return self.uvm.control.epoch_first

    @property
    def protocol_errors(self):
        return self.uvm.protocol_errors

    @property
    def transfers(self):
        return self.uvm.results.monitor.transfers

    @property
    def res_ready_low(self):
        return self.uvm.results.monitor.ready_low

    # Bring the block out of reset
    async def start(self):
        dut = self.dut
        # Write reset at once, not at the end of the step. Under a random start the clock's
        # first edge at time 0 would otherwise sample i_rst_n at its random value.
        dut.i_rst_n.value = Immediate(0)
        self.uvm.adc.driver.idle()
        self.uvm.dac.driver.idle()
        if self.own_phases:
            uvm_run_phase.traverse(self.uvm)
        # Toggle the clock in the simulator interface, because a Python clock costs two
        # wake-ups and a scheduled write in every cycle
        Clock(dut.i_clk, CLOCK_NS, unit="ns", impl="gpi").start()
        self.uvm.started.set()
        await ClockCycles(dut.i_clk, RESET_CYCLES)
        dut.i_rst_n.value = 1
        await ClockCycles(dut.i_clk, 3)
        self.log.info(f"reset released, first cycle sampling i_rst_n high is {self.reset_release}")

    async def reset(self, cycles=RESET_CYCLES, release=None):
        """Assert reset in mid-test for `cycles` edges and begin a new epoch.

        The epoch that ends is kept in `epochs` with the stream transfers taken
        before the reset. `release`, if given, is awaited in place of the
        ordinary release and must raise i_rst_n itself."""
        dut = self.dut
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, 2)
        epoch = Epoch(self, self.reset_start)
        epoch.frames = self.uvm.results.monitor.frames()
        self.uvm.result_board.take(self.build.n_tones)
        self.epochs.append(epoch)
        self.log.info(f"cycle {self.reset_start}: reset asserted, epoch of cycles {epoch.first_cycle} to"
                      f" {epoch.last_cycle} kept with {len(epoch.writes)} writes")
        self.uvm.control.epoch_first = self.reset_start + 1
        self.uvm.predictor.new_epoch()
        self.uvm.dac.driver.stall = {}
        self.uvm.results.monitor.new_epoch()
        self.uvm.axil.monitor.clear()
        await ClockCycles(dut.i_clk, max(cycles - 2, 0))
        if release is None:
            dut.i_rst_n.value = 1
            await ClockCycles(dut.i_clk, 3)
        else:
            await release()
        self.log.info(f"reset released, first cycle sampling i_rst_n high is {self.reset_release}")

    def check_from(self):
        """First cycle whose outputs follow the reset that began this epoch."""
        return self.reset_start + 1

    async def run(self, body, max_cycles):
        """Run a test body under a cycle watchdog."""
        return await with_watchdog(self.dut.i_clk, body, max_cycles)

    # Access registers through the register agent
    async def request(self, kind, addr=0, data=0, accesses=None, **options):
        item = RegItem(kind=kind, addr=addr, data=data, accesses=accesses, **options)
        return await send(self.uvm.axil.seqr, item)

    async def perform(self, script):
        """Carry out a script's writes and waits in order."""
        for kind, a, b in script.ops:
            if kind == "wait":
                await ClockCycles(self.dut.i_clk, a)
            else:
                await self.write(a, b)
        script.ops = []

    async def write(self, addr, data):
        item = await self.request("write", addr, data)
        return item.resp

    async def read(self, addr):
        item = await self.request("read", addr)
        return item.data, item.resp

    async def write_many(self, writes, in_flight=IN_FLIGHT):
        """Writes in order through the master, up to `in_flight` at once."""
        await self.request("write_many", accesses=writes, in_flight=in_flight)

    async def read_many(self, addrs):
        """Reads in order through the master, several in flight. Returns (data, resp) pairs."""
        return (await self.request("read_many", accesses=addrs)).results

    async def raw_write(self, addr, data):
        """One write driven on the pins from the current cycle, AW and W together.
        For unaligned addresses and for writes that must land in a chosen cycle;
        call it right after a rising edge and only while the master is idle."""
        (accepted,) = await self.write_burst([(addr, data)])
        return accepted, self.write_resps[-1][1]

    async def raw_read(self, addr):
        """One read driven on the pins from the current cycle."""
        item = await self.request("raw_read", addr)
        return item.data, item.resp

    async def write_burst(self, writes):
        """Writes driven on the pins back to back, each offered in the cycle after the
        previous one is accepted. Returns the cycles of acceptance."""
        return (await self.request("burst", accesses=writes)).accepted

    def edge(self):
        """Number of the latest rising edge, from the simulation time. Right after
        an edge it is that edge's cycle, whether or not the monitor has run yet."""
        return self.uvm.clock.edge()

    async def to_edge(self, cycle):
        """Wait for rising edge `cycle`, so that what is driven next lands in cycle + 1."""
        await self.uvm.clock.to_edge(cycle)

    async def until_word(self, word):
        """Wait for the first cycle in which the timebase reads `word`."""
        while True:
            run = self.timebase.run_at(self.cycle + 1)
            if run is not None and self.cycle + 1 - run.w0 >= word:
                await RisingEdge(self.dut.i_clk)
                return
            await RisingEdge(self.dut.i_clk)

    async def cycles(self, count):
        await ClockCycles(self.dut.i_clk, count)

    # Collect received data
    def received_records(self):
        """Records taken from the stream since the last call or reset, as (cycle, record)
        per tone in arrival order. The sink's queue is emptied at the same time."""
        self.uvm.results.monitor.frames()
        return self.uvm.result_board.take(self.build.n_tones)

    def dac_word(self, cycle, channel):
        value = self.dac[cycle - 1]
        if value is None:
            return None
        return rm.unpack_word(value >> (128 * channel))

    def save(self, name):
        """Keep the model's inputs beside the results, to rerun the model offline."""
        with open(name, "w") as handle:
            json.dump({"build": self.build.name, "horizon": self.cycle, "writes": self.writes,
                       "res_stall": self.res_ready_low, "dac_stall": self.dac_stall,
                       "reads": self.reads, "irq": self.irq, "first_cycle": self.check_from()}, handle)

    def model(self):
        return self.uvm.predictor.model(self.build, self.adc, self.cycle, self.dac_stall, self.res_ready_low)


async def verify(env, name, check_values=False):
    """Stop the run, let it drain, and check every port against the model.

    With `check_values`, the data of every register read and o_irq in every
    cycle are checked against the model too."""
    log = env.log
    await env.write(rm.REG_CTRL, rm.CTRL_STOP)
    await env.cycles(rm.STOP_DRAIN + 60)
    horizon = env.cycle
    env.save(f"{name}_writes.json")
    model = env.model()
    log.info(f"model: predicting {horizon} cycles from {len(env.writes)} writes")
    received = env.received_records()
    boards = env.uvm
    results = boards.result_board.check(log, env.build, model.readout(), received, env.res_ready_low)
    prediction = model.predict(results.observed)
    for note in prediction.notes:
        log.info(f"model: {note}")
    first = env.check_from()
    dac = boards.dac_board.check(log, prediction, env, first)
    branch = boards.branch_board.check(log, prediction, dac)
    other = Checker(log, "ports")
    for error in env.protocol_errors:
        other.fail(error)
    check_write_responses(env, prediction, other)
    check_read_responses(env, prediction, other)
    must, may = prediction.irq
    if not must <= bool(env.irq[-1]) <= may:
        other.fail(f"o_irq is {env.irq[-1]} at the end, expected {int(must)}" + (" or 1" if may != must else ""))
    if not any(data for _, addr, data in env.writes if addr == rm.REG_IRQ_ENABLE):
        high = [cycle for cycle, value in enumerate(env.irq, 1) if value and cycle >= first]
        if high:
            other.fail(f"o_irq is high in cycle {high[0]} with every interrupt disabled")
    if check_values:
        check_read_values(env, prediction, other)
        check_irq_trace(env, prediction, other, first, horizon)
    await check_counters(env, prediction, other, drops=results.missing if env.res_ready_low else None)
    total = sum(len(v) for v in prediction.records.values())
    log.info(f"results: {results.matched} records matched of {total} windows,"
             f" worst integral error {results.worst:.4f} of the bound")
    delays = []
    for tone, expected in prediction.records.items():
        for record in expected:
            cycle = results.arrivals.get((record.run, tone, record.number))
            if cycle is not None:
                delays.append(cycle - prediction.runs[record.run].cycle_of_word(record.close_word))
    if delays:
        log.info(f"results: stream transfer {min(delays)} to {max(delays)} cycles after the close word")
    log.info(f"dac: {dac.compared} samples compared, {dac.played} inside pulses")
    log.info(f"branch: {branch.satisfied} arms satisfied, {branch.actions} actions seen,"
             f" {sum(boards.branch_board.edges.values())} rises from zero on the DAC")
    log.info(f"adc: {boards.adc_board.accepted} words accepted, {boards.adc_board.gaps} with tvalid low")
    verdicts = [checker.summary() for checker in (results, dac, branch, other)]
    failures = sum(len(checker.failures) for checker in (results, dac, branch, other))
    assert all(verdicts), f"{failures} mismatches against the model"
    return prediction

