"""Decoder leaving reset from an unknown start."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Timer

from dec_model import LARGE, SMALL
from dec_model import regmap as rm

import gate_checks
from gate_checks import known, text_of

BUILD = {"large": LARGE, "small": SMALL}[os.environ.get("ETQ_BUILD", "small")]
CLOCK_NS = 2
MAX_SOURCES = 7
# A synchronous reset takes effect at one rising edge, and the specification sets no longer hold
RESET_EDGES = int(os.environ.get("ETQ_RESET_EDGES", "1"))
WATCH_CYCLES = 40
READ_LIMIT = 20
RESP_OKAY = 0

# Control outputs, which must be known in every cycle
READY = [f"s{source}_tready" for source in range(MAX_SOURCES)]
CONTROL = ["o_s_axil_awready", "o_s_axil_wready", "o_s_axil_bvalid", "o_s_axil_bresp", "o_s_axil_arready",
           "o_s_axil_rvalid", "o_s_axil_rresp", "o_rec_tvalid", "o_rec_tlast", "o_irq"] + READY
# Data outputs and the valid under which each must be known
DATA = {"o_s_axil_rdata": "o_s_axil_rvalid", "o_rec_tdata": "o_rec_tvalid"}
# Outputs that reset holds low
GATED = ["o_s_axil_awready", "o_s_axil_wready", "o_s_axil_bvalid", "o_s_axil_arready", "o_s_axil_rvalid",
         "o_rec_tvalid", "o_irq"] + READY


def drive_idle(dut):
    """Every input at a known idle value, before the first clock edge."""
    dut.i_rst_n.value = Immediate(0)
    dut.i_clk.value = Immediate(0)
    for name in ("i_s_axil_awvalid", "i_s_axil_wvalid", "i_s_axil_arvalid", "i_s_axil_awaddr",
                 "i_s_axil_awprot", "i_s_axil_wdata", "i_s_axil_wstrb", "i_s_axil_araddr", "i_s_axil_arprot"):
        getattr(dut, name).value = Immediate(0)
    for source in range(MAX_SOURCES):
        for field in ("tdata", "tkeep", "tvalid"):
            getattr(dut, f"s{source}_{field}").value = Immediate(0)
    dut.i_s_axil_bready.value = Immediate(1)
    dut.i_s_axil_rready.value = Immediate(1)
    dut.i_rec_tready.value = Immediate(1)


class Cycles(gate_checks.Cycles):
    """Cycle numbering and output checks with this block's idle values."""

    def __init__(self, dut):
        super().__init__(dut, CONTROL, DATA)

    def quiet(self):
        """Every ready and valid low and no interrupt."""
        for name in GATED:
            self.expect(name, 0)

    def idle(self):
        """Out of reset with no session and no access under way: the present
        sources ready, the absent ones not, and no record, response or interrupt."""
        for source in range(MAX_SOURCES):
            self.expect(f"s{source}_tready", int(source < BUILD.n_src))
        for name in ("o_s_axil_bvalid", "o_s_axil_rvalid", "o_rec_tvalid", "o_irq"):
            self.expect(name, 0)


def control_values(dut):
    return gate_checks.control_values(dut, CONTROL)


async def read_register(dut, cycles, addr):
    """Read one register on the pins and give its data, or None."""
    dut.i_s_axil_araddr.value = addr
    dut.i_s_axil_arvalid.value = 1
    for _ in range(READ_LIMIT):
        accepted = known(dut.o_s_axil_arready) and int(dut.o_s_axil_arready.value)
        await cycles.next()
        cycles.check_known()
        if accepted:
            break
    else:
        cycles.fail(f"read address {addr:#x} not accepted in {READ_LIMIT} cycles")
        return None
    dut.i_s_axil_arvalid.value = 0
    for _ in range(READ_LIMIT):
        if known(dut.o_s_axil_rvalid) and int(dut.o_s_axil_rvalid.value):
            dut._log.info(f"cycle {cycles.cycle + 1}: register {addr:#x} reads {text_of(dut.o_s_axil_rdata)},"
                          f" response {text_of(dut.o_s_axil_rresp)}")
            cycles.expect("o_s_axil_rresp", RESP_OKAY)
            data = dut.o_s_axil_rdata.value
            await cycles.next()
            cycles.check_known()
            return int(data) if data.is_resolvable else None
        await cycles.next()
        cycles.check_known()
    cycles.fail(f"no read response to {addr:#x} in {READ_LIMIT} cycles")
    return None


@cocotb.test()
async def reset_from_unknown(dut):
    """Hold reset for the minimum from an unknown start, then watch every output
    for X or Z from the first cycle after reset and read the ID and BUILD
    registers."""
    drive_idle(dut)
    Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False)
    cycles = Cycles(dut)
    await Timer(CLOCK_NS / 4, unit="ns")
    dut._log.info(f"D = {BUILD.d}, {BUILD.n_src} sources of {BUILD.n_slots} slots, reset held for {RESET_EDGES}"
                  f" rising edge(s), every register unknown")

    # Reset for its minimum, every cycle of it quiet
    # Before the first edge samples reset, only the outputs that reset gates are defined.
    dut._log.info(f"cycle 1, before any edge: {control_values(dut)}")
    for edge in range(RESET_EDGES):
        cycles.quiet()
        if edge > 0:
            cycles.check_known()
        await cycles.next()
    dut.i_rst_n.value = 1

    # First cycle after reset: still quiet, the sources not yet ready
    dut._log.info(f"cycle {cycles.cycle + 1}, first with i_rst_n high: {control_values(dut)}")
    all_known = cycles.check_known()
    for source in range(MAX_SOURCES):
        cycles.expect(f"s{source}_tready", 0)
    for name in ("o_s_axil_bvalid", "o_s_axil_rvalid", "o_rec_tvalid", "o_irq"):
        cycles.expect(name, 0)
    first_known = cycles.cycle + 1 if all_known else None

    # Following cycles: the present sources ready, nothing else moves
    first_known = await cycles.watch(WATCH_CYCLES, first_known)
    dut._log.info(f"cycle {cycles.cycle + 1}, {WATCH_CYCLES} cycles after reset: {control_values(dut)}")
    cycles.log_data_unknown()

    # Read the ID and BUILD registers on the pins
    for addr, expected in ((rm.REG_ID, rm.BLOCK_ID), (rm.REG_BUILD, rm.build_word(BUILD.d, BUILD.n_src,
                                                                                    BUILD.n_slots))):
        data = await read_register(dut, cycles, addr)
        if data != expected:
            cycles.fail(f"register {addr:#x} reads {data if data is None else hex(data)}, expected {expected:#x}")

    if first_known is not None:
        dut._log.info(f"every control output known from cycle {first_known}")
    assert not cycles.errors, f"{len(cycles.errors)} faults, first: {cycles.errors[0]}"
