"""Decoder testbench environment, its base sequence and base test."""

import os
import warnings

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, First, RisingEdge
from pyuvm import uvm_env, uvm_sequence, uvm_test

from dec.tb.agents import RecordAgent, ResetMonitor, SourceAgent
from dec.tb.clock import BenchClock
from dec.tb.predictor import ModelPredictor
from dec.tb.regs import STATUS_ACTIVE, STATUS_BUSY, name_of, quiet_registers, setting_registers
from dec.tb.scoreboard import RecordBoard, Verdict, check_reads
from dec_model import LARGE, SMALL, Geometry
from dec_model import regmap as rm
from tb.axil import IN_FLIGHT, AxilAgent, RegItem, send
from tb.common import WatchdogExpired, value_of, with_watchdog  # noqa: F401

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext.axi")

BUILDS = {"large": LARGE, "small": SMALL}
BUILD_NAME = os.environ.get("ETQ_BUILD", "large")
BUILD = BUILDS[BUILD_NAME]
CLOCK_NS = 2
RESET_CYCLES = 16
QUIET_CYCLES = 64
REG_TAIL = 4


class DecEnv(uvm_env):
    """Agents on every port of etq_dec_harness, the model as predictor and the
    scoreboards, with the methods that sequences call.

    Set `dut`, `build` and `log` before the build phase. Cycle k is the clock
    period that ends with rising edge k; every monitor samples right after the
    edge and sees what the edge sampled."""

    def build_phase(self):
        self.axil = AxilAgent("axil", self)
        self.sources = SourceAgent("sources", self)
        self.output = RecordAgent("output", self)
        self.reset_monitor = ResetMonitor("reset_monitor", self)
        self.predictor = ModelPredictor("predictor", self)
        self.record_board = RecordBoard("record_board", self)
        self.clock = BenchClock(self.dut, CLOCK_NS)
        self.geom = Geometry(self.build.d)
        self.protocol_errors = []
        self.register_verdict = Verdict("registers")
        self.reg_busy = 0
        self.reg_tail = 0
        self.reg_wake = Event()
        self.allow_drops = False
        self.epochs = []

    def connect_phase(self):
        dut = self.dut
        build = self.build
        self.axil.monitor.ap.connect(self.predictor.analysis_export)
        self.sources.monitor.ap.connect(self.predictor.analysis_export)
        self.output.monitor.ap.connect(self.record_board.analysis_export)
        self.reset_monitor.bind(dut, self.clock, build.n_src, self.protocol_errors)
        self.axil.bind(dut, self.clock)
        self.sources.bind(dut, self.clock, build.n_src, build.n_slots, self.reset_monitor, self.protocol_errors)
        self.output.bind(dut, self.clock, self.reset_monitor, self.protocol_errors)
        self.model = self.predictor.new_model(build)

    async def run_phase(self):
        # Sample the register port only around requests, to save simulator time
        monitor = self.axil.monitor
        while True:
            if not self.reg_busy and not self.reg_tail:
                self.reg_wake.clear()
                await self.reg_wake.wait()
                continue
            await RisingEdge(self.dut.i_clk)
            monitor.sample(self.clock.edge())
            if not self.reg_busy:
                self.reg_tail -= 1

    # Cycles
    @property
    def cycle(self):
        return self.clock.edge()

    async def cycles(self, count):
        await self.clock.cycles(count)

    async def to_edge(self, cycle):
        """Wait for rising edge `cycle`."""
        await self.clock.to_edge(cycle)

    async def run(self, body, max_cycles):
        """Run a test body under the cycle watchdog."""
        task = cocotb.start_soon(body)
        expiry = cocotb.start_soon(self.clock.to_edge(self.clock.passed() + max_cycles))
        await First(task.complete, expiry.complete)
        if not task.done():
            task.cancel()
            raise WatchdogExpired(f"cycle watchdog: test did not finish within {max_cycles} cycles")
        expiry.cancel()
        return task.result()

    # Reset
    async def start(self):
        """Start the clock and bring the block out of reset."""
        dut = self.dut
        dut.i_rst_n.value = Immediate(0)
        dut.i_rec_tready.value = 0
        self.clock.start()
        await ClockCycles(dut.i_clk, RESET_CYCLES)
        dut.i_rst_n.value = 1
        await ClockCycles(dut.i_clk, 3)
        self.log.info(f"cycle {self.cycle}: reset released after edge {self.reset_monitor.last_reset}")

    async def reset(self, cycles=RESET_CYCLES, check=True):
        """Assert reset for `cycles` edges. The records of the epoch that ends are
        checked first, the last session allowed to be cut off, and the model is
        reset in the cycle of the first reset edge."""
        dut = self.dut
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        self.reset_monitor.notify()
        first = self.cycle + 1
        await RisingEdge(dut.i_clk)
        self.predictor.flush(before=first)
        if check:
            verdict = self.record_board.check(self.model, first, self.allow_drops, cut=True)
            self.epochs.append(verdict)
        self.predictor.pending = [e for e in self.predictor.pending if e[1] >= first]
        self.predictor.reset(first)
        self.record_board.new_epoch(len(self.model.sessions()))
        self.axil.monitor.clear()
        await ClockCycles(dut.i_clk, max(cycles - 1, 0))
        dut.i_rst_n.value = 1
        await ClockCycles(dut.i_clk, 3)
        self.log.info(f"cycle {self.cycle}: reset of edges {first} to {self.reset_monitor.last_reset} released")

    # Register port
    async def request(self, kind, addr=0, data=0, accesses=None, **options):
        item = RegItem(kind=kind, addr=addr, data=data, accesses=accesses, **options)
        self.reg_busy += 1
        self.reg_wake.set()
        try:
            return await send(self.axil.seqr, item)
        finally:
            self.reg_busy -= 1
            self.reg_tail = REG_TAIL

    async def write(self, addr, data):
        return (await self.request("write", addr, data)).resp

    async def read(self, addr):
        item = await self.request("read", addr)
        return item.data, item.resp

    async def write_many(self, writes, in_flight=IN_FLIGHT):
        await self.request("write_many", accesses=writes, in_flight=in_flight)

    async def read_many(self, addrs):
        return (await self.request("read_many", accesses=addrs)).results

    async def raw_write(self, addr, data):
        """One write on the pins from the next cycle. Returns its cycle of acceptance."""
        (accepted,) = (await self.request("burst", accesses=[(addr, data)])).accepted
        return accepted

    # Sessions
    async def program(self, qmap, basis, n_rounds, round_timeout=0, decode_limit=0):
        """Write the qubit map and the session's configuration."""
        writes = qmap.writes() + [(rm.REG_CONFIG, basis), (rm.REG_N_ROUNDS, n_rounds),
                                  (rm.REG_ROUND_TIMEOUT, round_timeout), (rm.REG_DECODE_LIMIT, decode_limit)]
        await self.write_many(writes)

    async def start_session(self):
        """Write START. Returns the cycle in which it was accepted and the number
        the session takes in the model."""
        accepted = await self.raw_write(rm.REG_CTRL, rm.CTRL_START)
        self.predictor.flush()
        number = self.model.sessions()[-1] if self.model.sessions() else None
        self.log.info(f"cycle {accepted}: START accepted, session {number}")
        return accepted, number

    async def stop_session(self):
        accepted = await self.raw_write(rm.REG_CTRL, rm.CTRL_STOP)
        self.log.info(f"cycle {accepted}: STOP accepted")
        return accepted

    def play(self, schedule, offset=0):
        """Send a Schedule's transfers from the sources, `offset` cycles later than planned."""
        self.sources.driver.play(schedule, offset)

    def set_ready(self, kind="always", **options):
        """Pattern of the sink's tready (see agents.ready_pattern). Any pattern but
        `always` lets records be dropped."""
        if kind != "always":
            self.allow_drops = True
        self.output.set_ready(kind, **options)

    async def wait_end(self, session, poll=16):
        """Wait for the end record of `session`. With a tready pattern that may drop
        records, stop waiting once STATUS shows the block out of the session, since
        the end record may be dropped or still staged. Returns the record or None."""
        ends = self.record_board.ends
        item = ends.get(session)
        while item is None:
            if not self.allow_drops:
                return await self.clock.poll(poll, lambda: ends.get(session))
            (status, _), = await self.read_many([rm.REG_STATUS])
            if not status & STATUS_ACTIVE:
                return ends.get(session)
            item = await self.clock.poll(16 * poll, lambda: ends.get(session), limit=1)
        return item

    async def wait_quiet(self, poll=32):
        """Wait until no transfer has been taken for QUIET_CYCLES cycles, no decode
        runs and no record waits on the output."""
        monitor = self.sources.monitor
        driver = self.sources.driver

        def state():
            return driver.idle(), monitor.last_transfer or 0

        idle, last = state()
        while True:
            if not idle:
                idle, last = await self.clock.poll(driver.IDLE_POLL, state, accept=lambda s: s[0])
            if self.cycle < last + QUIET_CYCLES:
                idle, last = await self.clock.sample_at(last + QUIET_CYCLES, state)
                continue
            (status, _), = await self.read_many([rm.REG_STATUS])
            if status & STATUS_BUSY or value_of(self.dut.o_rec_tvalid) == 1:
                idle, last = await self.clock.sample_at(self.clock.passed() + poll, state)
                continue
            if (monitor.last_transfer or 0) == last:
                return
            idle, last = state()

    async def check_registers(self, label=""):
        """Wait until quiet, read every register that is exact then, and compare
        each with the model, and the frames with the commit records received.
        Drops seen so far are first told to the model."""
        await self.wait_quiet()
        await self.cycles(2)
        self.predictor.flush(before=self.cycle)
        self.record_board.check(self.model, self.cycle, self.allow_drops)
        addrs = quiet_registers() + setting_registers(self.geom.n_qubits)
        count = len(self.predictor.reads)
        await self.read_many(addrs)
        await self.cycles(2)
        self.predictor.flush(before=self.cycle)
        reads = self.predictor.reads[count:]
        verdict = self.register_verdict
        if len(reads) != len(addrs):
            verdict.fail(f"{label}: {len(reads)} reads seen of {len(addrs)} made")
        before = len(verdict.failures)
        check_reads(reads, verdict)
        irq = value_of(self.dut.o_irq)
        if irq != self.model.irq():
            verdict.fail(f"{label}: o_irq is {irq}, expected {self.model.irq()}")
        self.check_frames(reads, verdict, label)
        values = ", ".join(f"{name_of(r.addr)} {r.data:#x}" for r in reads[:len(quiet_registers())] if r.data)
        self.log.info(f"registers{' ' + label if label else ''}: {len(reads)} read when quiet,"
                      f" {len(verdict.failures) - before} mismatches; nonzero: {values}")

    def check_frames(self, reads, verdict, label):
        """The frames read must be the xor of the flips of the last session's commit
        records as received, when none of them was dropped."""
        sessions = self.model.sessions()[self.record_board.first_session:]
        if not sessions:
            return
        number = sessions[-1]
        words = {r.addr: r.data for r in reads}
        for t, letter in enumerate("XZ"):
            flips = [item.value >> 64 for item in self.record_board.records
                     if item.value & 0x3 == rm.KIND_COMMIT and item.value >> 56 & 0xFF == number
                     and item.value >> 2 & 1 == t]
            if len(flips) != len(self.model.commits(number, t)):
                continue
            frame = 0
            for value in flips:
                frame ^= value
            read = sum(words.get(rm.frame_addr(t, w), 0) << (32 * w) for w in range(rm.FRAME_WORDS))
            if read != frame:
                verdict.fail(f"{label}: FRAME_{letter} reads {read:#x}, the commit records of session"
                             f" {number} give {frame:#x}")

    # Verdict
    async def finish(self, name):
        """Check every scoreboard, print the agreement figure and fail on any mismatch."""
        log = self.log
        await self.check_registers("at the end")
        await self.cycles(4)
        self.predictor.flush(before=self.cycle)
        records = self.record_board.check(self.model, self.cycle, self.allow_drops)
        ports = Verdict("ports")
        for error in self.protocol_errors + self.predictor.errors:
            ports.fail(error)
        driver = self.sources.driver
        if driver.sent != self.sources.monitor.transfers:
            ports.fail(f"{driver.sent} source transfers sent, {self.sources.monitor.transfers} seen taken")
        taken = len(self.output.monitor.records)
        sink = self.output.monitor.sink_frames + self.output.sink.count()
        if sink != taken:
            ports.fail(f"the sink took {sink} records, the monitor saw {taken}")
        verdicts = self.epochs + [records, self.register_verdict, ports]
        failures = [f for v in verdicts for f in v.failures]
        for verdict in verdicts:
            for failure in verdict.failures[:20]:
                log.error(f"{verdict.name}: {failure}")
            if len(verdict.failures) > 20:
                log.error(f"{verdict.name}: {len(verdict.failures) - 20} more mismatches")
        commits = sum(v.commits for v in self.epochs + [records])
        ends = sum(v.ends for v in self.epochs + [records])
        dropped = sum(v.dropped for v in self.epochs + [records])
        reads = sum(1 for r in self.predictor.reads)
        log.info(f"{name}: {self.sources.monitor.records} input records in {self.sources.monitor.transfers}"
                 f" transfers, {self.predictor.model.counters()['DECODES']} decodes in the model")
        log.info(f"target: exact agreement, {name}: {commits} commit records and {ends} end records checked,"
                 f" {dropped} dropped, {reads} register reads, {len(failures)} mismatches")
        assert not failures, f"{len(failures)} mismatches against the model"
        return records


class DecSequence(uvm_sequence):
    """A scenario on the decoder. Its body uses `self.env`, the DecEnv."""

    def __init__(self, name="scenario"):
        super().__init__(name)
        self.env = None


class DecTest(uvm_test):
    """Builds the environment and runs the class's `sequence` on it."""

    sequence = None

    def build_phase(self):
        self.env = DecEnv("env", self)
        self.env.dut = cocotb.top
        self.env.build = BUILD
        self.env.log = cocotb.top._log

    async def run_phase(self):
        self.raise_objection()
        sequence = self.sequence("scenario")
        sequence.env = self.env
        self.env.log.info(f"{type(self).__name__}: running {type(sequence).__name__} on the {BUILD_NAME} build")
        try:
            await sequence.start()
        finally:
            self.drop_objection()
