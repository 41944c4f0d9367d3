"""Base sequence and base test of the top-level pyuvm tests."""

import os

import cocotb
from pyuvm import uvm_sequence, uvm_test

from env import EtqEnv, TopEnv
from model import regmap as rm

BUILD = rm.BUILDS[os.environ.get("ETQ_BUILD", "large")]


class TopSequence(uvm_sequence):
    """A scenario on the whole block. Its body brings the block up, loads the
    program, runs it under the cycle watchdog and checks the ports against the
    model. Register traffic goes through the AXI4-Lite agent's sequencer."""

    def __init__(self, name="scenario"):
        super().__init__(name)
        self.env = None
        self.dut = None

    def bench(self, adc=None):
        """The test-facing view of the environment, with `adc` on the ADC driver."""
        return TopEnv(self.dut, BUILD, adc, uvm_env=self.env)


class TopTest(uvm_test):
    """Builds the environment and runs the class's `sequence` on it."""

    sequence = None

    def build_phase(self):
        self.env = EtqEnv("env", self)
        self.env.dut = cocotb.top
        self.env.build = BUILD
        self.env.log = cocotb.top._log

    async def run_phase(self):
        self.raise_objection()
        sequence = self.sequence.create("scenario")
        sequence.env = self.env
        sequence.dut = cocotb.top
        self.env.log.info(f"{type(self).__name__}: running {type(sequence).__name__} on the {BUILD.name} build")
        try:
            await sequence.start()
        finally:
            self.drop_objection()
