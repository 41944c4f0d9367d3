"""Integral accuracy of the readout at the ports of etq_top."""

import os

import numpy as np
import pyuvm

from base_test import TopSequence, TopTest
from env import verify
from model import regmap as rm
from model.script import Script
from model.stimulus import AdcStimulus
from test_readout_common import (BUILD, FIRST_WORD, FULL_SCALE, ToneProgram, check_windows, clip16,
                                 describe_worst, expect_clean, load, program_discriminators, random_frequency,
                                 tones_of_line)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
LENGTHS = [8, 9, 16, 31, 64, 100, 255, 512, 1000, 2048, 4097, 8192, 16384, 30000, 50000, 65536]
FIRST_WINDOW_WORD = 24
WINDOWS_PER_TONE = 100


def lengths_of(tone):
    """Lengths of one tone: the lengths are paired short with long, and the pairs
    spread over the tones so that even and odd tones both get every range."""
    half = len(LENGTHS) // 2
    count = BUILD.n_tones
    lengths = []
    for k in range(half):
        if count >= len(LENGTHS):
            owners = (k, count - 1 - k)
        else:
            owners = (k % count if (k // count) % 2 == 0 else count - 1 - k % count,)
        if tone in owners:
            lengths += [LENGTHS[k], LENGTHS[-1 - k]]
    return lengths


def span_words():
    """Words that the longest set of windows of one tone needs, with room for gaps."""
    longest = max(sum(lengths_of(tone)) for tone in range(BUILD.n_tones))
    return longest // 8 + 160


def fill_windows(rng, program, lengths, end_sample):
    """Every length once, longest first, then the lengths again with random gaps,
    up to the end of the span and a bounded count."""
    cursor = 8 * FIRST_WINDOW_WORD + int(rng.integers(8))
    order = sorted(lengths, reverse=True)
    used = set()
    spare = end_sample - cursor - sum(lengths)
    mean_gap = max(1, spare // WINDOWS_PER_TONE)
    index = 0
    while len(program.windows) < WINDOWS_PER_TONE:
        fitting = [length for length in order if cursor + length + 16 <= end_sample]
        if not fitting:
            break
        if index < len(order) and order[index] in fitting:
            length = order[index]
        else:
            length = fitting[index % len(fitting)]
        index += 1
        start = cursor + (int(rng.integers(0, 2 * mean_gap)) if index > len(order) else int(rng.integers(4)))
        if start >> 3 in used:
            start = 8 * ((start >> 3) + 1) + int(rng.integers(8))
        if start + length > end_sample:
            continue
        program.window(start, length)
        used.add(start >> 3)
        cursor = start + length
    missing = set(lengths) - {length for _, length in program.windows}
    assert not missing, f"tone {program.tone}: lengths {missing} do not fit the span"


async def run_accuracy(sequence, name, rng, signals, frequencies, phases=None):
    """Windows of every length on every tone over one input, checked against the model."""
    words = span_words()
    adc = AdcStimulus(BUILD.n_lines, signals)
    env = sequence.bench(adc)
    await env.start()
    phases = phases or {}

    async def steps():
        s = Script(BUILD)
        programs = []
        for tone in range(BUILD.n_tones):
            program = ToneProgram(tone)
            program.set_freq(8 * FIRST_WORD + tone % 8, frequencies[tone])
            program.set_phase(8 * FIRST_WORD + tone % 8, phases.get(tone, int(rng.integers(1 << 32))))
            fill_windows(rng, program, lengths_of(tone), 8 * (words - 30))
            programs.append(program)
        program_discriminators(s, rng, adc, programs)
        for program in programs:
            program.push(s)
        count = sum(len(p.windows) for p in programs)
        env.log.info(f"{name}: {count} windows of {min(LENGTHS)} to {max(LENGTHS)} samples over {words} words,"
                     f" frequencies {[f'{f:#010x}' for f in frequencies]}")
        await load(env, s)
        await env.write(rm.REG_CTRL, rm.CTRL_START)
        await env.until_word(words)
        prediction = await verify(env, name)
        check_windows(env.log, prediction, programs)
        await expect_clean(env, prediction)

        # Report the worst error per length
        by_length = {}
        for records in prediction.records.values():
            for record in records:
                error = record.integral_error(record.observed)
                by_length[record.count] = max(by_length.get(record.count, 0.0), error)
                largest = max(abs(record.observed.i), abs(record.observed.q)) / (record.count * FULL_SCALE)
                by_length[("size", record.count)] = max(by_length.get(("size", record.count), 0.0), largest)
        for length in LENGTHS:
            env.log.info(f"{name}: length {length:6d}: worst error {by_length[length]:.4f} of the bound,"
                         f" largest |I| or |Q| {by_length[('size', length)]:.3f} of the full-scale integral")
        env.log.info(f"{name}: {describe_worst(prediction)}")

    await env.run(steps(), max_cycles=80000)


def sinusoid(n, freq, amplitude=32767.0, phase=0.0):
    return amplitude * np.cos(2 * np.pi * rm.signed(freq, 32) / 2**32 * n + phase)


class IntegralRandomInputSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED)
        n = 8 * span_words()
        signals = {line: rng.integers(-32768, 32768, n) for line in range(BUILD.n_lines)}
        frequencies = [random_frequency(rng, negative=bool(tone % 2)) for tone in range(BUILD.n_tones)]
        await run_accuracy(self, "integral_random_input", rng, signals, frequencies)


@pyuvm.test()
class test_integral_random_input(TopTest):
    """Uniform random input over the whole 16-bit range."""

    sequence = IntegralRandomInputSequence


class IntegralSinusoidalInputSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED + 1)
        n = np.arange(8 * span_words())
        signals = {}
        frequencies = [random_frequency(rng) for _ in range(BUILD.n_tones)]
        for line in range(BUILD.n_lines):
            carrier = random_frequency(rng, negative=bool(line % 2))
            signals[line] = clip16(sinusoid(n, carrier, phase=rng.uniform(0, 6.3)))
            for tone in tones_of_line(line)[::2]:
                frequencies[tone] = carrier
        await run_accuracy(self, "integral_sinusoidal_input", rng, signals, frequencies)


@pyuvm.test()
class test_integral_sinusoidal_input(TopTest):
    """A full-scale sinusoid per line. Even tones sit on its frequency, so their
    integrals grow at the largest rate, and odd tones are elsewhere."""

    sequence = IntegralSinusoidalInputSequence


class IntegralFullScaleInputSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED + 2)
        n = np.arange(8 * span_words())
        signals = {0: np.full(len(n), -32768)}
        frequencies = [random_frequency(rng) for _ in range(BUILD.n_tones)]
        phases = {}
        for k, tone in enumerate(tones_of_line(0)[::2]):
            frequencies[tone] = 0
            phases[tone] = [0, 0x4000_0000, 0x8000_0000, 0xC000_0000][k % 4]
        if BUILD.n_lines > 1:
            square = rm.freq_word(0.125)
            signals[1] = np.where(sinusoid(n, square, phase=0.1) >= 0, 32767, -32768)
            for k, tone in enumerate(tones_of_line(1)[::2]):
                frequencies[tone] = square
                phases[tone] = (int(0.1 / (2 * np.pi) * 2**32) + k * 0x4000_0000) & 0xFFFFFFFF
        await run_accuracy(self, "integral_full_scale_input", rng, signals, frequencies, phases)


@pyuvm.test()
class test_integral_full_scale_input(TopTest):
    """Full-scale input: the most negative sample on line 0 and a full-scale square
    wave on line 1. Even tones see it at full strength (F = 0 on line 0, the
    square wave's frequency on line 1) with I or Q at the full-scale integral."""

    sequence = IntegralFullScaleInputSequence
