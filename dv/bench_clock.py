"""Edge-numbered clock and test base of the unit benches that find their cycle from the time."""

import cocotb
from cocotb.clock import Clock
from cocotb.utils import get_sim_time
from pyuvm import ConfigDB, uvm_test


class EdgeClock:
    """Starts i_clk and numbers its rising edges from the simulation time.

    Edge n is the n-th rising edge since the clock started, so every driver and
    monitor finds its edge from the time alone, whatever order they wake in."""

    def __init__(self, dut, period_ns):
        self.dut = dut
        self.period_ns = period_ns
        self.period_ps = period_ns * 1000
        self.start_ps = None
        self.origin = None

    def start(self):
        self.start_ps = round(get_sim_time(unit="ps"))
        cocotb.start_soon(Clock(self.dut.i_clk, self.period_ns, unit="ns").start(start_high=False))

    def edge(self):
        elapsed = round(get_sim_time(unit="ps")) - self.start_ps - self.period_ps // 2
        return 0 if elapsed < 0 else elapsed // self.period_ps + 1


class ClockedTest(uvm_test):
    """Builds the environment and runs the class's `sequence` on it."""

    env_class = None
    clock_class = None
    sequence = None

    def build_phase(self):
        self.dut = cocotb.top
        self.clock = self.clock_class(self.dut)
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "CLOCK", self.clock)
        self.env = self.env_class("env", self)
        self.env.dut = self.dut
        self.env.clock = self.clock

    async def run_phase(self):
        self.raise_objection()
        self.clock.start()
        sequence = self.sequence("scenario")
        sequence.env = self.env
        await sequence.start()
        self.drop_objection()
