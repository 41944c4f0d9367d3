"""Oscillator testbench harness."""

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import First, ReadOnly, RisingEdge

from model import dsp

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


class NcoBench:
    """Drives etq_nco as the timebase and sequencer do and checks its law."""

    def __init__(self, dut, name, junk_seed=None):
        self.dut = dut
        self.name = name
        self.advance = advance()
        self.freq = 0
        self.phase = 0
        self.junk = random.Random(junk_seed) if junk_seed is not None else None
        self.cycles = 0
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        self._idle_inputs()
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.freq = 0
        self.phase = 0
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
            self.cycles += 1

    def _command(self, table, word):
        if word in table:
            offset, value = table[word]
            return pack_cmd(word, offset, value)
        return junk_cmd(self.junk) if self.junk else 0

    async def run(self, run):
        """Drive one run and its drain, return samples by output word."""
        dut = self.dut
        seen = {}
        last = run.last_word() if run.stop_word is None else run.stop_word + DRAIN_CYCLES
        for word in range(run.base, last + 1):
            await RisingEdge(dut.i_clk)
            self.cycles += 1
            dut.i_word.value = word
            dut.i_stop.value = int(word == run.stop_word)
            target = word + CMD_LEAD
            in_run = run.stop_word is None or word < run.stop_word
            dut.i_freq_cmd.value = self._command(run.freq_cmds if in_run else {}, target)
            dut.i_phase_cmd.value = self._command(run.phase_cmds if in_run else {}, target)
            await ReadOnly()
            try:
                cos_word = dut.o_cos.value.to_unsigned()
                sin_word = dut.o_sin.value.to_unsigned()
            except ValueError as error:
                if word + self.advance >= FIRST_GOOD_WORD:
                    raise AssertionError(
                        f"{self.name}: unknown output bits in cycle W={word}: {error}"
                    ) from error
                continue
            seen[word + self.advance] = (unpack_samples(cos_word), unpack_samples(sin_word))
        await RisingEdge(dut.i_clk)
        self._idle_inputs()
        self.cycles += 1
        if run.stop_word is not None:
            await self.idle(4)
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
