"""Register file timebase snapshot tests."""

import logging
import os
import random
import warnings

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp
from pyuvm import uvm_env, uvm_sequence, uvm_subscriber, uvm_test

from tb.axil import AxilAgent, RegItem, send
from tb.common import CycleClock

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext.axi")

CLOCK_NS = 2
RESET_CYCLES = 10
HOLD_CYCLES = 4

REG_ID = 0x00000
REG_BUILD = 0x00004
REG_STATUS = 0x0000C
REG_IRQ_ENABLE = 0x00014
REG_TIME_LO = 0x00018
REG_TIME_HI = 0x0001C
BLOCK_ID = 0x45545143
BLOCK_VERSION = 0x11

WORD_BITS = 61
WORD_MASK = (1 << WORD_BITS) - 1

# Words that put the sample counter across the 32-bit boundary and at its top
FIXED_WORDS = [
    0,
    1,
    0x1FFF_FFFF,
    0x2000_0000,
    0x2000_0005,
    0x7_4000_0000,
    0x0FFF_FFFF_FFFF_FFFF,
    WORD_MASK,
    0x1555_5555_5555_5555,
    0x0AAA_AAAA_AAAA_AAAA,
]
RANDOM_WORDS = 40

UNIT_INPUTS = [
    "i_stop",
    "i_stopping",
    "i_start_held",
    "i_queue_full",
    "i_queue_level",
    "i_env_req_ready",
    "i_env_bank_free",
    "i_env_rsp_valid",
    "i_env_rsp_rdata",
    "i_late",
    "i_illegal",
    "i_timeout",
    "i_branch_collision",
    "i_player_collision",
    "i_overlap",
    "i_drop",
    "i_adc_gap",
    "i_dac_stall",
]


def sample_count(word):
    """Sample counter of the first sample of a word."""
    return (word & WORD_MASK) << 3


def time_lo(word):
    return sample_count(word) & 0xFFFF_FFFF


def time_hi(word):
    return sample_count(word) >> 32


class AccessLog(uvm_subscriber):
    """Counts the accesses seen on the pins and keeps those answered with an error."""

    def build_phase(self):
        self.writes = 0
        self.reads = 0
        self.errors = []

    def write(self, access):
        if access.kind == "write":
            self.writes += 1
        elif access.kind == "read":
            self.reads += 1
        if access.kind in ("response", "read") and access.resp != AxiResp.OKAY:
            self.errors.append(f"cycle {access.cycle}: {access.kind} answered {AxiResp(access.resp).name}")


class RegsEnv(uvm_env):
    """Register agent on the AXI4-Lite port and a log of the accesses it sees."""

    def build_phase(self):
        self.axil = AxilAgent("axil", self)
        self.access_log = AccessLog("access_log", self)

    def connect_phase(self):
        self.clock = CycleClock(self.dut.i_clk, CLOCK_NS)
        self.axil.monitor.ap.connect(self.access_log.analysis_export)
        self.axil.bind(self.dut, self.clock)
        logging.getLogger("cocotb.etq_regs.s_axil").setLevel(logging.WARNING)

    async def run_phase(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            self.axil.monitor.sample(self.clock.tick())


class RegsBench:
    """Register file with quiet unit inputs and a driven timebase word."""

    def __init__(self, env):
        dut = env.dut
        self.env = env
        self.dut = dut
        self.log = dut._log
        self.n_lines = int(os.environ["REGS_LINES"])
        self.tones_per_line = int(os.environ["REGS_TONES_PER_LINE"])
        self.n_drive = int(os.environ["REGS_DRIVE"])
        self.checks = 0
        self.errors = []

        # Quiet every input before the first edge
        dut.i_rst_n.value = 0
        dut.i_word.value = 0
        dut.i_running.value = 0
        for name in UNIT_INPUTS:
            getattr(dut, name).value = 0
        for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready",
                     "araddr", "arprot", "arvalid", "rready"):
            getattr(dut, f"i_s_axil_{name}").value = 0

    async def reset(self):
        dut = self.dut
        Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False)
        await ClockCycles(dut.i_clk, RESET_CYCLES)
        dut.i_rst_n.value = 1
        await ClockCycles(dut.i_clk, 3)
        self.log.info(f"reset released after {RESET_CYCLES} cycles, build {self.n_lines} lines,"
                      f" {self.tones_per_line} tones per line, {self.n_drive} drive channels")

    async def hold_word(self, word, cycles=HOLD_CYCLES):
        """Drive the timebase word and keep it for some cycles."""
        await RisingEdge(self.dut.i_clk)
        self.dut.i_word.value = word & WORD_MASK
        await ClockCycles(self.dut.i_clk, cycles)

    async def read(self, address):
        item = await send(self.env.axil.seqr, RegItem(kind="read", addr=address))
        if item.resp != AxiResp.OKAY:
            self.fail(f"read {address:#07x}: response {AxiResp(item.resp).name}, expected OKAY")
        return item.data

    async def write(self, address, value):
        item = await send(self.env.axil.seqr, RegItem(kind="write", addr=address, data=value))
        if item.resp != AxiResp.OKAY:
            self.fail(f"write {address:#07x}: response {AxiResp(item.resp).name}, expected OKAY")

    def expect(self, label, seen, expected):
        self.checks += 1
        if seen != expected:
            self.fail(f"{label}: read {seen:#010x}, expected {expected:#010x}")

    def fail(self, message):
        self.errors.append(message)
        self.log.error(message)

    def finish(self):
        log = self.env.access_log
        self.log.info(f"{self.checks} register checks, {len(self.errors)} mismatches,"
                      f" {log.writes} writes and {log.reads} reads seen on the pins")
        for error in log.errors:
            self.fail(f"access log: {error}")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        assert self.checks > 0, "no register was checked"


class RegsSequence(uvm_sequence):
    """A scenario on the register file, run through the register agent."""

    def __init__(self, name="scenario"):
        super().__init__(name)
        self.env = None
        self.dut = None

    def bench(self):
        return RegsBench(self.env)


class RegsTest(uvm_test):
    """Builds the environment and runs the class's `sequence` on it."""

    sequence = None

    def build_phase(self):
        self.env = RegsEnv("env", self)
        self.env.dut = cocotb.top

    async def run_phase(self):
        self.raise_objection()
        sequence = self.sequence.create("scenario")
        sequence.env = self.env
        sequence.dut = cocotb.top
        await sequence.start()
        self.drop_objection()


def other_word(rng, word):
    """A word that differs from `word` in both halves of the sample counter."""
    while True:
        candidate = rng.getrandbits(WORD_BITS)
        if time_hi(candidate) != time_hi(word) and time_lo(candidate) != time_lo(word):
            return candidate


class ResetValuesSequence(RegsSequence):
    async def body(self):
        bench = self.bench()
        await bench.reset()

        # Read the identity first, so a wrong build is seen at once
        bench.expect("ID", await bench.read(REG_ID), BLOCK_ID)
        build = (bench.n_lines | bench.tones_per_line << 8 | bench.n_drive << 16 | BLOCK_VERSION << 24)
        bench.expect("BUILD", await bench.read(REG_BUILD), build)

        # Read the snapshot pair before and after a capture
        bench.expect("STATUS after reset", await bench.read(REG_STATUS), 0)
        bench.expect("TIME_HI before any TIME_LO read", await bench.read(REG_TIME_HI), 0)
        bench.expect("TIME_LO after reset", await bench.read(REG_TIME_LO), 0)
        bench.expect("TIME_HI after reset", await bench.read(REG_TIME_HI), 0)
        bench.finish()


@pyuvm.test(timeout_time=100, timeout_unit="us")
class test_reset_values(RegsTest):
    """TIME_LO, TIME_HI and STATUS read zero after reset."""

    sequence = ResetValuesSequence


class SnapshotSequence(RegsSequence):
    async def body(self):
        dut = self.dut
        bench = self.bench()
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        rng = random.Random(seed)
        await bench.reset()
        dut.i_running.value = 1

        words = FIXED_WORDS + [rng.getrandbits(WORD_BITS) for _ in range(RANDOM_WORDS)]
        bench.log.info(f"snapshot: {len(FIXED_WORDS)} fixed and {RANDOM_WORDS} random words, seed {seed}")
        for index, word in enumerate(words):
            # Capture with the word held around the TIME_LO read
            await bench.hold_word(word)
            low = await bench.read(REG_TIME_LO)
            await ClockCycles(dut.i_clk, HOLD_CYCLES)
            bench.expect(f"TIME_LO at word {word:#x}", low, time_lo(word))

            # Move the word before reading the upper half
            later = other_word(rng, word)
            await bench.hold_word(later, 2)
            high = await bench.read(REG_TIME_HI)
            bench.expect(f"TIME_HI after TIME_LO at word {word:#x}, word now {later:#x}", high, time_hi(word))
            bench.log.info(f"snapshot {index + 1}/{len(words)}: word {word:#017x},"
                           f" TIME_HI {high:#010x} TIME_LO {low:#010x}")
        bench.finish()


@pyuvm.test(timeout_time=500, timeout_unit="us")
class test_snapshot(RegsTest):
    """TIME_HI returns the upper half captured by the TIME_LO read before it."""

    sequence = SnapshotSequence


class HoldSequence(RegsSequence):
    async def body(self):
        dut = self.dut
        bench = self.bench()
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 1
        rng = random.Random(seed)
        await bench.reset()
        dut.i_running.value = 1

        # Keep the reset value while no TIME_LO read has happened
        await bench.hold_word(0x7_4000_0000)
        bench.expect("TIME_HI with no TIME_LO read since reset", await bench.read(REG_TIME_HI), 0)
        await bench.hold_word(WORD_MASK)
        bench.expect("TIME_HI again with no TIME_LO read", await bench.read(REG_TIME_HI), 0)

        captured = 0
        for round_index in range(12):
            word = rng.getrandbits(WORD_BITS) if round_index else 0x2000_0005
            await bench.hold_word(word)
            bench.expect(f"TIME_LO at word {word:#x}", await bench.read(REG_TIME_LO), time_lo(word))
            await ClockCycles(dut.i_clk, HOLD_CYCLES)
            captured = word
            bench.log.info(f"hold round {round_index + 1}: captured at word {word:#017x},"
                           f" TIME_HI must stay {time_hi(captured):#010x}")

            # Disturb the word and the bus, with no TIME_LO read
            for step in range(6):
                await bench.hold_word(other_word(rng, captured), rng.randrange(1, 40))
                action = rng.randrange(6)
                if action == 0:
                    bench.expect("ID", await bench.read(REG_ID), BLOCK_ID)
                elif action == 1:
                    bench.expect("STATUS while running", await bench.read(REG_STATUS), 1)
                elif action == 2:
                    await bench.write(REG_TIME_LO, rng.getrandbits(32))
                elif action == 3:
                    await bench.write(REG_TIME_HI, rng.getrandbits(32))
                elif action == 4:
                    value = rng.getrandbits(9)
                    await bench.write(REG_IRQ_ENABLE, value)
                    bench.expect("IRQ_ENABLE", await bench.read(REG_IRQ_ENABLE), value)
                label = f"TIME_HI step {step} (action {action}), word {int(dut.i_word.value):#x}"
                bench.expect(label, await bench.read(REG_TIME_HI), time_hi(captured))
        bench.finish()


@pyuvm.test(timeout_time=500, timeout_unit="us")
class test_hold(RegsTest):
    """TIME_HI keeps its value until the next TIME_LO read."""

    sequence = HoldSequence
