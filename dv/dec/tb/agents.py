"""Agents on the decoder's ports: result-stream sources, the record sink and the reset monitor."""

import heapq
import logging

import cocotb
from cocotb.triggers import Event, First, RisingEdge, ValueChange
from cocotbext.axi import AxiStreamSink, AxiStreamSource
from pyuvm import uvm_agent, uvm_analysis_port, uvm_component, uvm_driver, uvm_monitor, uvm_transaction

from axil_ports import PortBus
from dec.tb.regs import RECORD_BITS, SLOT_KEEP_BITS
from tb.common import value_of

MAX_SOURCES = 7
RECORD_MASK = (1 << RECORD_BITS) - 1


ONE_BITS = str.maketrans("HLXZUW-xzuw", "10000000000")


def source_port(dut, source, name):
    return getattr(dut, f"s{source}_{name}")


def ones(handle):
    """Bits of a vector that read 1, with X and Z as 0."""
    return int(str(handle.value).translate(ONE_BITS), 2)


class SourceRecord(uvm_transaction):
    """One filled slot of a transfer taken from a source."""

    def __init__(self, cycle, source, slot, record):
        super().__init__("source_record")
        self.cycle = cycle
        self.source = source
        self.slot = slot
        self.record = record
        self.seq = record >> 96 & 0xFFFF
        self.state = record >> 116 & 1
        self.aborted = record >> 119 & 1


class OutputRecord(uvm_transaction):
    """One record taken from the decoder's output stream."""

    def __init__(self, cycle, value, last):
        super().__init__("output_record")
        self.cycle = cycle
        self.value = value
        self.last = last


class RecordSource(AxiStreamSource):
    """AxiStreamSource that offers one whole transfer per queued item, driven
    from packed words. The stock source walks every byte lane in Python, which
    took most of the run time with 256-lane transfers."""

    def send_transfer(self, data, keep):
        self.queue.put_nowait((data, keep))
        self.idle_event.clear()
        self.active_event.set()
        self.queue_occupancy_frames += 1

    async def _run(self):
        offered = False
        self.active = False
        clock_edge_event = RisingEdge(self.clock)
        while True:
            await clock_edge_event
            if offered and not self.bus.tready.value:
                continue
            offered = False
            if not self.queue.empty() and not self.pause:
                data, keep = self.queue.get_nowait()
                self.dequeue_event.set()
                self.queue_occupancy_frames -= 1
                self.bus.tdata.value = data
                self.bus.tkeep.value = keep
                self.bus.tvalid.value = 1
                self.active = True
                offered = True
                continue
            self.bus.tvalid.value = 0
            self.active = False
            if self.queue.empty():
                self.idle_event.set()
                self.active_event.clear()
                await self.active_event.wait()


class SourceDriver(uvm_driver):
    """One AxiStreamSource per source, fed with the transfers of a Schedule,
    each sent so that it is offered in its planned cycle or as soon after as the
    source can. The sources are not reset with the decoder: like the sequencer's
    stream, they hold what they offer while tready is low."""

    IDLE_POLL = 8

    def build_phase(self):
        self.generation = 0
        self.target = None

    def bind(self, dut, clock, n_src, n_slots):
        self.dut = dut
        self.clock = clock
        self.n_slots = n_slots
        self.sources = []
        for source in range(n_src):
            bus = PortBus(dut, f"s{source}", tdata=source_port(dut, source, "tdata"),
                          tkeep=source_port(dut, source, "tkeep"), tvalid=source_port(dut, source, "tvalid"),
                          tready=source_port(dut, source, "tready"))
            logging.getLogger(f"cocotb.{dut._name}.s{source}").setLevel(logging.WARNING)
            self.sources.append(RecordSource(bus, dut.i_clk))
        # Absent sources offer nothing
        for source in range(n_src, MAX_SOURCES):
            source_port(dut, source, "tvalid").value = 0
            source_port(dut, source, "tdata").value = 0
            source_port(dut, source, "tkeep").value = 0
        self.pending = []
        self.sequence = 0
        self.wake = Event()
        self.sent = 0
        self.records_sent = 0

    def play(self, schedule, offset=0):
        """Queue every transfer of a Schedule, its cycles moved by `offset`."""
        for cycle, source, slots in schedule.items():
            heapq.heappush(self.pending, (cycle + offset, self.sequence, source, slots))
            self.sequence += 1
        self.wake.set()

        # Replace a sender that sleeps past the new first transfer
        if self.target is not None and self.pending and self.pending[0][0] - 1 < self.target:
            self.start_sender()

    @staticmethod
    def transfer(slots):
        """tdata and tkeep of a transfer: all keep bits of a filled slot set."""
        data = keep = 0
        for slot, record in slots.items():
            data |= (record & RECORD_MASK) << (RECORD_BITS * slot)
            keep |= ((1 << SLOT_KEEP_BITS) - 1) << (SLOT_KEEP_BITS * slot)
        return data, keep

    async def run_phase(self):
        self.start_sender()

    def start_sender(self):
        """Start a sender task. One that `play` replaced ends when it wakes."""
        self.generation += 1
        cocotb.start_soon(self.send(self.generation))

    async def send(self, generation):
        clock = self.clock
        while generation == self.generation:
            if not self.pending:
                self.target = None
                self.wake.clear()
                await self.wake.wait()
                continue
            # The source drives a frame after the edge that follows the send
            due = self.pending[0][0] - 1
            now = clock.edge()
            if due > now:
                self.target = due
                await clock.past(due)
                continue
            self.target = None
            while self.pending and self.pending[0][0] - 1 <= now:
                _, _, source, slots = heapq.heappop(self.pending)
                self.sources[source].send_transfer(*self.transfer(slots))
                self.sent += 1
                self.records_sent += len(slots)

    def idle(self):
        return not self.pending and all(source.idle() for source in self.sources)

    async def wait_idle(self):
        if not self.idle():
            await self.clock.poll(self.IDLE_POLL, self.idle)


class SourceMonitor(uvm_monitor):
    """Samples the source ports in every cycle in which one of them offers a
    transfer, publishes each filled slot of each transfer taken, and checks that
    tready is high whenever a transfer is offered out of reset."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.transfers = 0
        self.records = 0
        self.last_transfer = None
        self.watched = {}

    def watch(self, keys):
        """Keep the cycle in which each (source, slot, seq) in `keys` is taken."""
        for key in keys:
            self.watched[key] = None

    def bind(self, dut, clock, n_src, n_slots, control, errors):
        self.dut = dut
        self.clock = clock
        self.n_src = n_src
        self.n_slots = n_slots
        self.control = control
        self.errors = errors
        self.valid = [source_port(dut, s, "tvalid") for s in range(n_src)]
        self.ready = [source_port(dut, s, "tready") for s in range(n_src)]
        self.data = [source_port(dut, s, "tdata") for s in range(n_src)]
        self.keep = [source_port(dut, s, "tkeep") for s in range(n_src)]
        self.offers = dut.src_tvalid

    async def run_phase(self):
        clock = self.dut.i_clk

        # Follow the harness' gathered tvalid of the used sources, one signal for all
        offers = self.offers
        while True:
            if not ones(offers):
                await ValueChange(offers)
                continue
            await RisingEdge(clock)
            cycle = self.clock.edge()
            offered = ones(offers)
            for source in range(self.n_src):
                if not offered >> source & 1:
                    continue
                ready = value_of(self.ready[source])
                if ready != 1:
                    if self.control.ready_expected(cycle) and value_of(self.dut.i_rst_n) == 1:
                        self.errors.append(f"cycle {cycle}: source {source} offers a transfer and tready is low")
                    continue
                self.publish(cycle, source)

    def publish(self, cycle, source):
        data = value_of(self.data[source])
        keep = value_of(self.keep[source])
        if data is None or keep is None:
            self.errors.append(f"cycle {cycle}: source {source} transfer with unknown tdata or tkeep")
            return
        self.transfers += 1
        self.last_transfer = cycle
        for slot in range(self.n_slots):
            if keep >> (SLOT_KEEP_BITS * slot) & 1:
                self.records += 1
                item = SourceRecord(cycle, source, slot, data >> (RECORD_BITS * slot) & RECORD_MASK)
                if (source, slot, item.seq) in self.watched:
                    self.watched[(source, slot, item.seq)] = cycle
                self.ap.write(item)


class SourceAgent(uvm_agent):
    """Driver and monitor of every result-stream input."""

    def build_phase(self):
        self.driver = SourceDriver("driver", self)
        self.monitor = SourceMonitor("monitor", self)

    def bind(self, dut, clock, n_src, n_slots, control, errors):
        self.driver.bind(dut, clock, n_src, n_slots)
        self.monitor.bind(dut, clock, n_src, n_slots, control, errors)


def ready_pattern(kind="always", rng=None, low=0.5, stall=0, period=0):
    """tready patterns of the sink, as pause generators (True holds tready low).

    always: never paused. random: paused with probability `low` in each cycle.
    stall: paused for `stall` cycles, then ready. bursts: paused for `stall`
    cycles in every `period`."""
    if kind == "always":
        return None

    def generate():
        cycle = 0
        while True:
            if kind == "random":
                yield bool(rng.random() < low)
            elif kind == "stall":
                yield cycle < stall
            elif kind == "bursts":
                yield cycle % period < stall
            else:
                raise ValueError(f"unknown ready pattern {kind}")
            cycle += 1
    return generate()


class RecordMonitor(uvm_monitor):
    """Samples the output stream in every cycle in which o_rec_tvalid is high,
    publishes each record taken, and checks the handshake: tlast with every
    record, tvalid and tdata held until taken."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.records = []
        self.ready_low = 0
        self.sink_frames = 0

    def bind(self, dut, clock, sink, control, errors):
        self.dut = dut
        self.clock = clock
        self.sink = sink
        self.control = control
        self.errors = errors

    async def run_phase(self):
        dut = self.dut
        held = None
        while True:
            if value_of(dut.o_rec_tvalid) != 1:
                if held is not None and self.control.out_of_reset(self.clock.edge()):
                    self.errors.append(f"cycle {self.clock.edge()}: record withdrawn before it was taken")
                held = None
                await ValueChange(dut.o_rec_tvalid)
                continue
            await RisingEdge(dut.i_clk)
            cycle = self.clock.edge()
            valid = value_of(dut.o_rec_tvalid)
            ready = value_of(dut.i_rec_tready)
            if not self.control.out_of_reset(cycle):
                held = None
                continue
            data = value_of(dut.o_rec_tdata)
            if held is not None and (valid != 1 or data != held):
                self.errors.append(f"cycle {cycle}: record changed before it was taken")
            held = None
            if valid != 1:
                continue
            if ready == 1:
                last = value_of(dut.o_rec_tlast)
                if data is None:
                    self.errors.append(f"cycle {cycle}: record with unknown tdata")
                    continue
                if last != 1:
                    self.errors.append(f"cycle {cycle}: record without tlast")
                item = OutputRecord(cycle, data, last)
                self.records.append(item)
                self.ap.write(item)
                # Keep the sink's queue short, it holds the same transfers
                while not self.sink.empty():
                    self.sink.recv_nowait()
                    self.sink_frames += 1
            else:
                self.ready_low += 1
                held = data


class RecordAgent(uvm_agent):
    """cocotbext-axi's AxiStreamSink drives tready with a pattern, and the
    monitor publishes the records."""

    def build_phase(self):
        self.monitor = RecordMonitor("monitor", self)

    def bind(self, dut, clock, control, errors):
        bus = PortBus(dut, "rec", tdata=dut.o_rec_tdata, tvalid=dut.o_rec_tvalid, tlast=dut.o_rec_tlast,
                      tready=dut.i_rec_tready)
        logging.getLogger(f"cocotb.{dut._name}.rec").setLevel(logging.WARNING)
        self.sink = AxiStreamSink(bus, dut.i_clk, dut.i_rst_n, reset_active_level=False)
        self.monitor.bind(dut, clock, self.sink, control, errors)

    def set_ready(self, kind="always", **options):
        pattern = ready_pattern(kind, **options)
        if pattern is None:
            self.sink.clear_pause_generator()
            self.sink.pause = False
        else:
            self.sink.set_pause_generator(pattern)


class ResetMonitor(uvm_component):
    """Follows i_rst_n and checks that every ready and valid output is low in
    each cycle that follows a reset edge, and that source tready is high from
    the next cycle on and does not change until the next reset."""

    QUIET = ("o_s_axil_awready", "o_s_axil_wready", "o_s_axil_arready", "o_s_axil_bvalid",
             "o_s_axil_rvalid", "o_rec_tvalid", "o_irq")

    def bind(self, dut, clock, n_src, errors):
        self.dut = dut
        self.clock = clock
        self.n_src = n_src
        self.errors = errors
        self.reset_edges = set()
        self.last_reset = None
        self.resets = 0
        self.wake = Event()

    def out_of_reset(self, cycle):
        """Whether outputs of `cycle` follow no reset edge."""
        return self.last_reset is not None and cycle > self.last_reset + 1

    def ready_expected(self, cycle):
        return self.out_of_reset(cycle)

    def notify(self):
        """Called when the testbench asserts i_rst_n, to watch every cycle."""
        self.wake.set()

    def check_quiet(self, cycle):
        dut = self.dut
        for name in self.QUIET:
            if value_of(getattr(dut, name)) != 0:
                self.errors.append(f"cycle {cycle}: {name} is not low after a reset edge")
        for source in range(MAX_SOURCES):
            if value_of(source_port(dut, source, "tready")) != 0:
                self.errors.append(f"cycle {cycle}: s{source}_tready is not low after a reset edge")

    def check_ready(self, cycle):
        for source in range(MAX_SOURCES):
            value = value_of(source_port(self.dut, source, "tready"))
            expected = 1 if source < self.n_src else 0
            if value != expected:
                self.errors.append(f"cycle {cycle}: s{source}_tready is {value} out of reset, expected {expected}")

    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            cycle = self.clock.edge()
            if self.last_reset is not None and cycle - 1 == self.last_reset:
                self.check_quiet(cycle)
            if value_of(dut.i_rst_n) != 1:
                if self.last_reset is None or cycle - 1 != self.last_reset:
                    self.resets += 1
                self.reset_edges.add(cycle)
                self.last_reset = cycle
                continue
            if self.last_reset is None:
                continue
            if cycle == self.last_reset + 2:
                self.check_ready(cycle)
                await self.watch_ready()

    async def watch_ready(self):
        """Sleep until reset is asserted again, failing on any change of tready."""
        dut = self.dut
        self.wake.clear()
        readies = [ValueChange(source_port(dut, s, "tready")) for s in range(self.n_src)]
        while True:
            fired = await First(self.wake.wait(), *readies)
            if value_of(dut.i_rst_n) == 0 or self.wake.is_set():
                return
            if fired in readies:
                self.errors.append(f"cycle {self.clock.edge()}: a source tready changed out of reset")
