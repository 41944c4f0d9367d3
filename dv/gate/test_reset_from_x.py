"""Leaving reset from an unknown start."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Timer

from model import regmap as rm

import gate_checks
from gate_checks import known, text_of

BUILD = rm.BUILDS[os.environ.get("ETQ_BUILD", "small")]
CLOCK_NS = 2
# A synchronous reset takes effect at one rising edge, and the specification sets no longer hold
RESET_EDGES = int(os.environ.get("ETQ_RESET_EDGES", "1"))
WATCH_CYCLES = 40
READ_LIMIT = 20

# Control outputs, which must be known in every cycle
CONTROL = ["o_s_axil_awready", "o_s_axil_wready", "o_s_axil_bvalid", "o_s_axil_bresp", "o_s_axil_arready",
           "o_s_axil_rvalid", "o_s_axil_rresp", "o_adc_tready", "o_dac_tvalid", "o_res_tvalid", "o_res_tkeep",
           "o_irq"]
# Data outputs and the valid under which each must be known
DATA = {"o_s_axil_rdata": "o_s_axil_rvalid", "o_res_tdata": "o_res_tvalid", "o_dac_tdata": None}


def drive_idle(dut):
    """Every input at a known idle value, before the first clock edge."""
    dut.i_rst_n.value = Immediate(0)
    dut.i_clk.value = Immediate(0)
    for name in ("i_s_axil_awvalid", "i_s_axil_wvalid", "i_s_axil_arvalid", "i_s_axil_awaddr",
                 "i_s_axil_awprot", "i_s_axil_wdata", "i_s_axil_wstrb", "i_s_axil_araddr", "i_s_axil_arprot",
                 "i_adc_tdata"):
        getattr(dut, name).value = Immediate(0)
    dut.i_s_axil_bready.value = Immediate(1)
    dut.i_s_axil_rready.value = Immediate(1)
    dut.i_adc_tvalid.value = Immediate((1 << BUILD.n_lines) - 1)
    dut.i_dac_tready.value = Immediate((1 << BUILD.n_drive) - 1)
    dut.i_res_tready.value = Immediate(1)


class Cycles(gate_checks.Cycles):
    """Cycle numbering and output checks with this block's idle values."""

    def __init__(self, dut):
        super().__init__(dut, CONTROL, DATA)

    def quiet(self):
        """Every ready and valid low, DAC words zero and no interrupt."""
        for name in ("o_s_axil_awready", "o_s_axil_wready", "o_s_axil_bvalid", "o_s_axil_arready",
                     "o_s_axil_rvalid", "o_adc_tready", "o_dac_tvalid", "o_res_tvalid", "o_irq", "o_dac_tdata"):
            self.expect(name, 0)

    def idle(self):
        """Out of reset with nothing running and no access under way."""
        for name, value in (("o_adc_tready", (1 << BUILD.n_lines) - 1), ("o_dac_tvalid", (1 << BUILD.n_drive) - 1),
                            ("o_s_axil_bvalid", 0), ("o_s_axil_rvalid", 0), ("o_res_tvalid", 0), ("o_irq", 0),
                            ("o_dac_tdata", 0)):
            self.expect(name, value)


def control_values(dut):
    return gate_checks.control_values(dut, CONTROL)


@cocotb.test()
async def reset_from_unknown(dut):
    """Hold reset for the minimum from an unknown start, then watch every output
    for X or Z from the first cycle after reset and read the ID register."""
    drive_idle(dut)
    Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False)
    cycles = Cycles(dut)
    await Timer(CLOCK_NS / 4, unit="ns")
    dut._log.info(f"{BUILD.name} build, reset held for {RESET_EDGES} rising edge(s), every register unknown")

    # Reset for its minimum, every cycle of it quiet
    # Before the first edge samples reset, only the outputs that reset gates are defined.
    dut._log.info(f"cycle 1, before any edge: {control_values(dut)}")
    for edge in range(RESET_EDGES):
        cycles.quiet()
        if edge > 0:
            cycles.check_known()
        await cycles.next()
    dut.i_rst_n.value = 1

    # First cycle after reset ends: outputs show the reset values
    dut._log.info(f"cycle {cycles.cycle + 1}, first with i_rst_n high: {control_values(dut)}")
    all_known = cycles.check_known()
    cycles.quiet()
    first_known = cycles.cycle + 1 if all_known else None

    # Following cycles: ready and valid rise, nothing else moves
    first_known = await cycles.watch(WATCH_CYCLES, first_known)
    dut._log.info(f"cycle {cycles.cycle + 1}, {WATCH_CYCLES} cycles after reset: {control_values(dut)}")
    cycles.log_data_unknown()

    # Read the ID register on the pins
    dut.i_s_axil_araddr.value = rm.REG_ID
    dut.i_s_axil_arvalid.value = 1
    for _ in range(READ_LIMIT):
        accepted = known(dut.o_s_axil_arready) and int(dut.o_s_axil_arready.value)
        await cycles.next()
        cycles.check_known()
        if accepted:
            break
    else:
        cycles.fail(f"read address not accepted in {READ_LIMIT} cycles")
    dut.i_s_axil_arvalid.value = 0
    for _ in range(READ_LIMIT):
        if known(dut.o_s_axil_rvalid) and int(dut.o_s_axil_rvalid.value):
            dut._log.info(f"cycle {cycles.cycle + 1}: ID reads {text_of(dut.o_s_axil_rdata)},"
                          f" response {text_of(dut.o_s_axil_rresp)}")
            cycles.expect("o_s_axil_rdata", rm.BLOCK_ID)
            cycles.expect("o_s_axil_rresp", rm.RESP_OKAY)
            break
        await cycles.next()
        cycles.check_known()
    else:
        cycles.fail(f"no read response in {READ_LIMIT} cycles")

    if first_known is not None:
        dut._log.info(f"every control output known from cycle {first_known}")
    assert not cycles.errors, f"{len(cycles.errors)} faults, first: {cycles.errors[0]}"
