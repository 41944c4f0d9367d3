"""Pulse player agents: items, drivers and monitors of the player's ports."""

import numpy as np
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

from player_ref import ENV_WAIT, pack_env_word

RESET_CYCLES = 4
CLOCK_NS = 2
CMD_W = 60
TAG_MASK = (1 << 24) - 1
ENV_ADDR_BIT = 256
ENV_WRITE_BIT = 265
ENV_VALID_BIT = 266
ENV_DATA_MASK = (1 << ENV_ADDR_BIT) - 1
# Largest wait for an envelope access while idle
ACCESS_LIMIT = 64


def pack_cmd(word, offset, arg):
    return (1 << 59) | ((word & TAG_MASK) << 35) | ((offset & 7) << 32) | (arg & 0xFFFFFFFF)


def pack_start(offset, wave):
    return (1 << 7) | ((offset & 7) << 4) | (wave & 0xF)


def pack_waves(table):
    value = 0
    for index, item in enumerate(table):
        value |= item.pack() << (20 * index)
    return value


def pack_request(request):
    value = (1 << ENV_VALID_BIT) | (int(request.write) << ENV_WRITE_BIT)
    value |= (request.addr & 0x1FF) << ENV_ADDR_BIT
    if request.write:
        value |= pack_env_word(request.data)
    return value


def unpack_samples(value):
    return np.frombuffer(int(value).to_bytes(16, "little"), dtype="<i2").astype(np.int64)


def read_unsigned(handle, what, cycle):
    value = handle.value
    try:
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
    except ValueError as error:
        raise AssertionError(f"unknown bits on {what} in cycle {cycle}: {error}") from error


def read_or_none(handle):
    """Integer value of a port, or None while any bit is X or Z."""
    value = handle.value
    try:
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
    except ValueError:
        return None


class BenchClock(EdgeClock):
    """Edge-numbered clock of the player bench. Plan cycle k is driven right after
    edge origin + k."""

    def __init__(self, dut):
        super().__init__(dut, CLOCK_NS)
        # Edge after which the player is out of reset, known one edge ahead
        self.ready_edge = None

    def cycle(self):
        """Plan cycle of the latest edge, or None before the plan starts."""
        if self.origin is None:
            return None
        return self.edge() - self.origin

    async def to_cycle(self, cycle):
        """Wait for the edge of plan cycle `cycle`. Fails when that edge has passed."""
        while self.origin is None or self.cycle() < cycle:
            await RisingEdge(self.dut.i_clk)
        if self.cycle() != cycle:
            raise AssertionError(f"driver out of step: cycle {cycle} due, now in cycle {self.cycle()}")


# Items


class ResetItem(uvm_sequence_item):
    """Hold i_rst_n low for RESET_CYCLES edges and release it."""

    def __init__(self, name="reset"):
        super().__init__(name)


class ControlItem(uvm_sequence_item):
    """The timebase, starts, commands and waveform table of one plan cycle."""

    def __init__(self, name, cycle, word=0, running=False, preroll=False, stop=False, fb_start=0,
                 play=0, freq=0, phase=0, waves=None):
        super().__init__(name)
        self.cycle = cycle
        self.word = word
        self.running = running
        self.preroll = preroll
        self.stop = stop
        self.fb_start = fb_start
        self.play = play
        self.freq = freq
        self.phase = phase
        # Packed table, or None to keep the table on the port
        self.waves = waves
        self.idle = False


class ReadyItem(uvm_sequence_item):
    """DAC tready in one plan cycle."""

    def __init__(self, name, cycle, ready):
        super().__init__(name)
        self.cycle = cycle
        self.ready = ready


class EnvItem(uvm_sequence_item):
    """One envelope access, offered as the register file offers it.

    A load access is offered from the edge that ends reset until it is accepted,
    for ACCESS_LIMIT cycles at most. A plan access is offered from its cycle
    `not_before` on, and withdrawn after ENV_WAIT cycles or at the plan's
    last cycle."""

    def __init__(self, name, request, load=False, last_cycle=None):
        super().__init__(name)
        self.request = request
        self.load = load
        self.last_cycle = last_cycle
        self.waited = 0


# Transactions published by the monitors


class DacSample(uvm_transaction):
    """DAC port and event outputs after one edge."""

    def __init__(self, edge, reset_now, reset_before, tvalid, tdata, collision, stall):
        super().__init__("dac")
        self.edge = edge
        # i_rst_n as sampled by this edge and by the edge before
        self.reset_now = reset_now
        self.reset_before = reset_before
        self.tvalid = tvalid
        self.tdata = tdata
        self.collision = collision
        self.stall = stall


class EnvSample(uvm_transaction):
    """Envelope access port after one edge."""

    def __init__(self, edge, reset_now, reset_before, request, ready, bank_free, rsp_valid, rdata):
        super().__init__("env")
        self.edge = edge
        self.reset_now = reset_now
        self.reset_before = reset_before
        self.request = request
        self.ready = ready
        self.bank_free = bank_free
        self.rsp_valid = rsp_valid
        self.rdata = rdata


# Drivers


class ControlDriver(uvm_driver):
    """Drives reset, the timebase, the starts, the commands and the waveform table
    as the timebase, sequencer, branch unit and registers do."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")

    def idle_inputs(self):
        dut = self.dut
        dut.i_word.value = 0
        dut.i_running.value = 0
        dut.i_preroll.value = 0
        dut.i_stop.value = 0
        dut.i_fb_start.value = 0
        dut.i_play_cmd.value = 0
        dut.i_freq_cmd.value = 0
        dut.i_phase_cmd.value = 0

    async def run_phase(self):
        self.dut.i_rst_n.value = 0
        self.idle_inputs()
        self.dut.i_wave_table.value = 0
        while True:
            item = await self.seq_item_port.get_next_item()
            if isinstance(item, ResetItem):
                await self.reset()
            else:
                await self.clock.to_cycle(item.cycle)
                self.drive(item)
            self.seq_item_port.item_done()

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.i_clk)
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.clock.ready_edge = self.clock.edge() + 1
        await RisingEdge(dut.i_clk)

    def drive(self, item):
        dut = self.dut
        if item.idle:
            self.idle_inputs()
            return
        dut.i_word.value = item.word
        dut.i_running.value = int(item.running)
        dut.i_preroll.value = int(item.preroll)
        dut.i_stop.value = int(item.stop)
        dut.i_fb_start.value = item.fb_start
        dut.i_play_cmd.value = item.play
        dut.i_freq_cmd.value = item.freq
        dut.i_phase_cmd.value = item.phase
        if item.waves is not None:
            dut.i_wave_table.value = item.waves


class ReadyDriver(uvm_driver):
    """Drives DAC tready, high until the plan says otherwise."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")

    async def run_phase(self):
        self.dut.i_dac_tready.value = 1
        while True:
            item = await self.seq_item_port.get_next_item()
            await self.clock.to_cycle(item.cycle)
            self.dut.i_dac_tready.value = int(item.ready)
            self.seq_item_port.item_done()


class EnvDriver(uvm_driver):
    """Offers envelope accesses one at a time and records on each request when it
    was offered, accepted or withdrawn. The port is idle in every cycle without an
    offer."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")

    def idle(self):
        self.dut.i_env_req.value = 0

    def due(self, item):
        if item.load:
            return self.clock.ready_edge is not None and self.clock.edge() >= self.clock.ready_edge
        cycle = self.clock.cycle()
        return cycle is not None and (item.request.not_before <= cycle or cycle > item.last_cycle)

    async def run_phase(self):
        clk = self.dut.i_clk
        self.idle()
        item = None
        while True:
            if item is None:
                item = await self.seq_item_port.get_next_item()
                # Offer right after an edge only
                await RisingEdge(clk)
            while not self.due(item):
                self.idle()
                await RisingEdge(clk)
            if item.load:
                await self.load(item)
            else:
                await self.offer(item)
            self.seq_item_port.item_done()

            # Take the next access at the next edge, or leave the port idle
            await RisingEdge(clk)
            found, item = self.seq_item_port.try_next_item()
            if not found:
                self.idle()
                item = None

    async def load(self, item):
        """Offer a write while idle until it is accepted."""
        dut = self.dut
        request = item.request
        dut.i_env_req.value = pack_request(request)
        for _ in range(ACCESS_LIMIT):
            await ReadOnly()
            item.waited += 1
            if read_unsigned(dut.o_env_req_ready, "o_env_req_ready", f"load {request.addr}"):
                return
            await RisingEdge(dut.i_clk)
        raise AssertionError(f"{item.get_name()}: envelope write {request.addr} not accepted while idle")

    async def offer(self, item):
        """Offer a plan access for ENV_WAIT cycles at most, as the register file does."""
        dut = self.dut
        request = item.request
        if self.clock.cycle() > item.last_cycle:
            return
        request.presented = self.clock.cycle()
        dut.i_env_req.value = pack_request(request)
        while True:
            await ReadOnly()
            cycle = self.clock.cycle()
            if read_unsigned(dut.o_env_req_ready, "o_env_req_ready", cycle):
                request.accepted = cycle
                return
            if cycle - request.presented == ENV_WAIT - 1:
                request.withdrawn = cycle
                return
            if cycle >= item.last_cycle:
                return
            await RisingEdge(dut.i_clk)


# Monitors


class ResetFollower:
    """i_rst_n as sampled by the latest edge and by the edge before it.

    The value read after edge k is the one that edge k + 1 samples, because the
    drivers change i_rst_n right after an edge only."""

    def __init__(self, handle):
        self.handle = handle
        self.before = None
        self.now = None
        self.next = read_or_none(handle) == 0

    def advance(self):
        self.before, self.now = self.now, self.next
        self.next = read_or_none(self.handle) == 0

    @property
    def quiet(self):
        """Outputs must be at their reset values: reset sampled by two edges in a row."""
        return bool(self.now and self.before)

    @property
    def out_of_reset(self):
        return self.now is False


class DacMonitor(uvm_monitor):
    """Publishes the DAC port and the event outputs after every edge. Checks that
    they are zero in reset, and that tvalid is high and every bit is known out of it."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")
        self.ap = uvm_analysis_port("ap", self)

    async def run_phase(self):
        dut = self.dut
        await ReadOnly()
        reset = ResetFollower(dut.i_rst_n)
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            reset.advance()
            edge = self.clock.edge()
            where = f"edge {edge}" if self.clock.cycle() is None else f"cycle {self.clock.cycle()}"
            if reset.quiet:
                for name in ("o_dac_tvalid", "o_dac_tdata"):
                    value = read_unsigned(getattr(dut, name), name, "reset")
                    assert value == 0, f"{name} is {value:#x} during reset"
            if not reset.out_of_reset:
                continue
            tvalid = read_unsigned(dut.o_dac_tvalid, "o_dac_tvalid", where)
            assert tvalid == 1, f"o_dac_tvalid low in {where}"
            self.ap.write(DacSample(
                edge, reset.now, reset.before, tvalid,
                read_unsigned(dut.o_dac_tdata, "o_dac_tdata", where),
                read_unsigned(dut.o_collision, "o_collision", where),
                read_unsigned(dut.o_dac_stall, "o_dac_stall", where)))


class EnvMonitor(uvm_monitor):
    """Publishes the envelope access port after every edge out of reset. Checks that
    ready, the bank state and the response are low in reset and known out of it."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.clock = ConfigDB().get(self, "", "CLOCK")
        self.ap = uvm_analysis_port("ap", self)

    async def run_phase(self):
        dut = self.dut
        await ReadOnly()
        reset = ResetFollower(dut.i_rst_n)
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            reset.advance()
            edge = self.clock.edge()
            where = f"edge {edge}" if self.clock.cycle() is None else f"cycle {self.clock.cycle()}"
            if reset.quiet:
                for name in ("o_env_req_ready", "o_env_bank_free", "o_env_rsp_valid"):
                    value = read_unsigned(getattr(dut, name), name, "reset")
                    assert value == 0, f"{name} is {value:#x} during reset"
            if not reset.out_of_reset:
                continue
            request = read_unsigned(dut.i_env_req, "i_env_req", where)
            ready = read_unsigned(dut.o_env_req_ready, "o_env_req_ready", where)
            bank_free = read_unsigned(dut.o_env_bank_free, "o_env_bank_free", where)
            rsp_valid = read_unsigned(dut.o_env_rsp_valid, "o_env_rsp_valid", where)
            rdata = read_unsigned(dut.o_env_rsp_rdata, "o_env_rsp_rdata", where) if rsp_valid else None
            self.ap.write(EnvSample(edge, reset.now, reset.before, request, ready, bank_free, rsp_valid,
                                    rdata))


# Agents


class ControlAgent(uvm_agent):
    """Timebase, starts, commands and waveform table."""

    def build_phase(self):
        super().build_phase()
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = ControlDriver("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


class DacAgent(uvm_agent):
    """DAC port: tready driver and the monitor of the samples and events."""

    def build_phase(self):
        super().build_phase()
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = ReadyDriver("driver", self)
        self.monitor = DacMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


class EnvAgent(uvm_agent):
    """Envelope access port."""

    def build_phase(self):
        super().build_phase()
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = EnvDriver("driver", self)
        self.monitor = EnvMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
