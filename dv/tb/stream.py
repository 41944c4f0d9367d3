"""Result stream agent: an AxiStreamSink takes the transfers, a monitor publishes records."""

import logging

from cocotbext.axi import AxiStreamSink
from pyuvm import uvm_agent, uvm_analysis_port, uvm_monitor, uvm_transaction

from axil_ports import PortBus
from model import regmap as rm
from tb.common import value_of

SLOT_BYTES = 16


class ResultItem(uvm_transaction):
    """One record taken from its tone's slot of a stream transfer."""

    def __init__(self, cycle, tone, record):
        super().__init__("result")
        self.cycle = cycle
        self.tone = tone
        self.record = record


class ResultMonitor(uvm_monitor):
    """Checks the handshake on the pins and publishes the records of every
    transfer in the cycle that takes it. The sink drives tready and keeps the
    transfers in its own queue, which the bench empties where it checks."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.transfers = []
        self.ready_low = False
        self._held = None

    def bind(self, dut, n_tones, errors, released):
        self.dut = dut
        self.n_tones = n_tones
        self.errors = errors
        self.released = released
        self.slots = len(dut.o_res_tdata) // (8 * SLOT_BYTES)
        self.tvalid = dut.o_res_tvalid
        self.tready = dut.i_res_tready
        stream = PortBus(dut, "res", tdata=dut.o_res_tdata, tkeep=dut.o_res_tkeep,
                         tvalid=dut.o_res_tvalid, tready=dut.i_res_tready)
        self.sink = AxiStreamSink(stream, dut.i_clk, dut.i_rst_n, reset_active_level=False)
        logging.getLogger(f"cocotb.{dut._name}.res").setLevel(logging.WARNING)

    def new_epoch(self):
        self.ready_low = False
        self.transfers = []

    def sample(self, cycle):
        dut = self.dut
        release = self.released()
        valid = value_of(self.tvalid)
        ready = value_of(self.tready)
        if ready == 0 and release is not None and cycle > release:
            self.ready_low = True
        # A transfer is held only out of reset, and reset may withdraw it
        if release is None or cycle <= release:
            self._held = None
            return
        if valid == 1 and ready == 1:
            keep = value_of(dut.o_res_tkeep)
            self.transfers.append((cycle, None if keep is None else bin(keep).count("1") // SLOT_BYTES))
            self.publish(cycle, value_of(dut.o_res_tdata), keep)
        if self._held is not None:
            if valid != 1 or (value_of(dut.o_res_tdata), value_of(dut.o_res_tkeep)) != self._held:
                self.errors.append(f"cycle {cycle}: result transfer changed before it was accepted")
            self._held = None
        if valid == 1 and ready == 0:
            self._held = (value_of(dut.o_res_tdata), value_of(dut.o_res_tkeep))

    def publish(self, cycle, data, keep):
        """Split a transfer into records, check the slot rules and publish each record."""
        if data is None or keep is None:
            self.errors.append(f"cycle {cycle}: result transfer with unknown tdata or tkeep")
            return
        full = (1 << SLOT_BYTES) - 1
        for tone in range(self.slots):
            slot_keep = keep >> (SLOT_BYTES * tone) & full
            slot = data >> (8 * SLOT_BYTES * tone) & ((1 << (8 * SLOT_BYTES)) - 1)
            if slot_keep == full:
                if tone >= self.n_tones:
                    self.errors.append(f"cycle {cycle}: slot {tone} of an absent tone is filled")
                    continue
                self.ap.write(ResultItem(cycle, tone, rm.Record.unpack(slot)))
            elif slot_keep:
                self.errors.append(f"cycle {cycle}: slot {tone} has a partial tkeep")
            elif slot:
                self.errors.append(f"cycle {cycle}: unfilled slot {tone} has nonzero tdata")
        if not keep:
            self.errors.append(f"cycle {cycle}: transfer with no filled slot")

    def frames(self):
        """Transfers the sink holds, taken out of it."""
        taken = []
        while not self.sink.empty():
            taken.append(self.sink.recv_nowait(compact=False))
        return taken


class ResultAgent(uvm_agent):
    def build_phase(self):
        self.monitor = ResultMonitor("monitor", self)

    def bind(self, dut, n_tones, errors, released):
        self.monitor.bind(dut, n_tones, errors, released)

    @property
    def sink(self):
        return self.monitor.sink
