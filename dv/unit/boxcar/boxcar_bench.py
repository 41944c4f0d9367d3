"""Boxcar testbench: plan, driver, monitor and scoreboard."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, select

from boxcar_ref import (
    CMD_LEAD,
    LEAD,
    MAX_LENGTH,
    OVERLAP_WINDOW,
    PRODUCT_LATENCY,
    PRODUCT_LIMIT,
    SAMPLES_PER_WORD,
    TAG_W,
    WORD_COUNT_W,
    BoxcarReference,
    Close,
    Run,
)

RESET_CYCLES = 4
RESULT_W = 144
PRODUCT_W = 32
LEN_W = 16
TAG_MASK = (1 << TAG_W) - 1
WORD_MASK = (1 << WORD_COUNT_W) - 1
ACC_MASK = (1 << 48) - 1


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def pack_window_cmd(word, starts):
    """etq_window_cmd_t: start bits, word tag, then len_m1 of offset 7 down to 0."""
    start_bits = 0
    lengths = 0
    for offset, length in starts.items():
        start_bits |= 1 << offset
        lengths |= (length - 1) << (LEN_W * offset)
    return (start_bits << (TAG_W + LEN_W * SAMPLES_PER_WORD)) | (
        (word & TAG_MASK) << (LEN_W * SAMPLES_PER_WORD)) | lengths


def pack_products(values):
    packed = 0
    for sample, value in enumerate(values):
        packed |= (int(value) & 0xFFFFFFFF) << (PRODUCT_W * sample)
    return packed


def read_close(handle, cycle):
    """The valid entries of o_close, by offset. Fields of invalid entries may be unknown."""
    bits = str(handle.value)
    assert len(bits) == RESULT_W * SAMPLES_PER_WORD, f"o_close has {len(bits)} bits"
    entries = {}
    for offset in range(SAMPLES_PER_WORD):
        text = bits[len(bits) - RESULT_W * (offset + 1):len(bits) - RESULT_W * offset]
        if text[0] == "0":
            continue
        if any(bit not in "01" for bit in text):
            raise AssertionError(f"unknown bits in o_close entry {offset} in cycle {cycle}: {text}")
        field = int(text, 2)
        entries[offset] = {
            "word": field >> 119 & TAG_MASK,
            "offset": field >> 116 & 7,
            "close": Close(
                seq=field >> 100 & 0xFFFF,
                truncated=bool(field >> 99 & 1),
                aborted=bool(field >> 98 & 1),
                i=signed(field >> 48 & ACC_MASK, 48),
                q=signed(field & ACC_MASK, 48),
            ),
            "state": field >> 97 & 1,
            "leak": field >> 96 & 1,
        }
    return entries


def read_unsigned(handle, what, cycle):
    value = handle.value
    try:
        return value.to_unsigned()
    except ValueError as error:
        raise AssertionError(f"unknown bits on {what} in cycle {cycle}: {error}") from error


class Plan:
    """Cycle-by-cycle stimulus: idle stretches and runs from START to the end of the drain."""

    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.length = 0
        self.runs = []

    def idle(self, cycles):
        self.length += cycles

    def run(self, starts, stop_word, products=None):
        """Add a run. starts maps a start sample to a window length; products gives (I, Q)."""
        samples = SAMPLES_PER_WORD * (stop_word + 1)
        if products is None:
            prod_i = self.np_rng.integers(-PRODUCT_LIMIT, PRODUCT_LIMIT + 1, samples)
            prod_q = self.np_rng.integers(-PRODUCT_LIMIT, PRODUCT_LIMIT + 1, samples)
        else:
            prod_i, prod_q = products(samples)
        run = Run(dict(starts), stop_word, np.asarray(prod_i, dtype=np.int64),
                  np.asarray(prod_q, dtype=np.int64), first_cycle=self.length)
        for sample, length in run.starts.items():
            assert sample >= 0 and 1 <= length <= MAX_LENGTH, (sample, length)
        assert np.all(np.abs(run.prod_i) <= PRODUCT_LIMIT)
        assert np.all(np.abs(run.prod_q) <= PRODUCT_LIMIT)
        self.runs.append(run)
        self.length = run.last_cycle + 1
        return run

    def schedule(self):
        """Per cycle: (word, running, start, stop, command or None, run)."""
        cycles = [(0, False, False, False, None, None)] * self.length
        for run in self.runs:
            by_word = {}
            for sample, length in run.starts.items():
                by_word.setdefault(sample // SAMPLES_PER_WORD, {})[sample % SAMPLES_PER_WORD] = length
            for cycle in range(run.first_cycle, run.last_cycle + 1):
                word = cycle - run.first_cycle - LEAD
                running = cycle <= run.stop_cycle
                target = word + CMD_LEAD
                # Commands arrive while running and never in the stop cycle
                command = None
                if running and cycle < run.stop_cycle and target in by_word:
                    command = (target, by_word[target])
                cycles[cycle] = (word, running, cycle == run.first_cycle,
                                 cycle == run.stop_cycle, command, run)
        return cycles


class BoxcarBench:
    """Drives etq_boxcar as the timebase, sequencer and mixer do, and records its outputs."""

    def __init__(self, dut, plan):
        self.dut = dut
        self.plan = plan
        self.junk = random.Random(plan.rng.getrandbits(32))
        self.closes = {}
        self.overlaps = []
        self._idle_inputs()
        dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))

    def _idle_inputs(self):
        dut = self.dut
        dut.i_word.value = 0
        dut.i_running.value = 0
        dut.i_start.value = 0
        dut.i_stop.value = 0
        dut.i_window_cmd.value = 0
        dut.i_prod_i.value = 0
        dut.i_prod_q.value = 0

    async def reset(self):
        dut = self.dut
        for cycle in range(RESET_CYCLES):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if cycle:
                self._check_quiet("reset")
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def _check_quiet(self, when):
        entries = read_close(self.dut.o_close, -1)
        overlap = read_unsigned(self.dut.o_overlap, "o_overlap", -1)
        assert not entries and not overlap, f"outputs during {when}: {entries} {overlap:#x}"

    def _junk_word(self):
        return [self.junk.getrandbits(PRODUCT_W) for _ in range(SAMPLES_PER_WORD)]

    def _products(self, word, run):
        """Products of the word PRODUCT_LATENCY behind the timebase, junk outside the run."""
        product_word = word - PRODUCT_LATENCY
        if run is None or product_word < 0 or product_word > run.stop_word:
            return self._junk_word(), self._junk_word()
        first = SAMPLES_PER_WORD * product_word
        last = first + SAMPLES_PER_WORD
        return run.prod_i[first:last], run.prod_q[first:last]

    async def execute(self):
        dut = self.dut
        cycles = self.plan.schedule()
        for cycle, (word, running, start, stop, command, run) in enumerate(cycles):
            await RisingEdge(dut.i_clk)
            dut.i_word.value = word & WORD_MASK
            dut.i_running.value = int(running)
            dut.i_start.value = int(start)
            dut.i_stop.value = int(stop)
            if command is None:
                # Junk lengths and tag behind a zero start field
                dut.i_window_cmd.value = self.junk.getrandbits(TAG_W + LEN_W * SAMPLES_PER_WORD)
            else:
                dut.i_window_cmd.value = pack_window_cmd(*command)
            prod_i, prod_q = self._products(word, run)
            dut.i_prod_i.value = pack_products(prod_i)
            dut.i_prod_q.value = pack_products(prod_q)
            await ReadOnly()
            entries = read_close(dut.o_close, cycle)
            if entries:
                self.closes[cycle] = entries
            overlap = read_unsigned(dut.o_overlap, "o_overlap", cycle)
            for _ in range(bin(overlap).count("1")):
                self.overlaps.append(cycle)
            if cycle and cycle % 20000 == 0:
                print(f"{self.plan.name}: cycle {cycle} of {len(cycles)}")
        await RisingEdge(dut.i_clk)
        self._idle_inputs()

    def check(self, reference):
        """Compare every close entry and overlap event with the reference."""
        problems = []
        for cycle in sorted(set(reference.closes) | set(self.closes)):
            expected = reference.closes.get(cycle, {})
            seen = self.closes.get(cycle, {})
            for offset in sorted(set(expected) | set(seen)):
                want = expected.get(offset)
                got = seen.get(offset)
                where = f"cycle {cycle} offset {offset}"
                if got is None:
                    problems.append(f"{where}: missing {want.describe()}")
                    continue
                if want is None:
                    problems.append(f"{where}: unexpected {got['close'].describe()}")
                    continue
                if got["close"] != want:
                    problems.append(f"{where}: expected {want.describe()}, seen "
                                    f"{got['close'].describe()}")
                if got["word"] != reference.tags[cycle]:
                    problems.append(f"{where}: word tag {got['word']:#x}, expected "
                                    f"{reference.tags[cycle]:#x}")
                if got["offset"] != offset or got["state"] or got["leak"]:
                    problems.append(f"{where}: offset {got['offset']}, state {got['state']}, "
                                    f"leak {got['leak']}")

        # Pair overlap events in order: each within OVERLAP_WINDOW cycles of its start's word
        if len(self.overlaps) != len(reference.overlaps):
            problems.append(f"{len(self.overlaps)} overlap events, expected "
                            f"{len(reference.overlaps)}")
        for want, got in zip(reference.overlaps, self.overlaps):
            if not 0 <= got - want <= OVERLAP_WINDOW:
                problems.append(f"overlap event in cycle {got}, expected in {want} to "
                                f"{want + OVERLAP_WINDOW}")

        seen = sum(len(entries) for entries in self.closes.values())
        print(f"{self.plan.name}: {len(self.plan.runs)} runs, {self.plan.length} cycles, "
              f"{reference.windows} windows expected ({reference.truncated} truncated, "
              f"{reference.aborted} aborted), {seen} seen, {len(self.overlaps)} overlap events")
        for line in problems[:40]:
            print(f"{self.plan.name}: MISMATCH {line}")
        assert not problems, f"{self.plan.name}: {len(problems)} mismatches against the reference"


async def watchdog(clock, limit, name):
    for _ in range(limit):
        await RisingEdge(clock)
    raise AssertionError(f"{name}: cycle watchdog expired after {limit} cycles")


async def run_plan(dut, plan, intent=None):
    """Check the test's intent on the reference, then reset, drive and compare."""
    reference = BoxcarReference(plan.runs)
    if intent is not None:
        intent(plan, reference)
    bench = BoxcarBench(dut, plan)

    async def body():
        await bench.reset()
        await bench.execute()
        bench.check(reference)

    await select(body(), watchdog(dut.i_clk, plan.length + 100, plan.name))
    return bench, reference
