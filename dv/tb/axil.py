"""AXI4-Lite agent: register items driven through cocotbext-axi, accesses observed on the pins."""

import logging
import warnings

from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiLiteMaster
from pyuvm import (uvm_agent, uvm_analysis_port, uvm_driver, uvm_monitor, uvm_sequence, uvm_sequence_item, uvm_sequencer,
                   uvm_transaction)

from axil_ports import axil_bus
from tb.common import value_of

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext.axi")

HANDSHAKE_LIMIT = 500
IN_FLIGHT = 32


class RegItem(uvm_sequence_item):
    """One register request. The driver fills in the results.

    Kinds: write, read, write_many and read_many go through the master; burst
    and raw_read drive the pins from the current cycle; wait idles for `data`
    cycles."""

    def __init__(self, name="reg", kind="write", addr=0, data=0, accesses=None, in_flight=IN_FLIGHT):
        super().__init__(name)
        self.kind = kind
        self.in_flight = in_flight
        self.addr = addr
        self.data = data
        self.accesses = list(accesses or [])
        self.resp = None
        self.results = []
        self.accepted = []
        self.error = None

    def __str__(self):
        if self.accesses:
            return f"{self.kind} of {len(self.accesses)}"
        return f"{self.kind} {self.addr:#07x} {self.data:#x}"


class RegAccess(uvm_transaction):
    """An access seen on the pins: a write (AW and W both taken), a write
    response, or a read from its AR handshake to its R handshake."""

    def __init__(self, kind, cycle, addr=None, data=None, resp=None, first=None):
        super().__init__(kind)
        self.kind = kind
        self.cycle = cycle
        self.addr = addr
        self.data = data
        self.resp = resp
        self.first = first


class RegSequence(uvm_sequence):
    """Runs one register item on the AXI4-Lite sequencer and returns it."""

    def __init__(self, item, name="reg_sequence"):
        super().__init__(name)
        self.item = item

    async def body(self):
        await self.start_item(self.item)
        await self.finish_item(self.item)


async def send(sequencer, item):
    """Run `item` on `sequencer` and raise what the driver raised."""
    await RegSequence(item).start(sequencer)
    if item.error is not None:
        raise item.error
    return item


def _drain(channel):
    """Take responses of accesses driven on the pins out of the master's queue."""
    while not channel.empty():
        channel.recv_nowait()


async def pin_read(dut, addr):
    """Offer a read on the pins from the current cycle and return after the edge that takes it."""
    dut.i_s_axil_araddr.value = addr
    dut.i_s_axil_arprot.value = 0
    dut.i_s_axil_arvalid.value = 1
    for _ in range(HANDSHAKE_LIMIT + 1):
        await RisingEdge(dut.i_clk)
        if value_of(dut.o_s_axil_arready) == 1:
            dut.i_s_axil_arvalid.value = 0
            return
    raise RuntimeError(f"read {addr:#07x} not accepted within {HANDSHAKE_LIMIT} cycles")


async def pin_write(dut, addr, data, every_edge=None):
    """Offer a write on the pins from the current cycle and return after the edge that takes
    the later of its AW and W. `every_edge` runs after each edge."""
    dut.i_s_axil_awaddr.value = addr
    dut.i_s_axil_awprot.value = 0
    dut.i_s_axil_awvalid.value = 1
    dut.i_s_axil_wdata.value = data & 0xFFFFFFFF
    dut.i_s_axil_wstrb.value = 0xF
    dut.i_s_axil_wvalid.value = 1
    aw_done = w_done = False
    for _ in range(HANDSHAKE_LIMIT + 1):
        await RisingEdge(dut.i_clk)
        if every_edge is not None:
            every_edge()
        if not aw_done and value_of(dut.o_s_axil_awready) == 1:
            aw_done = True
            dut.i_s_axil_awvalid.value = 0
        if not w_done and value_of(dut.o_s_axil_wready) == 1:
            w_done = True
            dut.i_s_axil_wvalid.value = 0
        if aw_done and w_done:
            return
    raise RuntimeError(f"write {addr:#07x} not accepted within {HANDSHAKE_LIMIT} cycles")


class AxilDriver(uvm_driver):
    """Carries out register items with an AxiLiteMaster, or on the pins."""

    def bind(self, dut, clock, monitor, reset_name="i_rst_n"):
        self.dut = dut
        self.clock = clock
        self.monitor = monitor
        self.master = AxiLiteMaster(axil_bus(dut), dut.i_clk, getattr(dut, reset_name), reset_active_level=False)
        logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            try:
                await self.execute(item)
            except Exception as error:
                item.error = error
            self.seq_item_port.item_done()

    async def execute(self, item):
        if item.kind == "write":
            response = await self.master.write(item.addr, (item.data & 0xFFFFFFFF).to_bytes(4, "little"))
            item.resp = int(response.resp)
        elif item.kind == "read":
            response = await self.master.read(item.addr, 4)
            item.data = int.from_bytes(response.data, "little")
            item.resp = int(response.resp)
        elif item.kind == "write_many":
            await self.write_many(item.accesses, item.in_flight)
        elif item.kind == "read_many":
            item.results = await self.read_many(item.accesses)
        elif item.kind == "burst":
            item.accepted = await self.write_burst(item.accesses)
        elif item.kind == "raw_read":
            item.data, item.resp = await self.raw_read(item.addr)
        elif item.kind == "wait":
            await ClockCycles(self.dut.i_clk, item.data)
        else:
            raise ValueError(f"unknown register item kind {item.kind}")

    async def write_many(self, writes, in_flight=IN_FLIGHT):
        """Writes in order through the master, up to `in_flight` at once."""
        pending = []
        for addr, data in writes:
            if len(pending) >= in_flight:
                await pending.pop(0).wait()
            pending.append(self.master.init_write(addr, (data & 0xFFFFFFFF).to_bytes(4, "little")))
        for event in pending:
            await event.wait()

    async def read_many(self, addrs):
        """Reads in order through the master, several in flight. Returns (data, resp) pairs."""
        pending = [self.master.init_read(addr, 4) for addr in addrs]
        results = []
        for event in pending:
            await event.wait()
            resp = event.data
            results.append((int.from_bytes(resp.data, "little"), int(resp.resp)))
        return results

    async def raw_read(self, addr):
        """One read driven on the pins from the current cycle."""
        dut = self.dut
        await pin_read(dut, addr)
        for _ in range(HANDSHAKE_LIMIT + 1):
            await RisingEdge(dut.i_clk)
            if value_of(dut.o_s_axil_rvalid) == 1 and value_of(dut.i_s_axil_rready) == 1:
                data, resp = value_of(dut.o_s_axil_rdata), value_of(dut.o_s_axil_rresp)
                break
        else:
            raise RuntimeError(f"read {addr:#07x} not answered within {HANDSHAKE_LIMIT} cycles")
        await RisingEdge(dut.i_clk)
        _drain(self.master.read_if.r_channel)
        return data, resp

    async def write_burst(self, writes):
        """Writes driven on the pins back to back, each offered in the cycle after the
        previous one is accepted. Returns the cycles of acceptance."""
        dut = self.dut
        accepted = []
        responses = self.monitor.responses
        for addr, data in writes:
            # The master's B queue holds two responses, so take them as they come
            await pin_write(dut, addr, data, lambda: _drain(self.master.write_if.b_channel))
            accepted.append(self.clock.edge())
        waited = 0
        while self.monitor.responses < responses + len(writes):
            await RisingEdge(dut.i_clk)
            _drain(self.master.write_if.b_channel)
            waited += 1
            if waited > HANDSHAKE_LIMIT:
                raise RuntimeError(f"{responses + len(writes) - self.monitor.responses} write responses missing"
                                   f" after {HANDSHAKE_LIMIT} cycles, bready {value_of(dut.i_s_axil_bready)}")
        await RisingEdge(dut.i_clk)
        _drain(self.master.write_if.b_channel)
        return accepted


class AxilMonitor(uvm_monitor):
    """Pairs the handshakes on the pins into accesses and publishes them."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.responses = 0
        self.clear()

    def bind(self, dut):
        self.dut = dut
        self.pins = {name: getattr(dut, name) for name in (
            "i_s_axil_awvalid", "o_s_axil_awready", "i_s_axil_awaddr", "i_s_axil_wvalid", "o_s_axil_wready",
            "i_s_axil_wdata", "o_s_axil_bvalid", "i_s_axil_bready", "o_s_axil_bresp", "i_s_axil_arvalid",
            "o_s_axil_arready", "i_s_axil_araddr", "o_s_axil_rvalid", "i_s_axil_rready", "o_s_axil_rdata",
            "o_s_axil_rresp")}

    def clear(self):
        """Forget handshakes not yet paired, as a reset does."""
        self._aw = []
        self._w = []
        self._ar = []

    def sample(self, cycle):
        pin = self.pins
        if value_of(pin["i_s_axil_awvalid"]) == 1 and value_of(pin["o_s_axil_awready"]) == 1:
            self._aw.append((cycle, value_of(pin["i_s_axil_awaddr"])))
        if value_of(pin["i_s_axil_wvalid"]) == 1 and value_of(pin["o_s_axil_wready"]) == 1:
            self._w.append((cycle, value_of(pin["i_s_axil_wdata"])))
        while self._aw and self._w:
            (aw_cycle, addr), (w_cycle, data) = self._aw.pop(0), self._w.pop(0)
            self.ap.write(RegAccess("write", max(aw_cycle, w_cycle), addr=addr, data=data))
        if value_of(pin["o_s_axil_bvalid"]) == 1 and value_of(pin["i_s_axil_bready"]) == 1:
            self.responses += 1
            self.ap.write(RegAccess("response", cycle, resp=value_of(pin["o_s_axil_bresp"])))
        if value_of(pin["i_s_axil_arvalid"]) == 1 and value_of(pin["o_s_axil_arready"]) == 1:
            self._ar.append((cycle, value_of(pin["i_s_axil_araddr"])))
        if value_of(pin["o_s_axil_rvalid"]) == 1 and value_of(pin["i_s_axil_rready"]) == 1 and self._ar:
            ar_cycle, addr = self._ar.pop(0)
            self.ap.write(RegAccess("read", cycle, addr=addr, data=value_of(pin["o_s_axil_rdata"]),
                                    resp=value_of(pin["o_s_axil_rresp"]), first=ar_cycle))


class AxilAgent(uvm_agent):
    """Sequencer, driver and monitor of one AXI4-Lite slave port."""

    def build_phase(self):
        self.seqr = uvm_sequencer("seqr", self)
        self.driver = AxilDriver("driver", self)
        self.monitor = AxilMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)

    def bind(self, dut, clock):
        self.monitor.bind(dut)
        self.driver.bind(dut, clock, self.monitor)
