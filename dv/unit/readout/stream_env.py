"""Result stream testbench components."""

import random

from cocotb.triggers import RisingEdge
from pyuvm import (
    ConfigDB,
    uvm_analysis_port,
    uvm_get_port,
    uvm_subscriber,
    uvm_tlm_analysis_fifo,
)

from cycle_env import CycleDriver, CycleEnv, CycleItem, CycleMonitor, CycleSequence, CycleTest, ResetItem
from stream_bench import (
    KEEP_W,
    RECORD_W,
    RESULT_W,
    STAGING,
    expected_record,
    pack_result,
    read,
    tone_count,
)

RESET_CYCLES = 4
DRAIN_STEPS = 80


class StreamItem(CycleItem):
    """Records offered by the tones in one cycle, and tready."""

    kind = "run"

    def __init__(self, name, cycle, record, arrivals, tready, first, last):
        super().__init__(name, last)
        self.cycle = cycle
        self.record = record
        self.arrivals = arrivals
        self.tready = tready
        self.first = first


class Observation:
    """The item of a cycle and the stream outputs seen at its end."""

    def __init__(self, item, tdata, tkeep, tvalid, drop):
        self.item = item
        self.tdata = tdata
        self.tkeep = tkeep
        self.tvalid = tvalid
        self.drop = drop


class StreamSequence(CycleSequence):
    """Base of the scenarios: each tone offers a record with its own chance in every cycle."""

    def setup(self, name, seed):
        self.begin(name)
        self.tones = tone_count()
        self.rng = random.Random(seed)
        self.sent = [0] * self.tones
        self.cycle = 0

    async def reset(self):
        await self.send(ResetItem("reset", RESET_CYCLES))

    async def run(self, cycles, rate, ready):
        """Drive cycles with a record chance per tone and a ready function of the cycle."""
        item = None
        for step in range(cycles + DRAIN_STEPS):
            cycle = self.cycle
            self.cycle += 1
            packed = 0
            arrivals = [None] * self.tones
            for tone in range(self.tones):
                if step < cycles and self.rng.random() < rate[tone]:
                    seq = self.sent[tone] & 0xFFFF
                    flags = tuple(self.rng.getrandbits(1) for _ in range(4))
                    i_sum = self.rng.getrandbits(48) - (1 << 47)
                    q_sum = self.rng.getrandbits(48) - (1 << 47)
                    packed |= pack_result(seq, flags, i_sum, q_sum, self.rng.getrandbits(3),
                                          self.rng.getrandbits(24)) << (RESULT_W * tone)
                    arrivals[tone] = (seq, flags, i_sum, q_sum)
                    self.sent[tone] += 1
            tready = int(ready(step)) if step < cycles else 1
            item = StreamItem(f"cycle_{cycle}", cycle, packed, arrivals, tready, step == 0,
                              step == cycles + DRAIN_STEPS - 1)
            await self.send(item)
        # Wait for the run's checks
        await item.done.wait()
        return self.board.drops


class StreamDriver(CycleDriver):
    """Drives the tones' records and the sink's tready."""

    async def reset(self, item):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_record.value = 0
        dut.i_tready.value = 0
        self.context.item = item
        for _ in range(item.cycles):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def apply(self, item):
        self.dut.i_record.value = item.record
        self.dut.i_tready.value = item.tready


class StreamMonitor(CycleMonitor):
    """Samples tdata, tkeep, tvalid and the drop pulses at the end of every driven cycle."""

    def unsampled(self, item):
        return Observation(item, None, None, None, None)

    def sample(self, item):
        dut = self.dut
        cycle = item.cycle
        tdata = read(dut.o_tdata, "o_tdata", cycle)
        tkeep = read(dut.o_tkeep, "o_tkeep", cycle)
        tvalid = read(dut.o_tvalid, "o_tvalid", cycle)
        drop = read(dut.o_drop, "o_drop", cycle)
        return Observation(item, tdata, tkeep, tvalid, drop)


class StreamPredictor(uvm_subscriber):
    """Turns each offered tone result into the record slot that the specification lays out."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def write(self, observation):
        item = observation.item
        if item.kind != "run":
            return
        records = [None if fields is None else expected_record(tone, *fields)
                   for tone, fields in enumerate(item.arrivals)]
        self.ap.write((item.cycle, records))


class StreamScoreboard(uvm_subscriber):
    """Keeps the records owed per tone and checks the stream rules, the order of the slots
    and every drop in each cycle. The run's verdict is given when its drain ends."""

    def build_phase(self):
        self.context = ConfigDB().get(self, "", "CONTEXT")
        self.expected = uvm_tlm_analysis_fifo("expected", self)
        self.expected_port = uvm_get_port("expected_port", self)
        self.expected_export = self.expected.analysis_export
        self.tones = tone_count()
        self.sent = [0] * self.tones
        self.drops = None

    def connect_phase(self):
        self.expected_port.connect(self.expected.get_export)

    def start_run(self):
        self.errors = []
        self.waiting = [[] for _ in range(self.tones)]
        self.run_drops = [0] * self.tones
        self.pending_drop = [None] * self.tones
        self.transfers = 0
        self.previous = None

    def write(self, observation):
        item = observation.item
        if item.kind != "run":
            return
        if item.first:
            self.start_run()
        got, expected = self.expected_port.try_get()
        assert got and expected[0] == item.cycle, (
            f"{self.context.name}: no reference for cycle {item.cycle}"
        )
        cycle, arrivals = expected
        errors = self.errors
        waiting = self.waiting
        pending_drop = self.pending_drop
        tdata = observation.tdata
        tkeep = observation.tkeep
        tvalid = observation.tvalid
        drop = observation.drop
        tready = item.tready
        previous = self.previous
        # Stream rules
        if tvalid != int(tkeep != 0):
            errors.append(f"cycle {cycle}: tvalid {tvalid} with tkeep {tkeep:#x}")
        if previous is not None and previous[0] and not previous[1]:
            if (tdata, tkeep) != previous[2]:
                errors.append(f"cycle {cycle}: transfer changed while stalled")
        # Drops are reported one cycle after the record that found no room
        for tone in range(self.tones):
            if (drop >> tone) & 1:
                if pending_drop[tone] is None:
                    errors.append(f"cycle {cycle}: tone {tone} drop without an arrival")
                else:
                    record, in_flight = pending_drop[tone]
                    waiting[tone].remove(record)
                    self.run_drops[tone] += 1
                    if in_flight < STAGING:
                        errors.append(f"cycle {cycle}: tone {tone} dropped a record with "
                                      f"{in_flight} waiting, staging holds {STAGING}")
            pending_drop[tone] = None
        # Accepted slots leave in order
        if tvalid and tready:
            self.transfers += 1
            for tone in range(self.tones):
                keep = (tkeep >> (KEEP_W * tone)) & 0xFFFF
                slot = (tdata >> (RECORD_W * tone)) & ((1 << RECORD_W) - 1)
                if keep not in (0, 0xFFFF):
                    errors.append(f"cycle {cycle}: tone {tone} partial keep {keep:#x}")
                if keep:
                    if not waiting[tone]:
                        errors.append(f"cycle {cycle}: tone {tone} record with none owed")
                    elif slot != waiting[tone][0]:
                        errors.append(f"cycle {cycle}: tone {tone} record {slot:#x}, "
                                      f"expected {waiting[tone][0]:#x}")
                    else:
                        waiting[tone].pop(0)
                elif slot:
                    errors.append(f"cycle {cycle}: tone {tone} empty slot with data")
        for tone in range(self.tones):
            if arrivals[tone] is not None:
                pending_drop[tone] = (arrivals[tone], len(waiting[tone]))
                waiting[tone].append(arrivals[tone])
                self.sent[tone] += 1
        self.previous = (tvalid, tready, (tdata, tkeep))
        if item.last:
            self.finish_run()
            item.done.set()

    def finish_run(self):
        name = self.context.name
        errors = self.errors
        for tone in range(self.tones):
            if self.waiting[tone]:
                errors.append(f"tone {tone}: {len(self.waiting[tone])} records never left")
        print(f"{name}: {self.transfers} transfers, records per tone {self.sent}, "
              f"drops {self.run_drops}")
        for line in errors[:20]:
            print(f"{name}: MISMATCH {line}")
        assert not errors, f"{name}: {len(errors)} mismatches"
        self.drops = self.run_drops


class StreamEnv(CycleEnv):
    driver_class = StreamDriver
    monitor_class = StreamMonitor
    predictor_class = StreamPredictor
    scoreboard_class = StreamScoreboard


class StreamTest(CycleTest):
    env_class = StreamEnv
