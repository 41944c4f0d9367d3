"""Sequencer and decoder environments on the system harness."""

import logging
import sys
from pathlib import Path
from types import SimpleNamespace

from cocotb.triggers import Event
from pyuvm import uvm_subscriber

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "top"))

from env import EtqEnv  # noqa: E402
from dec.tb.agents import MAX_SOURCES, RecordSource, SourceRecord  # noqa: E402
from dec.tb.env import DecEnv  # noqa: E402
from axil_ports import PortBus  # noqa: E402

AXIL_SIGNALS = ("awaddr", "awprot", "awvalid", "awready", "wdata", "wstrb", "wvalid", "wready", "bresp",
                "bvalid", "bready", "araddr", "arprot", "arvalid", "arready", "rdata", "rresp", "rvalid",
                "rready")
STREAM_SIGNALS = ("tdata", "tkeep", "tvalid", "tready")
TAPPED_SOURCE = 0


def block_names(block):
    """Names of one block's reset, register port and interrupt on the harness."""
    names = {"i_rst_n": f"i_{block}_rst_n", "o_irq": f"o_{block}_irq"}
    for signal in AXIL_SIGNALS:
        for side in ("i", "o"):
            names[f"{side}_s_axil_{signal}"] = f"{side}_{block}_s_axil_{signal}"
    return names


class PortView:
    """The harness seen with one block's port names, so that the agents written
    for etq_top or etq_dec_harness bind to it unchanged. Names in `constants`
    read as a fixed value and ignore writes."""

    def __init__(self, dut, names, constants=None):
        self._dut = dut
        self._names = names
        self._constants = {name: SimpleNamespace(value=value) for name, value in (constants or {}).items()}

    def __getattr__(self, name):
        if name in self._constants:
            return self._constants[name]
        return getattr(self._dut, self._names.get(name, name))


def sequencer_view(dut):
    names = block_names("seq")
    names["i_res_tready"] = "o_res_tready"
    return PortView(dut, names)


def decoder_view(dut, n_src):
    names = block_names("dec")
    for signal in STREAM_SIGNALS:
        names[f"s{TAPPED_SOURCE}_{signal}"] = f"o_res_{signal}"
    absent = {f"s{source}_{signal}": 0 for source in range(n_src, MAX_SOURCES) for signal in STREAM_SIGNALS}
    return PortView(dut, names, absent)


class NoSink:
    """Stands in for the result sink: the decoder, not the testbench, takes the stream."""

    def empty(self):
        return True

    def count(self):
        return 0


class SequencerInput:
    """Stands in for the source agent of input 0, which the sequencer drives."""

    def idle(self):
        return True

    def send_transfer(self, data, keep):
        raise RuntimeError("input 0 carries the sequencer's stream, no agent sends on it")


class SequencerEnv(EtqEnv):
    """The sequencer's environment with a passive result monitor."""

    def connect_phase(self):
        monitor = self.results.monitor

        # Bind the monitor without its sink, which would drive tready
        def bind(dut, n_tones, errors, released):
            monitor.dut = dut
            monitor.n_tones = n_tones
            monitor.errors = errors
            monitor.released = released
            monitor.slots = len(dut.o_res_tdata) // 128
            monitor.tvalid = dut.o_res_tvalid
            monitor.tready = dut.i_res_tready
            monitor.sink = NoSink()

        self.results.bind = bind
        super().connect_phase()


class TapBoard(uvm_subscriber):
    """Keeps the records that the decoder took on input 0, per slot."""

    def build_phase(self):
        self.records = {}

    def write(self, item):
        if isinstance(item, SourceRecord) and item.source == TAPPED_SOURCE:
            self.records.setdefault(item.slot, []).append(item)


class DecoderEnv(DecEnv):
    """The decoder's environment with agents on inputs 1 to 4 and a monitor on all five."""

    def build_phase(self):
        super().build_phase()
        self.tap_board = TapBoard("tap_board", self)

    def connect_phase(self):
        driver = self.sources.driver
        driver.bind = lambda dut, clock, n_src, n_slots: self.bind_agents(driver, dut, clock, n_src, n_slots)
        super().connect_phase()
        self.sources.monitor.ap.connect(self.tap_board.analysis_export)

    @staticmethod
    def bind_agents(driver, dut, clock, n_src, n_slots):
        """Bind the source driver as its own bind does, with no source on input 0."""
        driver.dut = dut
        driver.clock = clock
        driver.n_slots = n_slots
        driver.sources = [SequencerInput()]
        for source in range(1, n_src):
            bus = PortBus(dut, f"s{source}", **{signal: getattr(dut, f"s{source}_{signal}")
                                                for signal in STREAM_SIGNALS})
            logging.getLogger(f"cocotb.{dut._name}.s{source}").setLevel(logging.WARNING)
            driver.sources.append(RecordSource(bus, dut.i_clk))
        driver.pending = []
        driver.sequence = 0
        driver.wake = Event()
        driver.sent = 0
        driver.records_sent = 0

    async def finish(self, name, sequencer_transfers):
        """Check as the decoder's own tests do. The transfers that the sequencer's
        monitor saw count as sent on input 0."""
        self.sources.driver.sent += sequencer_transfers
        return await super().finish(name)
