"""Transaction model as the predictor of the top-level environment."""

from pyuvm import uvm_subscriber

from model import regmap as rm
from model.block import BlockModel
from model.timebase import Timebase


class ModelPredictor(uvm_subscriber):
    """Keeps the accesses seen on the register port, which are the model's
    inputs, and follows CTRL writes with the timebase so that the ADC driver
    knows which word the block reads in each cycle."""

    def build_phase(self):
        self.log = self.logger
        self.new_epoch()

    def new_epoch(self):
        self.writes = []
        self.write_resps = []
        self.reads = []
        self.timebase = Timebase()

    def write(self, access):
        if access.kind == "write":
            self.writes.append((access.cycle, access.addr, access.data))
            if access.addr == rm.REG_CTRL:
                self.timebase.ctrl(access.cycle, access.data)
                self.log.info(f"cycle {access.cycle}: CTRL write {access.data:#x} accepted")
        elif access.kind == "response":
            self.write_resps.append((access.cycle, access.resp))
        elif access.kind == "read":
            self.reads.append((access.first, access.cycle, access.addr, access.data, access.resp))

    def model(self, build, adc, horizon, dac_stall, res_stall):
        return BlockModel(build, self.writes, adc, horizon, dac_stall=dac_stall, res_stall=res_stall)
