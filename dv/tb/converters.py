"""Converter agents: ADC lines driven from a stimulus model, DAC channels observed."""

import numpy as np
from pyuvm import uvm_agent, uvm_analysis_port, uvm_component, uvm_monitor, uvm_transaction

from model import regmap as rm
from tb.common import value_of

WORD_BITS = 128


def pack_samples(samples):
    """The word of eight integer samples, packed as regmap.pack_word packs it."""
    fields = (np.asarray(samples, dtype=np.int64) & 0xFFFF).astype("<u2")
    return int.from_bytes(fields.tobytes(), "little")


class AdcItem(uvm_transaction):
    """The ADC port in one cycle: packed words of every line, tvalid and tready."""

    def __init__(self, cycle, tdata, tvalid, tready):
        super().__init__("adc")
        self.cycle = cycle
        self.tdata = tdata
        self.tvalid = tvalid
        self.tready = tready

    def word(self, line):
        return None if self.tdata is None else rm.unpack_word(self.tdata >> (WORD_BITS * line))


class DacItem(uvm_transaction):
    """The DAC port in one cycle: packed words of every channel, tvalid and tready."""

    def __init__(self, cycle, tdata, tvalid, tready):
        super().__init__("dac")
        self.cycle = cycle
        self.tdata = tdata
        self.tvalid = tvalid
        self.tready = tready

    def word(self, channel):
        return None if self.tdata is None else rm.unpack_word(self.tdata >> (WORD_BITS * channel))


class AdcDriver(uvm_component):
    """Drives each cycle's ADC word from the stimulus model.

    While the timebase runs, the word of cycle k holds the samples of the word
    that the timebase reads in cycle k, so port alignment is the model's. Out of
    a run the data is zero and tvalid follows `idle_valid` (all lines by default)."""

    def bind(self, dut, n_lines, stimulus, timebase):
        self.dut = dut
        self.n_lines = n_lines
        self.stimulus = stimulus
        self.timebase = timebase
        self.idle_valid = None

    def idle(self):
        self.dut.i_adc_tdata.value = 0
        self.dut.i_adc_tvalid.value = (1 << self.n_lines) - 1

    def drive(self, following):
        timebase = self.timebase()
        if timebase.run_at(following) is not None:
            word = timebase.word(following)
            value = 0
            valid = 0
            for line in range(self.n_lines):
                value |= pack_samples(self.stimulus.port_word(line, word)) << (WORD_BITS * line)
                valid |= int(self.stimulus.word_valid(line, word)) << line
        else:
            value = 0
            valid = (1 << self.n_lines) - 1 if self.idle_valid is None else self.idle_valid(following)
        self.dut.i_adc_tdata.value = value
        self.dut.i_adc_tvalid.value = valid


class AdcMonitor(uvm_monitor):
    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def bind(self, dut):
        self.dut = dut
        self.pins = (dut.i_adc_tdata, dut.i_adc_tvalid, dut.o_adc_tready)

    def sample(self, cycle):
        tdata, tvalid, tready = self.pins
        self.ap.write(AdcItem(cycle, value_of(tdata), value_of(tvalid), value_of(tready)))


class AdcAgent(uvm_agent):
    def build_phase(self):
        self.driver = AdcDriver("driver", self)
        self.monitor = AdcMonitor("monitor", self)

    def bind(self, dut, n_lines, stimulus, timebase):
        self.driver.bind(dut, n_lines, stimulus, timebase)
        self.monitor.bind(dut)


class DacReadyDriver(uvm_component):
    """Drives DAC tready from `ready(cycle)` when one is given, and records the
    channels held off in each cycle."""

    def bind(self, dut, n_drive):
        self.dut = dut
        self.n_drive = n_drive
        self.ready = None
        self.stall = {}

    def idle(self):
        self.dut.i_dac_tready.value = (1 << self.n_drive) - 1

    def drive(self, following):
        if self.ready is None:
            return
        ready = self.ready(following)
        self.dut.i_dac_tready.value = ready
        for channel in range(self.n_drive):
            if not ready >> channel & 1:
                self.stall.setdefault(channel, []).append(following)


class DacMonitor(uvm_monitor):
    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def bind(self, dut):
        self.dut = dut
        self.pins = (dut.o_dac_tdata, dut.o_dac_tvalid, dut.i_dac_tready)

    def sample(self, cycle):
        tdata, tvalid, tready = self.pins
        self.ap.write(DacItem(cycle, value_of(tdata), value_of(tvalid), value_of(tready)))


class DacAgent(uvm_agent):
    def build_phase(self):
        self.driver = DacReadyDriver("driver", self)
        self.monitor = DacMonitor("monitor", self)

    def bind(self, dut, n_drive):
        self.driver.bind(dut, n_drive)
        self.monitor.bind(dut)
