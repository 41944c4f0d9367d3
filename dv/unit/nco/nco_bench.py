"""Oscillator testbench harness."""

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import First, ReadOnly, RisingEdge
from pyuvm import (uvm_analysis_port, uvm_driver, uvm_env, uvm_monitor, uvm_sequence, uvm_sequence_item, uvm_sequencer,
                   uvm_subscriber, uvm_test, uvm_transaction)

from model import dsp
from tb.common import value_of

SAMPLES_PER_WORD = 8
CMD_LEAD = 15
FIRST_GOOD_WORD = 16
TAG_BITS = 24
DRAIN_CYCLES = 64
IDLE_CYCLES = 20
CMD_VALID_BIT = 59


def advance():
    """ADVANCE parameter of the build, given by the manifest."""
    return int(os.environ["NCO_ADVANCE"])


def pack_cmd(word, offset, arg):
    """Pack a valid etq_cmd_t."""
    return (
        (1 << CMD_VALID_BIT)
        | ((word & ((1 << TAG_BITS) - 1)) << 35)
        | ((offset & 7) << 32)
        | (arg & 0xFFFFFFFF)
    )


def junk_cmd(rng):
    """Random fields with valid low."""
    return rng.getrandbits(CMD_VALID_BIT)


def unpack_samples(value):
    """Eight signed 16-bit lanes of a 128-bit word, sample 0 first."""
    lanes = np.empty(SAMPLES_PER_WORD, dtype=np.int64)
    for k in range(SAMPLES_PER_WORD):
        lanes[k] = dsp.to_signed(value >> (16 * k), 16)
    return lanes


class Run:
    """One run from START to STOP, or to its last word."""

    def __init__(self, words, stop_word=None, base=0):
        self.words = words
        self.stop_word = stop_word
        self.base = base
        self.freq_cmds = {}
        self.phase_cmds = {}

    def freq(self, word, offset, value):
        assert word >= self.base + FIRST_GOOD_WORD and word not in self.freq_cmds
        self.freq_cmds[word] = (offset, dsp.to_signed(value, 32))

    def phase(self, word, offset, value):
        assert word >= self.base + FIRST_GOOD_WORD and word not in self.phase_cmds
        self.phase_cmds[word] = (offset, value & 0xFFFFFFFF)

    def last_word(self):
        return self.base + self.words - 1 if self.stop_word is None else self.stop_word


class NcoItem(uvm_sequence_item):
    """A reset, or one run and its drain, for the driver."""

    def __init__(self, name="nco", kind="run", run=None):
        super().__init__(name)
        self.kind = kind
        self.run = run


class NcoSample(uvm_transaction):
    """Inputs and outputs of the oscillator in one cycle, read after the edge's updates."""

    def __init__(self, word, cos_word, sin_word, error=None):
        super().__init__("sample")
        self.word = word
        self.cos_word = cos_word
        self.sin_word = sin_word
        self.error = error


class NcoDriver(uvm_driver):
    """Drives etq_nco as the timebase and sequencer do: the word count, STOP,
    and each command CMD_LEAD words ahead of its word."""

    def bind(self, dut):
        self.dut = dut
        self.junk = None

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            if item.kind == "reset":
                await self.reset()
            else:
                await self.drive(item.run)
            self.seq_item_port.item_done()

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        self._idle_inputs()
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await self.idle(IDLE_CYCLES)

    def _idle_inputs(self):
        self.dut.i_word.value = 0
        self.dut.i_stop.value = 0
        self.dut.i_freq_cmd.value = 0
        self.dut.i_phase_cmd.value = 0

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
            self._idle_inputs()

    def _command(self, table, word):
        if word in table:
            offset, value = table[word]
            return pack_cmd(word, offset, value)
        return junk_cmd(self.junk) if self.junk else 0

    async def drive(self, run):
        dut = self.dut
        for word in range(run.base, run_end(run) + 1):
            await RisingEdge(dut.i_clk)
            dut.i_word.value = word
            dut.i_stop.value = int(word == run.stop_word)
            target = word + CMD_LEAD
            in_run = run.stop_word is None or word < run.stop_word
            dut.i_freq_cmd.value = self._command(run.freq_cmds if in_run else {}, target)
            dut.i_phase_cmd.value = self._command(run.phase_cmds if in_run else {}, target)
        await RisingEdge(dut.i_clk)
        self._idle_inputs()
        if run.stop_word is not None:
            await self.idle(4)


class NcoMonitor(uvm_monitor):
    """Publishes the word input and both outputs of every cycle."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def bind(self, dut):
        self.dut = dut

    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            word = value_of(dut.i_word)
            try:
                self.ap.write(NcoSample(word, dut.o_cos.value.to_unsigned(), dut.o_sin.value.to_unsigned()))
            except ValueError as error:
                self.ap.write(NcoSample(word, None, None, error))


class NcoScoreboard(uvm_subscriber):
    """Keeps the output samples of the run in progress by output word, and the
    cycles of that run whose outputs were not known."""

    def build_phase(self):
        self.run = None
        self.seen = {}
        self.errors = []

    def begin(self, run, name, advance):
        self.run = run
        self.name = name
        self.advance = advance
        self.seen = {}
        self.errors = []

    def write(self, sample):
        run = self.run
        if run is None or sample.word is None or not run.base <= sample.word <= run_end(run):
            return
        output = sample.word + self.advance
        if sample.error is not None:
            if output >= FIRST_GOOD_WORD:
                self.errors.append(f"{self.name}: unknown output bits in cycle W={sample.word}: {sample.error}")
            return
        self.seen[output] = (unpack_samples(sample.cos_word), unpack_samples(sample.sin_word))

    def finish(self):
        self.run = None
        assert not self.errors, self.errors[0]
        return self.seen


class NcoEnv(uvm_env):
    def build_phase(self):
        self.seqr = uvm_sequencer("seqr", self)
        self.driver = NcoDriver("driver", self)
        self.monitor = NcoMonitor("monitor", self)
        self.scoreboard = NcoScoreboard("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
        self.monitor.ap.connect(self.scoreboard.analysis_export)
        self.driver.bind(self.dut)
        self.monitor.bind(self.dut)


def run_end(run):
    """Last word driven for a run, its drain included."""
    return run.last_word() if run.stop_word is None else run.stop_word + DRAIN_CYCLES


class NcoBench:
    """Runs items through the environment, predicts F and PH by the
    specification's rules and checks the oscillator's law."""

    def __init__(self, env, name, junk_seed=None):
        self.env = env
        self.dut = env.dut
        self.name = name
        self.advance = advance()
        self.freq = 0
        self.phase = 0
        env.driver.junk = random.Random(junk_seed) if junk_seed is not None else None
        cocotb.start_soon(Clock(self.dut.i_clk, 2, unit="ns").start())

    async def reset(self):
        await NcoRequest(NcoItem(kind="reset")).start(self.env.seqr)
        self.freq = 0
        self.phase = 0

    async def run(self, run):
        """Drive one run and its drain, return samples by output word."""
        self.env.scoreboard.begin(run, self.name, self.advance)
        await NcoRequest(NcoItem(kind="run", run=run)).start(self.env.seqr)
        seen = self.env.scoreboard.finish()
        expected = self.expected(run)
        self.freq, self.phase = expected["end"]
        return seen, expected

    def expected(self, run):
        """Per-sample F and PH in force, from the specification's rules."""
        last = run.last_word()
        first_sample = SAMPLES_PER_WORD * run.base
        count = SAMPLES_PER_WORD * (last + 1) - first_sample
        freq = np.full(count, self.freq, dtype=np.int64)
        phase = np.full(count, self.phase, dtype=np.int64)
        for table, values in ((run.freq_cmds, freq), (run.phase_cmds, phase)):
            for word in sorted(table):
                if word > last:
                    continue
                offset, value = table[word]
                values[SAMPLES_PER_WORD * word + offset - first_sample :] = value
        return {"freq": freq, "phase": phase, "end": (int(freq[-1]), int(phase[-1]))}

    def check(self, run, seen, expected):
        """Compare every output word from word 16 of the run to its last word."""
        first = run.base + FIRST_GOOD_WORD
        last = run.last_word()
        if run.stop_word is None:
            last = min(last, run.base + run.words - 1 + self.advance)
        words = list(range(first, last + 1))
        missing = [w for w in words if w not in seen]
        assert not missing, f"{self.name}: no output for words {missing[:8]}"
        got_cos = np.concatenate([seen[w][0] for w in words])
        got_sin = np.concatenate([seen[w][1] for w in words])
        samples = np.arange(
            SAMPLES_PER_WORD * first, SAMPLES_PER_WORD * (last + 1), dtype=np.uint64
        )
        index = (samples - np.uint64(SAMPLES_PER_WORD * run.base)).astype(np.int64)
        phase = dsp.nco_phase(samples, expected["freq"][index], expected["phase"][index])
        ideal_cos, ideal_sin = dsp.nco_ideal(phase)
        error = np.maximum(np.abs(got_cos - ideal_cos), np.abs(got_sin - ideal_sin))
        bad = np.nonzero(error > dsp.NCO_TOLERANCE)[0]
        worst = float(error.max())
        print(
            f"{self.name}: checked {samples.size} samples of words {first} to {last}, "
            f"worst error {worst:.3f} LSB, {bad.size} beyond {dsp.NCO_TOLERANCE}"
        )
        for position in bad[:10]:
            n = int(samples[position])
            print(
                f"{self.name}:   sample {n} (word {n // 8} offset {n % 8}) "
                f"F {int(expected['freq'][index[position]]) & 0xFFFFFFFF:#x} "
                f"PH {int(expected['phase'][index[position]]):#x} "
                f"phase {int(phase[position]):#010x} expected "
                f"({ideal_cos[position]:.2f}, {ideal_sin[position]:.2f}) seen "
                f"({int(got_cos[position])}, {int(got_sin[position])})"
            )
        assert bad.size == 0, f"{self.name}: {bad.size} samples outside the NCO tolerance"
        return got_cos, got_sin




class NcoRequest(uvm_sequence):
    def __init__(self, item):
        super().__init__("nco_request")
        self.item = item

    async def body(self):
        await self.start_item(self.item)
        await self.finish_item(self.item)


class NcoSequence(uvm_sequence):
    """A scenario on the oscillator. Its body drives runs through the bench."""

    def __init__(self, name="scenario"):
        super().__init__(name)
        self.env = None
        self.dut = None

    def bench(self, name, junk_seed=None):
        return NcoBench(self.env, name, junk_seed)


class NcoTest(uvm_test):
    """Builds the environment and runs the class's `sequence` on it."""

    sequence = None

    def build_phase(self):
        self.env = NcoEnv("env", self)
        self.env.dut = cocotb.top

    async def run_phase(self):
        self.raise_objection()
        sequence = self.sequence.create("scenario")
        sequence.env = self.env
        sequence.dut = cocotb.top
        await sequence.start()
        self.drop_objection()


async def watchdog(clock, limit, name):
    """Fail the test when it runs past its cycle budget."""
    for _ in range(limit):
        await RisingEdge(clock)
    raise AssertionError(f"{name}: cycle watchdog expired after {limit} cycles")


async def guarded(dut, body, limit, name):
    """Run a test body under a cycle watchdog."""
    main = cocotb.start_soon(body)
    dog = cocotb.start_soon(watchdog(dut.i_clk, limit, name))
    await First(main, dog)
    if not main.done():
        main.cancel()
        dog.result()
    dog.cancel()
    main.result()
