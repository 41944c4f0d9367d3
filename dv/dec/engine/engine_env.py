"""Decode engine environment: agents, predictor, scoreboard, base sequence and test."""

import random
from dataclasses import dataclass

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
)

from bench_clock import ClockedTest
from dec.tb.clock import BenchClock as DecoderClock
from dec_model import EngineModel, Geometry, decode_window
from engine_bench import (
    QUIET_CYCLES,
    RESET_CYCLES,
    build,
    describe_window,
    qubits,
    read_unsigned,
    type_name,
    window_inputs,
)

CLOCK_NS = 2
MIN_DECODE_CYCLES = 8
NO_LIMIT = (0, 0xFFFF)


class BenchClock(DecoderClock):
    def __init__(self, dut):
        super().__init__(dut, CLOCK_NS)


# Items


class ControlItem(uvm_sequence_item):
    """Levels of the control inputs from the next edge on, held for `cycles` cycles.
    START is a pulse of the first of them; reset holds i_rst_n low throughout."""

    def __init__(self, name, start=False, stop=None, time_boundary=None, limit=None, reset=False,
                 cycles=1):
        super().__init__(name)
        self.start = start
        self.stop = stop
        self.time_boundary = time_boundary
        self.limit = limit
        self.reset = reset
        self.cycles = cycles


class RowItem(uvm_sequence_item):
    def __init__(self, name, defects, last, gap):
        super().__init__(name)
        self.defects = defects
        self.last = last
        self.gap = gap
        self.cycle = None


# Drivers and agents


class ControlDriver(uvm_driver):
    """Drives i_rst_n, i_session_start, i_stop, i_time_boundary and i_decode_limit."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")

    async def run_phase(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_session_start.value = 0
        dut.i_stop.value = 0
        dut.i_time_boundary.value = 0
        dut.i_decode_limit.value = 0
        while True:
            item = await self.seq_item_port.get_next_item()
            await RisingEdge(dut.i_clk)
            dut.i_rst_n.value = 0 if item.reset else 1
            dut.i_session_start.value = int(item.start)
            if item.stop is not None:
                dut.i_stop.value = int(item.stop)
            if item.time_boundary is not None:
                dut.i_time_boundary.value = int(item.time_boundary)
            if item.limit is not None:
                dut.i_decode_limit.value = item.limit
            await RisingEdge(dut.i_clk)
            dut.i_session_start.value = 0
            for _ in range(item.cycles - 1):
                await RisingEdge(dut.i_clk)
            dut.i_rst_n.value = 1
            self.seq_item_port.item_done()


class RowDriver(uvm_driver):
    """Offers one row a item after its gap, and holds it until o_row_ready takes it."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")

    async def run_phase(self):
        dut = self.dut
        dut.i_row_valid.value = 0
        dut.i_row_defects.value = 0
        dut.i_row_last.value = 0
        while True:
            item = await self.seq_item_port.get_next_item()
            for _ in range(item.gap):
                dut.i_row_valid.value = 0
                await RisingEdge(dut.i_clk)
            dut.i_row_valid.value = 1
            dut.i_row_defects.value = item.defects
            dut.i_row_last.value = int(item.last)

            # Hold the row until the edge that takes it
            while True:
                await ReadOnly()
                taken = dut.o_row_ready.value == 1 and dut.i_rst_n.value == 1
                cycle = self.clock.edge()
                await RisingEdge(dut.i_clk)
                if taken:
                    break
            item.cycle = cycle
            dut.i_row_valid.value = 0
            self.seq_item_port.item_done()


class ControlAgent(uvm_agent):
    def build_phase(self):
        super().build_phase()
        self.sequencer = uvm_sequencer.create("sequencer", self)
        self.driver = ControlDriver.create("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


class RowAgent(uvm_agent):
    def build_phase(self):
        super().build_phase()
        self.sequencer = uvm_sequencer.create("sequencer", self)
        self.driver = RowDriver.create("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


class CommitSink(uvm_component):
    """Drives i_commit_ready high with a probability that the sequence sets per session."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.probability = 1.0
        self.rng = random.Random(7)

    async def run_phase(self):
        dut = self.dut
        while True:
            dut.i_commit_ready.value = int(self.rng.random() < self.probability)
            await RisingEdge(dut.i_clk)


# Monitor


@dataclass
class Sample:
    """Every port of the engine in one cycle."""

    cycle: int
    reset: bool
    start: bool
    stop: bool
    time_boundary: bool
    limit: int
    row_valid: bool
    row_ready: bool
    row_defects: int
    row_last: bool
    commit_valid: bool
    commit_ready: bool
    flips: int
    rows: int
    last: bool
    overrun: bool
    busy: bool
    done: bool


class EngineMonitor(uvm_monitor):
    """Samples every port after each rising edge and publishes the cycle."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")
        self.ap = uvm_analysis_port("ap", self)

    def sample(self, cycle):
        dut = self.dut
        reset = dut.i_rst_n.value == 0
        commit_valid = bool(read_unsigned(dut.o_commit_valid, "o_commit_valid"))
        payload = (0, 0, False, False)
        if commit_valid:
            payload = (
                read_unsigned(dut.o_commit_flips, "o_commit_flips"),
                read_unsigned(dut.o_commit_rows, "o_commit_rows"),
                bool(read_unsigned(dut.o_commit_last, "o_commit_last")),
                bool(read_unsigned(dut.o_commit_overrun, "o_commit_overrun")),
            )
        row_valid = dut.i_row_valid.value == 1
        return Sample(
            cycle,
            reset,
            dut.i_session_start.value == 1,
            dut.i_stop.value == 1,
            dut.i_time_boundary.value == 1,
            int(dut.i_decode_limit.value),
            row_valid,
            bool(read_unsigned(dut.o_row_ready, "o_row_ready")) if not reset else False,
            int(dut.i_row_defects.value) if row_valid else 0,
            dut.i_row_last.value == 1,
            commit_valid,
            dut.i_commit_ready.value == 1,
            *payload,
            bool(read_unsigned(dut.o_busy, "o_busy")) if not reset else False,
            bool(read_unsigned(dut.o_done, "o_done")) if not reset else False,
        )

    async def run_phase(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            self.ap.write(self.sample(self.clock.edge()))


# Predictor


@dataclass
class Expected:
    flips: int
    rows: int
    last: bool
    overrun: bool
    session: int
    decode: int
    trigger: int
    window: tuple
    session_name: str


class EnginePredictor(uvm_subscriber):
    """Feeds session starts, stops and loaded rows to the engine model, and publishes
    the commits it predicts. It also keeps each decode's window for the printout."""

    def build_phase(self):
        self.d, self.t = build()
        self.geom = Geometry(self.d)
        self.ap = uvm_analysis_port("ap", self)
        self.model = None
        self.session = 0
        self.session_name = ""
        self.stopped = False

    def begin(self, sample):
        self.session += 1
        self.model = EngineModel(self.geom, self.t, sample.time_boundary)
        self.model.session_start()
        limit = sample.limit
        assert limit in NO_LIMIT or 1 <= limit <= MIN_DECODE_CYCLES, (
            f"decode limit {limit} has no predicted outcome"
        )
        self.model.overrun_all = 1 <= limit <= MIN_DECODE_CYCLES
        self.time_boundary = sample.time_boundary
        self.window = []
        self.toggles = 0
        self.decodes = 0
        self.stopped = False

    def load(self, sample):
        assert self.model is not None, f"row taken in cycle {sample.cycle} before any session start"
        self.window.append(sample.row_defects)
        commits = self.model.push_row(sample.row_defects, sample.row_last)
        for commit in commits:
            n = len(self.window)
            rows = len(commit.rows)
            case = window_inputs(
                self.d,
                self.t,
                self.window,
                self.toggles,
                self.time_boundary and self.decodes == 0,
                self.time_boundary and commit.last,
                rows,
            )
            self.ap.write(
                Expected(commit.flips, rows, commit.last, commit.overrun, self.session,
                         self.decodes, sample.cycle, case, self.session_name)
            )
            self.decodes += 1
            self.toggles = 0
            if not commit.overrun and rows < n:
                self.toggles = decode_window(*case).toggles
            self.window = self.window[rows:]

    def write(self, sample):
        if sample.reset:
            self.model = None
            return
        if sample.start:
            self.begin(sample)
            return
        if self.model is None:
            return
        if sample.stop and not self.stopped:
            self.stopped = True
            self.model.stop()
        if sample.row_valid and sample.row_ready:
            self.load(sample)


# Scoreboard


class EngineScoreboard(uvm_subscriber):
    """Matches every commit with the model's, in order, and checks the handshake rules,
    o_busy during a decode and o_done after the last commit."""

    def build_phase(self):
        self.d, self.t = build()
        self.expected_export = uvm_subscriber.uvm_AnalysisImp("expected_export", self, self.expect)
        self.expected = []
        self.seen = 0
        self.errors = []
        self.details = 0
        self.cycles = []
        self.pending = None
        self.first_valid = None
        self.last_done_cycle = None
        self.session_started = None
        self.decodes = 0
        self.overruns = 0
        self.idle_seen = set()
        self.taken = None

    def expect(self, expected):
        self.expected.append(expected)

    def error(self, text):
        self.errors.append(text)
        print(f"engine: ERROR {text}")

    def outstanding(self):
        return len(self.expected) - self.seen

    def compare(self, sample):
        if self.seen >= len(self.expected):
            self.error(
                f"cycle {sample.cycle}: commit with no decode: flips {qubits(sample.flips)}, "
                f"rows {sample.rows}, last {sample.last}, overrun {sample.overrun}"
            )
            return
        want = self.expected[self.seen]
        self.seen += 1
        self.decodes += 1
        self.overruns += int(want.overrun)
        cycles = self.first_valid - want.trigger
        if not want.overrun:
            self.cycles.append((cycles, want.session_name))
        if cycles < MIN_DECODE_CYCLES:
            self.error(
                f"{want.session_name} decode {want.decode}: commit valid {cycles} cycles after "
                f"the row that started it, the minimum is {MIN_DECODE_CYCLES}"
            )
        seen = (sample.flips, sample.rows, sample.last, sample.overrun)
        expected = (want.flips, want.rows, want.last, want.overrun)
        if seen == expected:
            if want.last:
                self.last_done_cycle = sample.cycle
            return
        self.error(
            f"{want.session_name} (session {want.session}) decode {want.decode}, started in cycle "
            f"{want.trigger}, committed in cycle {sample.cycle}:\n"
            f"    expected flips {qubits(want.flips)}, rows {want.rows}, last {want.last}, "
            f"overrun {want.overrun}\n"
            f"    seen     flips {qubits(sample.flips)}, rows {sample.rows}, last {sample.last}, "
            f"overrun {sample.overrun}"
        )
        if self.details < 4 and not want.overrun:
            self.details += 1
            print(describe_window(want.window))
        if want.last:
            self.last_done_cycle = sample.cycle

    def write(self, sample):
        if sample.reset:
            if sample.commit_valid and self.pending == "reset":
                self.error(f"cycle {sample.cycle}: o_commit_valid high in reset")
            self.pending = "reset"
            self.first_valid = None
            self.last_done_cycle = None
            self.session_started = None
            self.taken = None
            return
        if self.pending == "reset":
            self.pending = None
        if sample.start:
            self.session_started = sample.cycle
            self.last_done_cycle = None
        if sample.stop:
            self.session_started = None

        # Check that an offered commit holds until taken
        if self.pending is not None:
            held = self.pending
            now = (sample.commit_valid, sample.flips, sample.rows, sample.last, sample.overrun)
            if now != held and not sample.start:
                self.error(f"cycle {sample.cycle}: commit changed or withdrawn before it was taken")
            self.pending = None
        if sample.commit_valid and self.first_valid is None:
            self.first_valid = sample.cycle
        if sample.commit_valid and sample.commit_ready:
            self.taken = sample.cycle
            self.compare(sample)
            self.first_valid = None
        elif sample.commit_valid:
            self.pending = (True, sample.flips, sample.rows, sample.last, sample.overrun)

        # Check o_done against the last commit
        if self.session_started is not None and sample.cycle > self.session_started + 2:
            if self.last_done_cycle is None and sample.done and not sample.commit_valid:
                self.error(f"cycle {sample.cycle}: o_done high before the last commit")
            if (self.last_done_cycle is not None and sample.cycle > self.last_done_cycle + 8
                    and not sample.done):
                self.error(f"cycle {sample.cycle}: o_done low after the last commit was taken")
                self.last_done_cycle = None

        # Check o_busy while a decode runs
        if self.seen < len(self.expected) and not sample.commit_valid:
            want = self.expected[self.seen]
            key = (want.session, want.decode)
            began = max(want.trigger, -1 if self.taken is None else self.taken)
            if sample.cycle >= began + 3 and not sample.busy and key not in self.idle_seen:
                self.idle_seen.add(key)
                self.error(
                    f"cycle {sample.cycle}: o_busy low while decode {want.decode} runs, started "
                    f"in cycle {want.trigger}, the commit before taken in cycle {self.taken}"
                )

    def report(self):
        return {"decodes": self.decodes, "overruns": self.overruns, "errors": len(self.errors)}


# Environment


class EngineEnv(uvm_env):
    def build_phase(self):
        self.control = ControlAgent.create("control", self)
        self.rows = RowAgent.create("rows", self)
        self.sink = CommitSink.create("sink", self)
        self.monitor = EngineMonitor.create("monitor", self)
        self.predictor = EnginePredictor.create("predictor", self)
        self.scoreboard = EngineScoreboard.create("scoreboard", self)

    def connect_phase(self):
        self.monitor.ap.connect(self.predictor.analysis_export)
        self.monitor.ap.connect(self.scoreboard.analysis_export)
        self.predictor.ap.connect(self.scoreboard.expected_export)


# Sequences


class ControlSequence(uvm_sequence):
    def __init__(self, name, item):
        super().__init__(name)
        self.item = item

    async def body(self):
        await self.start_item(self.item)
        await self.finish_item(self.item)


class RowSequence(uvm_sequence):
    def __init__(self, name, rows):
        super().__init__(name)
        self.rows = rows
        self.items = []

    async def body(self):
        for index, row in enumerate(self.rows):
            item = RowItem(f"row_{index}", row.defects, row.last, row.gap)
            self.items.append(item)
            await self.start_item(item)
            await self.finish_item(item)


class EngineSequence(uvm_sequence):
    """Runs sessions one after another and checks every commit on the way."""

    limit_per_row = 400

    async def control(self, **fields):
        await ControlSequence("control", ControlItem("control", **fields)).start(
            self.env.control.sequencer
        )

    async def reset(self):
        await self.control(reset=True, stop=False, cycles=RESET_CYCLES)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.env.dut.i_clk)

    async def settle(self, session, budget):
        """Wait until every predicted commit is taken, then for a quiet stretch."""
        board = self.env.scoreboard
        spent = 0
        quiet = 0
        while quiet < QUIET_CYCLES:
            await RisingEdge(self.env.dut.i_clk)
            spent += 1
            quiet = quiet + 1 if board.outstanding() == 0 else 0
            if spent > budget:
                board.error(
                    f"{session.name}: {board.outstanding()} predicted commits missing after "
                    f"{budget} cycles, reset applied"
                )
                self.env.sink.probability = 1.0
                await self.reset()
                board.expected = board.expected[: board.seen]
                return False
        return True

    async def session(self, session):
        env = self.env
        env.predictor.session_name = session.name
        await self.control(stop=None, time_boundary=session.time_boundary,
                           limit=session.decode_limit, cycles=session.idle_before)
        await self.control(start=True, stop=False)
        env.sink.probability = session.ready

        # Offer the rows, up to the stop point
        rows = session.rows if session.stop_after is None else session.rows[: session.stop_after + 1]
        sequence = RowSequence(f"{session.name}_rows", rows)
        await sequence.start(env.rows.sequencer)
        if session.stop_after is not None:
            await self.cycles(session.stop_delay)
            await self.control(stop=True)
        budget = self.limit_per_row * (len(rows) + 4)
        return await self.settle(session, budget)

    async def run_sessions(self, sessions, label):
        board = self.env.scoreboard
        await self.reset()
        for session in sessions:
            await self.session(session)
        await self.cycles(QUIET_CYCLES)
        figures = board.report()
        print(
            f"{label}: {len(sessions)} sessions, {figures['decodes']} commits checked, "
            f"{figures['overruns']} of them OVERRUN, {figures['errors']} errors"
        )
        assert not board.errors, f"{label}: {len(board.errors)} errors, first: {board.errors[0]}"
        assert figures["decodes"] > 0, f"{label}: no commit was checked"
        return figures


class EngineTest(ClockedTest):
    env_class = EngineEnv
    clock_class = BenchClock

    def build_phase(self):
        super().build_phase()
        d, t = build()
        print(f"engine: D = {d}, type {type_name(t)}")

    async def run_phase(self):
        self.raise_objection()
        self.clock.start()
        sequence = self.sequence("scenario")
        sequence.env = self.env
        try:
            await sequence.start()
        finally:
            self.drop_objection()

