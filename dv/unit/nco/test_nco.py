"""Oscillator unit tests."""

import random

import numpy as np
import pyuvm

from model import dsp
from nco_bench import FIRST_GOOD_WORD, NcoSequence, NcoTest, Run, guarded

SFDR_TARGET_DBC = 84.0
SFDR_SAMPLES = 8192
SFDR_WORDS = SFDR_SAMPLES // 8

# Ten carriers over the band at both signs, each at least 30 bins from DC
# and from half the band so that the real outputs have a clean carrier
SFDR_FREQUENCIES = [
    0x0123_4567,
    -0x0123_4567,
    0x1234_5679,
    -0x2AAA_AAAB,
    0x3333_3333,
    0x4000_0001,
    -0x5555_5555,
    0x6789_ABCD,
    0x7F00_0001,
    -0x7EFF_FFFF,
]

# Phase law carriers, with exactly half the band and the tiny words
SPECIAL_FREQUENCIES = [
    0,
    1,
    -1,
    2,
    0x8000_0000,
    0x7FFF_FFFF,
    -0x7FFF_FFFF,
    0x4000_0000,
    -0x4000_0000,
    0x2000_0000,
    0x0000_8000,
    -0x0000_8001,
    0x1000_0001,
    0x5555_5555,
    -0x1234_5678,
]


class SfdrSequence(NcoSequence):
    async def body(self):
        bench = self.bench("sfdr")
        rng = random.Random(11)
        span = SFDR_WORDS + 16
        run = Run(FIRST_GOOD_WORD + span * len(SFDR_FREQUENCIES) + 4)
        starts = []
        for index, freq in enumerate(SFDR_FREQUENCIES):
            word = FIRST_GOOD_WORD + span * index
            run.freq(word, rng.randrange(8), freq)
            run.phase(word, rng.randrange(8), rng.getrandbits(32))
            starts.append(word + 8)

        async def steps():
            await bench.reset()
            seen, expected = await bench.run(run)
            got_cos, got_sin = bench.check(run, seen, expected)
            figures = []
            for freq, start in zip(SFDR_FREQUENCIES, starts):
                base = 8 * (start - FIRST_GOOD_WORD)
                cos = got_cos[base : base + SFDR_SAMPLES].astype(np.float64)
                sin = got_sin[base : base + SFDR_SAMPLES].astype(np.float64)
                real_cos = dsp.sfdr_dbc(cos)
                real_sin = dsp.sfdr_dbc(sin)
                complex_lo = dsp.sfdr_dbc(cos + 1j * sin)
                worst = min(real_cos, real_sin, complex_lo)
                figures.append((freq, worst))
                print(
                    f"sfdr: F {freq & 0xFFFFFFFF:#010x} ({freq / 2**32:+.6f} of the rate) "
                    f"C {real_cos:.1f} dBc, S {real_sin:.1f} dBc, C+jS {complex_lo:.1f} dBc"
                )
            low = [f"{freq & 0xFFFFFFFF:#010x}" for freq, worst in figures if worst < SFDR_TARGET_DBC]
            print(f"sfdr: lowest figure {min(w for _, w in figures):.1f} dBc, target {SFDR_TARGET_DBC}")
            assert not low, f"sfdr: below {SFDR_TARGET_DBC} dBc at {low}"

        await guarded(self.dut, steps(), run.words + 200, "sfdr")


@pyuvm.test()
class test_sfdr(NcoTest):
    """SFDR of C, S and C + jS over 8,192 samples at ten carriers."""

    sequence = SfdrSequence


class PhaseLawSequence(NcoSequence):
    async def body(self):
        bench = self.bench("phase_law")
        rng = random.Random(12)
        frequencies = SPECIAL_FREQUENCIES + [rng.getrandbits(32) for _ in range(40)]
        hold = 6
        run = Run(FIRST_GOOD_WORD + hold * len(frequencies) + 4)
        for index, freq in enumerate(frequencies):
            word = FIRST_GOOD_WORD + hold * index
            run.freq(word, rng.randrange(8), freq)
            run.phase(word + rng.randrange(hold), rng.randrange(8), rng.getrandbits(32))
        print(f"phase_law: {len(frequencies)} frequency words, {hold} words each")

        async def steps():
            await bench.reset()
            seen, expected = await bench.run(run)
            bench.check(run, seen, expected)

        await guarded(self.dut, steps(), run.words + 200, "phase_law")


@pyuvm.test()
class test_phase_law(NcoTest):
    """Phase law at special and random frequency words and phases."""

    sequence = PhaseLawSequence


class RetuneCoherenceSequence(NcoSequence):
    async def body(self):
        bench = self.bench("retune")
        rng = random.Random(13)
        run = Run(FIRST_GOOD_WORD + 8 * 24 + 8)
        run.phase(FIRST_GOOD_WORD, 0, 0x1357_9BDF)
        for index in range(24):
            word = FIRST_GOOD_WORD + 2 + 8 * index
            freq = rng.choice([0x0BAD_CAFE, -0x3000_0001, 0x7123_4567, 0x8000_0000, 3])
            run.freq(word, index % 8, freq ^ (index << 20))
        print("retune: 24 retunes, offsets 0 to 7 three times")

        async def steps():
            await bench.reset()
            seen, expected = await bench.run(run)
            bench.check(run, seen, expected)
            # Check that a phase-continuous retune would have been caught
            words = sorted(run.freq_cmds)
            for before, word in zip(words, words[1:]):
                offset, new = run.freq_cmds[word]
                old = run.freq_cmds[before][1]
                sample = 8 * word + offset
                jump = int(dsp.nco_phase(sample, new - old, 0))
                distance = min(jump, (1 << 32) - jump)
                assert distance >= 1 << 24, f"retune: stimulus at sample {sample} too weak"
            print("retune: every retune moves the phase by 2^24 or more against a continuous one")

        await guarded(self.dut, steps(), run.words + 200, "retune")


@pyuvm.test()
class test_retune_coherence(NcoTest):
    """SET_FREQ at every offset lands on the phase of the new word from sample 0."""

    sequence = RetuneCoherenceSequence


class SetPhaseSequence(NcoSequence):
    async def body(self):
        bench = self.bench("set_phase")
        rng = random.Random(14)
        run = Run(FIRST_GOOD_WORD + 5 * 24 + 8)
        run.freq(FIRST_GOOD_WORD, 3, 0x0ABC_DEF1)
        values = [0, 0x8000_0000, 0xFFFF_FFFF, 0x4000_0000, 0xC000_0000, 1]
        for index in range(24):
            value = values[index] if index < len(values) else rng.getrandbits(32)
            run.phase(FIRST_GOOD_WORD + 1 + 5 * index, (index * 3) % 8, value)

        async def steps():
            await bench.reset()
            seen, expected = await bench.run(run)
            bench.check(run, seen, expected)

        await guarded(self.dut, steps(), run.words + 200, "set_phase")


@pyuvm.test()
class test_set_phase(NcoTest):
    """SET_PHASE at every offset, including half a turn and wrap values."""

    sequence = SetPhaseSequence


class FreqAndPhaseSameSampleSequence(NcoSequence):
    async def body(self):
        bench = self.bench("same_sample")
        rng = random.Random(15)
        run = Run(FIRST_GOOD_WORD + 4 * 24 + 8)
        for index in range(24):
            word = FIRST_GOOD_WORD + 4 * index
            freq_offset = index % 8
            phase_offset = freq_offset if index < 8 else rng.randrange(8)
            run.freq(word, freq_offset, rng.getrandbits(32))
            run.phase(word, phase_offset, rng.getrandbits(32))
            print(f"same_sample: word {word} SET_FREQ at {freq_offset}, SET_PHASE at {phase_offset}")

        async def steps():
            await bench.reset()
            seen, expected = await bench.run(run)
            bench.check(run, seen, expected)

        await guarded(self.dut, steps(), run.words + 200, "same_sample")


@pyuvm.test()
class test_freq_and_phase_same_sample(NcoTest):
    """SET_FREQ and SET_PHASE on one sample, and on two samples of one word."""

    sequence = FreqAndPhaseSameSampleSequence


class ConsecutiveWordsSequence(NcoSequence):
    async def body(self):
        bench = self.bench("consecutive", junk_seed=16)
        rng = random.Random(16)
        run = Run(FIRST_GOOD_WORD + 80 + 24)
        for word in range(FIRST_GOOD_WORD, FIRST_GOOD_WORD + 40):
            run.freq(word, rng.randrange(8), rng.getrandbits(32))
            run.phase(word, rng.randrange(8), rng.getrandbits(32))
        for word in range(FIRST_GOOD_WORD + 60, FIRST_GOOD_WORD + 80, 2):
            run.freq(word, rng.randrange(8), rng.getrandbits(32))
            run.phase(word + 1, rng.randrange(8), rng.getrandbits(32))

        async def steps():
            await bench.reset()
            seen, expected = await bench.run(run)
            bench.check(run, seen, expected)

        await guarded(self.dut, steps(), run.words + 200, "consecutive")


@pyuvm.test()
class test_consecutive_words(NcoTest):
    """Commands on every word, with random fields while valid is low."""

    sequence = ConsecutiveWordsSequence


class StopDiscardsSequence(NcoSequence):
    async def body(self):
        bench = self.bench("stop")
        rng = random.Random(17)
        stop = 60
        first = Run(stop + 1, stop_word=stop)
        first.freq(40, 2, 0x1111_1111)
        first.phase(40, 6, 0x2222_2222)
        first.freq(stop, 5, 0x0765_4321)
        first.phase(stop, 7, 0x3333_3333)
        for word in (stop + 1, stop + 3, stop + 7, stop + 14):
            first.freq(word, rng.randrange(8), rng.getrandbits(32))
            first.phase(word, rng.randrange(8), rng.getrandbits(32))
        print(f"stop: stop word {stop}, commands held for words {stop + 1} to {stop + 14}")
        second = Run(80)
        second.phase(50, 1, 0x4444_4444)

        async def steps():
            await bench.reset()
            seen, expected = await bench.run(first)
            bench.check(first, seen, expected)
            carried = (bench.freq, bench.phase)
            print(
                f"stop: settings after the stop word F {carried[0] & 0xFFFFFFFF:#x} "
                f"PH {carried[1]:#x}"
            )
            assert carried == (0x0765_4321, 0x3333_3333)
            seen, expected = await bench.run(second)
            bench.check(second, seen, expected)

        await guarded(self.dut, steps(), first.words + 64 + second.words + 300, "stop")


@pyuvm.test()
class test_stop_discards(NcoTest):
    """STOP discards commands held for later words, settings carry to the next run."""

    sequence = StopDiscardsSequence


class ResetDefaultsSequence(NcoSequence):
    async def body(self):
        bench = self.bench("reset")
        run = Run(48)

        async def steps():
            await bench.reset()
            seen, expected = await bench.run(run)
            bench.check(run, seen, expected)

        await guarded(self.dut, steps(), run.words + 200, "reset")


@pyuvm.test()
class test_reset_defaults(NcoTest):
    """F and PH are zero after reset, so every sample is 32767 and 0."""

    sequence = ResetDefaultsSequence


class LargeWordNumbersSequence(NcoSequence):
    async def body(self):
        bench = self.bench("large_word")
        rng = random.Random(18)
        base = (1 << 33) + 3 * (1 << 24) - 40
        run = Run(160, base=base)
        for index in range(12):
            word = base + FIRST_GOOD_WORD + 10 * index + rng.randrange(4)
            run.freq(word, rng.randrange(8), rng.getrandbits(32))
            run.phase(word + 3, rng.randrange(8), rng.getrandbits(32))
        print(f"large_word: words {base} to {base + run.words - 1}, tag wrap at word {base + 40}")

        async def steps():
            await bench.reset()
            seen, expected = await bench.run(run)
            bench.check(run, seen, expected)

        await guarded(self.dut, steps(), run.words + 200, "large_word")


@pyuvm.test()
class test_large_word_numbers(NcoTest):
    """Phase law past 2^24 and 2^32 words, where command tags wrap.

    A run in simulation cannot count that far, so this run's word count
    starts there. The phase law depends on the full word number, so an
    oscillator that rebuilt it from the 24-bit command tag would fail here.
    """

    sequence = LargeWordNumbersSequence
