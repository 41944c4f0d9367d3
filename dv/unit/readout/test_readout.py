"""Readout line unit tests: windows, integrals and discriminators."""

import itertools
import random

import numpy as np
import pyuvm

from model import dsp
from readout_bench import (
    CFG_FIELDS,
    FIRST_GOOD_WORD,
    DiscCfg,
    Scenario,
    guarded,
    random_adc,
    random_cfg,
    sine_adc,
)
from readout_env import ReadoutSequence, ReadoutTest, budget

START_WORD = FIRST_GOOD_WORD + 2
MAX_P = (1 << 17) * (1 << 23) * 2
THR_MAX = (1 << 47) - 1
THR_MIN = -(1 << 47)
COEF_MAX = (1 << 17) - 1
COEF_MIN = -(1 << 17)
SAT_MAX = (1 << 23) - 1
SAT_MIN = -(1 << 23)


def base_scenario(name, words, seed):
    """Random input, a random frequency and phase and a random set per tone."""
    rng = random.Random(seed)
    sc = Scenario(name, words)
    sc.adc = random_adc(np.random.default_rng(seed), len(sc.adc))
    for tone in range(sc.tones):
        sc.set_freq(tone, 8 * FIRST_GOOD_WORD + rng.randrange(8), rng.getrandbits(32))
        sc.set_phase(tone, 8 * FIRST_GOOD_WORD + rng.randrange(8), rng.getrandbits(32))
        sc.set_disc(tone, 0, random_cfg(rng))
    return sc, rng


class StartOffsetsSequence(ReadoutSequence):
    async def body(self):
        sc, rng = base_scenario("start_offsets", START_WORD + 8 * 12 * 2 + 20, 101)
        lengths = [1, 5, 8, 13, 40, 3, 16, 29]
        for tone in range(sc.tones):
            offsets = list(range(8))
            rng.shuffle(offsets)
            for index, offset in enumerate(offsets * 2):
                word = START_WORD + 12 * index
                sc.window(tone, 8 * word + offset, lengths[(index + tone) % len(lengths)])
        await self.run_all("start_offsets", [sc])


@pyuvm.test()
class test_start_offsets(ReadoutTest):
    """Windows starting at every offset 0 to 7 with assorted lengths."""

    sequence = StartOffsetsSequence


class LengthsSequence(ReadoutSequence):
    async def body(self):
        long_word = START_WORD + 2
        words = long_word + 65536 // 8 + 8
        sc, rng = base_scenario("lengths", words, 102)
        index = 0
        for length in (1, 7, 8, 9):
            for offset in range(8):
                sc.window(0, 8 * (START_WORD + 4 * index) + offset, length)
                index += 1
        sc.window(1, 8 * long_word + 3, 65536)
        print("lengths: tone 0 lengths 1, 7, 8, 9 at offsets 0 to 7, tone 1 one window of 65,536")
        await self.run_all("lengths", [sc])


@pyuvm.test()
class test_lengths(ReadoutTest):
    """Lengths 1, 7, 8 and 9 at every offset, and one window of 65,536."""

    sequence = LengthsSequence


class SingleSampleOnOffset7Sequence(ReadoutSequence):
    async def body(self):
        sc, rng = base_scenario("single_sample", START_WORD + 60, 103)
        for tone in range(sc.tones):
            for index in range(10):
                sc.window(tone, 8 * (START_WORD + 5 * index + tone) + 7, 1)
        await self.run_all("single_sample", [sc])


@pyuvm.test()
class test_single_sample_on_offset_7(ReadoutTest):
    """One-sample windows on the last sample of a word."""

    sequence = SingleSampleOnOffset7Sequence


class BackToBackSequence(ReadoutSequence):
    async def body(self):
        long_word = START_WORD + 2
        words = long_word + 2 * 65536 // 8 + 8
        sc, rng = base_scenario("back_to_back", words, 104)
        word = START_WORD
        # Pairs of one sample on samples 7 and 8 of a word pair
        for _ in range(4):
            sc.window(0, 8 * word + 7, 1)
            sc.window(0, 8 * word + 8, 1)
            word += 3
        # Pairs of 7, since two starts would share a word in a longer chain
        for offset in range(8):
            start = 8 * word + offset
            if offset == 0:
                start += 1
            sc.window(0, start, 7)
            sc.window(0, start + 7, 7)
            word += 4
        # Chains of 8 and 9
        for length in (8, 9):
            start = 8 * word + 5
            for _ in range(12):
                sc.window(0, start, length)
                start += length
            word = start // 8 + 3
        # Two windows of 65,536 on tone 1
        start = 8 * long_word + 6
        sc.window(1, start, 65536)
        sc.window(1, start + 65536, 65536)
        print(f"back_to_back: short chains up to word {word}, two windows of 65,536 on tone 1")
        await self.run_all("back_to_back", [sc])


@pyuvm.test()
class test_back_to_back(ReadoutTest):
    """Windows on the sample after their predecessor's last, of 1, 7, 8, 9 and 65,536."""

    sequence = BackToBackSequence


class TwoClosesInOneWordSequence(ReadoutSequence):
    async def body(self):
        sc, rng = base_scenario("two_closes", START_WORD + 120, 105)
        for tone in range(sc.tones):
            word = START_WORD + tone
            # Natural close at offset 5, next window of two samples closes at 7
            sc.window(tone, 8 * word + 2, 20)
            sc.window(tone, 8 * (word + 2) + 6, 2)
            word += 8
            # Natural close at offset 0, next window of one sample at 1
            sc.window(tone, 8 * word + 1, 15)
            sc.window(tone, 8 * (word + 2) + 1, 1)
            word += 8
            # Truncated at offset 2, the new window closes at offset 6
            sc.window(tone, 8 * word + 4, 200)
            sc.window(tone, 8 * (word + 5) + 3, 4)
            word += 10
            # Truncated and new window on the last sample only
            sc.window(tone, 8 * word, 100)
            sc.window(tone, 8 * (word + 3) + 7, 1)
            word += 8
            # Closes at offsets 0 and 7 after a start on the previous word's last sample
            sc.window(tone, 8 * word + 7, 2)
            sc.window(tone, 8 * (word + 1) + 1, 7)
        await self.run_all("two_closes", [sc])


@pyuvm.test()
class test_two_closes_in_one_word(ReadoutTest):
    """Two windows of one tone closing in one word both give records, in window order."""

    sequence = TwoClosesInOneWordSequence


class EightWindowsInOneWordSequence(ReadoutSequence):
    async def body(self):
        sc, rng = base_scenario("eight_windows", START_WORD + 120, 116)
        for tone in range(sc.tones):
            word = START_WORD + 2 * tone
            for offset in range(8):
                sc.window(tone, 8 * word + offset, 1)
            word += 20
            # Carried window ending on sample 0, then one sample on each of 1 to 7
            sc.window(tone, 8 * (word - 3) + 5, 20)
            for offset in range(1, 8):
                sc.window(tone, 8 * word + offset, 1)
            word += 20
            # Four windows of two samples, the first two cut short by their successors
            sc.window(tone, 8 * word, 3)
            sc.window(tone, 8 * word + 2, 4)
            sc.window(tone, 8 * word + 4, 2)
            sc.window(tone, 8 * word + 6, 2)
            word += 20
            # Eight one-sample windows again, right after a long one ends on the word before
            sc.window(tone, 8 * (word - 8), 64)
            for offset in range(8):
                sc.window(tone, 8 * word + offset, 1)
        print("eight_windows: full words of one-sample windows, a carried close, truncation inside a word")
        await self.run_all("eight_windows", [sc])


@pyuvm.test()
class test_eight_windows_in_one_word(ReadoutTest):
    """Eight one-sample windows in one word, and a carried window closing on sample 0
    followed by seven one-sample windows."""

    sequence = EightWindowsInOneWordSequence


class TruncationSequence(ReadoutSequence):
    async def body(self):
        sc, rng = base_scenario("truncation", START_WORD + 160, 106)
        for tone in range(sc.tones):
            word = START_WORD + 3 * tone
            sc.window(tone, 8 * word + 3, 200)
            sc.window(tone, 8 * (word + 10) + 5, 50)
            sc.window(tone, 8 * (word + 13), 16)
            sc.window(tone, 8 * (word + 14) + 7, 9)
            sc.window(tone, 8 * (word + 15) + 1, 300)
            sc.window(tone, 8 * (word + 60) + 4, 8)
            sc.window(tone, 8 * (word + 70) + 2, 65536)
            sc.window(tone, 8 * (word + 71) + 2, 1)
        await self.run_all("truncation", [sc])


@pyuvm.test()
class test_truncation(ReadoutTest):
    """A start inside an open window truncates it with OVERLAP."""

    sequence = TruncationSequence


class StopAbortSequence(ReadoutSequence):
    async def body(self):
        stop = START_WORD + 60
        first, rng = base_scenario("stop_abort", stop + 1, 107)
        first.window(0, 8 * (START_WORD + 4) + 2, 100)
        # Ends one sample before the stop word's last, so it is not aborted
        first.window(0, 8 * (stop - 12), 8 * 12 + 7)
        first.window(0, 8 * stop + 7, 1000)
        first.window(0, 8 * (stop + 2) + 3, 20)
        if first.tones > 1:
            first.window(1, 8 * (START_WORD + 10) + 4, 16)
            first.window(1, 8 * (stop - 30) + 5, 2000)
            first.window(1, 8 * (stop + 14) + 7, 8)
            first.set_freq(1, 8 * (stop + 1), 0x1234_5678)
            first.set_phase(1, 8 * (stop + 9) + 4, 0x8000_0000)
        print(f"stop_abort: stop word {stop}, windows for words {stop + 2} and {stop + 14} discarded")
        second, _ = base_scenario("restart", START_WORD + 40, 108)
        second.freq_cmds = [dict() for _ in range(second.tones)]
        second.phase_cmds = [dict() for _ in range(second.tones)]
        for tone in range(second.tones):
            second.window(tone, 8 * START_WORD + tone, 64)
            second.window(tone, 8 * (START_WORD + 10) + 7, 33)
        await self.run_all("stop_abort", [first, second])


@pyuvm.test()
class test_stop_abort(ReadoutTest):
    """STOP aborts open windows and discards later ones, a new run starts at seq 0."""

    sequence = StopAbortSequence


class AdcGapSequence(ReadoutSequence):
    async def body(self):
        sc, rng = base_scenario("adc_gap", START_WORD + 90, 109)
        sc.window(0, 8 * START_WORD + 3, 8 * 40)
        sc.window(0, 8 * (START_WORD + 45), 16)
        if sc.tones > 1:
            sc.window(1, 8 * (START_WORD + 2) + 7, 64)
            sc.window(1, 8 * (START_WORD + 30), 24)
        sc.gaps = {
            0,
            1,
            5,
            START_WORD,
            START_WORD + 3,
            START_WORD + 10,
            START_WORD + 11,
            START_WORD + 12,
            START_WORD + 39,
            START_WORD + 45,
            START_WORD + 47,
            sc.stop_word,
        }
        self.begin("adc_gap")

        async def steps():
            await self.reset()
            print("adc_gap: four idle cycles with ADC valid low, not counted")
            await self.idle(8, gap_cycles=4)
            await self.run(sc)

        await guarded(self.dut, steps(), budget(sc) + 10, "adc_gap")


@pyuvm.test()
class test_adc_gap(ReadoutTest):
    """Words with ADC valid low while running count as zeros and as gaps."""

    sequence = AdcGapSequence


class TwoTonesSameFrequencySequence(ReadoutSequence):
    async def body(self):
        freq = 0x1C71_C71D
        sc, rng = base_scenario("same_frequency", START_WORD + 300, 110)
        noise = np.random.default_rng(110).normal(0.0, 300.0, len(sc.adc))
        sc.adc = sine_adc(len(sc.adc), freq, 0x0900_0000, amplitude=30000.0, noise=noise)
        for tone in range(sc.tones):
            sc.freq_cmds[tone] = {}
            sc.phase_cmds[tone] = {}
            sc.set_freq(tone, 8 * FIRST_GOOD_WORD, freq)
            sc.set_phase(tone, 8 * FIRST_GOOD_WORD, 0x0900_0000 + 0x2000_0000 * (tone % 2))
        for tone in range(sc.tones):
            sc.window(tone, 8 * START_WORD + 1, 1000)
            sc.window(tone, 8 * (START_WORD + 130) + tone, 700 + 13 * tone)
        await self.run_all("same_frequency", [sc])


@pyuvm.test()
class test_two_tones_same_frequency(ReadoutTest):
    """Two tones on one frequency word, against a coherent input."""

    sequence = TwoTonesSameFrequencySequence


class HalfBandSequence(ReadoutSequence):
    async def body(self):
        sc, rng = base_scenario("half_band", START_WORD + 100, 111)
        sc.adc = sine_adc(len(sc.adc), 0x8000_0000, 0, amplitude=32000.0)
        for tone in range(sc.tones):
            sc.freq_cmds[tone] = {}
            sc.phase_cmds[tone] = {}
            sc.set_freq(tone, 8 * FIRST_GOOD_WORD, 0x8000_0000)
            phase = [0, 0x4000_0000, 0x2000_0000, 0xC000_0000][tone % 4]
            sc.set_phase(tone, 8 * FIRST_GOOD_WORD, phase)
            sc.window(tone, 8 * START_WORD + tone, 8)
            sc.window(tone, 8 * (START_WORD + 4) + 3, 333)
            sc.window(tone, 8 * (START_WORD + 50) + 6, 1)
            sc.window(tone, 8 * (START_WORD + 51), 9)
        await self.run_all("half_band", [sc])


@pyuvm.test()
class test_half_band(ReadoutTest):
    """Frequency word 0x80000000, alternating samples."""

    sequence = HalfBandSequence


class FullScaleLongestSequence(ReadoutSequence):
    async def body(self):
        first_word = START_WORD
        words = first_word + 2 * 8192 + 12
        sc, rng = base_scenario("full_scale", words, 112)
        count = len(sc.adc)
        second = 8 * (first_word + 8192 + 2)
        freq = 0x0D1E_5A3F
        sc.adc = np.full(count, -32768, dtype=np.int64)
        for tone in range(sc.tones):
            sc.freq_cmds[tone] = {}
            sc.phase_cmds[tone] = {}
            sc.set_freq(tone, 8 * FIRST_GOOD_WORD, 0)
            sc.set_phase(tone, 8 * FIRST_GOOD_WORD, 0x4000_0000 * (tone % 2))
            sc.set_freq(tone, second - 8, freq)
            sc.set_phase(tone, second - 8, 0x8000_0000 * (tone % 2) + 0x1111_1111)
            sc.window(tone, 8 * first_word, 65536)
            sc.window(tone, second, 65536)
        # Second window follows tone 0's carrier sign at full scale
        n = np.arange(second, count)
        carrier, _ = dsp.nco_ideal(dsp.nco_phase(n, freq, 0x1111_1111))
        sc.adc[second:] = np.where(carrier >= 0, 32767, -32768)
        print("full_scale: constant -32768 at F 0, then the carrier's sign at F 0x0D1E5A3F")
        await self.run_all("full_scale", [sc])


@pyuvm.test()
class test_full_scale_longest(ReadoutTest):
    """Full-scale input over windows of 65,536 samples."""

    sequence = FullScaleLongestSequence


class IntegralAccuracySequence(ReadoutSequence):
    async def body(self):
        rng = random.Random(113)
        nprng = np.random.default_rng(113)
        lengths = [8, 9, 16, 100, 257, 1000, 4096, 10007, 30000, 65536]
        lengths += [int(round(2 ** rng.uniform(3, 16))) for _ in range(6)]
        gap = 4
        total_words = sum(length // 8 + gap + 2 for length in lengths)
        kinds = ("random", "sinusoidal", "full-scale")
        words = START_WORD + len(kinds) * total_words + 16
        sc = Scenario("integral", words)
        for tone in range(sc.tones):
            sc.set_disc(tone, 0, random_cfg(rng))
        word = START_WORD
        plan = []
        for kind in kinds:
            order = list(lengths)
            rng.shuffle(order)
            for length in order:
                offset = rng.randrange(8)
                start = 8 * word + offset
                freqs = [rng.getrandbits(32) for _ in range(sc.tones)]
                phases = [rng.getrandbits(32) for _ in range(sc.tones)]
                if kind != "random" and sc.tones > 1:
                    freqs[1] = freqs[0] if rng.random() < 0.5 else freqs[1]
                for tone in range(sc.tones):
                    sc.set_freq(tone, 8 * (word - 1), freqs[tone])
                    sc.set_phase(tone, 8 * (word - 1) + rng.randrange(8), phases[tone])
                    tone_length = length if tone == 0 else max(8, length - rng.randrange(8))
                    sc.window(tone, start, tone_length)
                end = 8 * (word + length // 8 + 2)
                n = np.arange(8 * word, end)
                if kind == "random":
                    sc.adc[8 * word : end] = nprng.integers(-32768, 32768, size=n.size)
                elif kind == "sinusoidal":
                    sc.adc[8 * word : end] = sine_adc(
                        end, freqs[0], phases[0], amplitude=rng.uniform(20000, 32000),
                        noise=nprng.normal(0, 200, end),
                    )[8 * word :]
                else:
                    carrier, _ = dsp.nco_ideal(dsp.nco_phase(n, freqs[0], phases[0]))
                    sc.adc[8 * word : end] = np.where(carrier >= 0, 32767, -32768)
                plan.append((kind, length, start))
                word = end // 8 + gap
        print(f"integral: {len(plan)} windows per tone over {words} words")
        board = await self.run_all("integral", [sc])
        print(
            f"integral: worst I/Q error {board.worst_fraction:.3e} of the full-scale integral, "
            f"target {2.0**-14:.3e} (2^-14)"
        )
        assert board.worst_fraction <= 2.0**-14


@pyuvm.test()
class test_integral_accuracy(ReadoutTest):
    """Integral within 2^-14 of full scale, windows of 8 to 65,536, three inputs."""

    sequence = IntegralAccuracySequence


def extreme_cases():
    """Phase, input level and set of each discriminator case."""
    cases = []
    # Both saturate negative, largest P
    cases.append((0x6000_0000, 32767, 64, DiscCfg(0, COEF_MIN, COEF_MIN, MAX_P - 1, MAX_P)))
    # Both saturate negative, coefficients at their positive ends, P on THR0
    low_p = COEF_MAX * SAT_MIN * 2
    cases.append((0x6000_0000, 32767, 64, DiscCfg(0, COEF_MAX, COEF_MAX, low_p, low_p - 1)))
    # Opposite saturation, thresholds at both ends
    cases.append((0x2000_0000, -32768, 64, DiscCfg(0, COEF_MIN, COEF_MAX, THR_MAX, THR_MIN)))
    cases.append((0x2000_0000, -32768, 64, DiscCfg(0, COEF_MAX, COEF_MIN, THR_MIN, THR_MAX)))
    # Positive saturation of I alone, P exactly on THR1
    top_p = COEF_MAX * SAT_MAX
    cases.append((0x0000_0000, 32767, 64, DiscCfg(0, COEF_MAX, 0, top_p - 1, top_p)))
    # Zero coefficients, P = 0 against thresholds -1 and 0
    cases.append((0x1000_0000, 20000, 64, DiscCfg(7, 0, 0, -1, 0)))
    # Shift 24 without saturation, then 25, 30 and 31 acting as 24
    for shift in (24, 25, 30, 31, 23):
        cases.append((0x3000_0000, 32767, 4096, ("shift", shift)))
    # Longest window at full scale, shift 0 and 31
    cases.append((0x0000_0000, -32768, 65536, DiscCfg(0, COEF_MAX, COEF_MIN, 0, MAX_P - 1)))
    cases.append((0x0000_0000, -32768, 65536, ("shift", 31)))
    return cases


def shift_case_cfg(shift, i_sum, q_sum):
    """Thresholds between the shift-24 projection and the literal shift's."""
    a, b = COEF_MAX, COEF_MIN
    effective = min(shift, 24)
    p_rule = a * dsp.sat(int(i_sum) >> effective, 24) + b * dsp.sat(int(q_sum) >> effective, 24)
    p_literal = a * dsp.sat(int(i_sum) >> shift, 24) + b * dsp.sat(int(q_sum) >> shift, 24)
    if p_rule == p_literal:
        p_literal = p_rule - (1 << 30)
    middle = (p_rule + p_literal) // 2
    return DiscCfg(shift, a, b, middle, p_rule + (1 << 22)), p_rule, p_literal


class DiscriminatorExtremesSequence(ReadoutSequence):
    async def body(self):
        cases = extreme_cases()
        spacing = 40
        word = START_WORD + 4
        starts = []
        for _, _, length, _ in cases:
            starts.append(word)
            word += max(spacing, length // 8 + spacing)
        sc = Scenario("disc_extremes", word + 8)
        sc.adc = np.zeros(len(sc.adc), dtype=np.int64)
        for tone in range(sc.tones):
            sc.set_freq(tone, 8 * FIRST_GOOD_WORD, 0)
        for index, ((phase, level, length, cfg), start) in enumerate(zip(cases, starts)):
            sc.adc[8 * (start - 2) : 8 * (start + length // 8 + 2)] = level
            for tone in range(sc.tones):
                sc.set_phase(tone, 8 * (start - 1), phase + tone * 0x0100_0000)
                sc.window(tone, 8 * start + 2 * (tone % 4), length)
                n = np.arange(8 * start + 2 * (tone % 4), 8 * start + 2 * (tone % 4) + length)
                c, s = dsp.nco_ideal(dsp.nco_phase(n, 0, phase + tone * 0x0100_0000))
                i_sum, q_sum = dsp.integrate_ideal(np.full(length, level), c, s)
                if isinstance(cfg, tuple):
                    tone_cfg, p_rule, p_literal = shift_case_cfg(cfg[1], i_sum, q_sum)
                    note = f"P {p_rule} by the rule, {p_literal} with the literal shift"
                else:
                    tone_cfg = cfg
                    note = ""
                # Sets change halfway between results
                sc.set_disc(tone, max(0, start - spacing // 2), tone_cfg)
                state, leak = tone_cfg.judge(i_sum, q_sum)
                print(
                    f"disc_extremes: case {index} tone {tone} L {length} I {i_sum:.0f} Q {q_sum:.0f} "
                    f"shift {tone_cfg.shift} A {tone_cfg.coef_a} B {tone_cfg.coef_b} "
                    f"THR0 {tone_cfg.thr0} THR1 {tone_cfg.thr1} -> state {state} leak {leak} {note}"
                )
        await self.run_all("disc_extremes", [sc])


@pyuvm.test()
class test_discriminator_extremes(ReadoutTest):
    """SHIFT 0, 23, 24, 25, 30 and 31, coefficient and threshold extremes, leak flag."""

    sequence = DiscriminatorExtremesSequence


def mix_score(old, new, points):
    """Field mixes of two sets that give an outcome neither whole set gives."""
    score = 0
    for size in range(1, len(CFG_FIELDS)):
        for fields in itertools.combinations(CFG_FIELDS, size):
            mixed = old.mix(new, fields)
            for i_sum, q_sum in points:
                outcome = mixed.judge(i_sum, q_sum)
                if outcome not in (old.judge(i_sum, q_sum), new.judge(i_sum, q_sum)):
                    score += 1
                    break
    return score


class SettingsChangeSequence(ReadoutSequence):
    async def body(self):
        rng = random.Random(115)
        change = START_WORD + 40
        sc = Scenario("settings_change", change + 60)
        sc.adc = np.full(len(sc.adc), 20000, dtype=np.int64)
        for tone in range(sc.tones):
            sc.set_freq(tone, 8 * FIRST_GOOD_WORD, 0)
            sc.set_phase(tone, 8 * FIRST_GOOD_WORD, 0x2000_0000 + 0x0800_0000 * tone)
        # One window of eight per word, so a result closes in every word
        for tone in range(sc.tones):
            for word in range(START_WORD, change + 40):
                sc.window(tone, 8 * word, 8)
        points = []
        for tone in range(sc.tones):
            c, s = dsp.nco_ideal(dsp.nco_phase(np.arange(8), 0, 0x2000_0000 + 0x0800_0000 * tone))
            points.append(dsp.integrate_ideal(np.full(8, 20000), c, s))
        best = None
        for _ in range(600):
            old = random_cfg(rng)
            new = random_cfg(rng)
            old = DiscCfg(rng.randrange(8, 16), old.coef_a, old.coef_b, old.thr0 >> 14, old.thr1 >> 14)
            new = DiscCfg(rng.randrange(8, 16), new.coef_a, new.coef_b, new.thr0 >> 14, new.thr1 >> 14)
            score = mix_score(old, new, points)
            if best is None or score > best[0]:
                best = (score, old, new)
        score, old, new = best
        print(f"settings_change: old {old}")
        print(f"settings_change: new {new}")
        print(f"settings_change: {score} of 30 field mixes give an outcome neither set gives")
        assert score >= 10
        for tone in range(sc.tones):
            sc.disc[tone] = [(0, old)]
            if tone % 2 == 0:
                sc.set_disc(tone, change, new)
            else:
                # Toggle every five words so every result meets a change
                for index, word in enumerate(range(change - 20, change + 30, 5)):
                    sc.set_disc(tone, word, new if index % 2 == 0 else old)
        await self.run_all("settings_change", [sc])


@pyuvm.test()
class test_settings_change(ReadoutTest):
    """Sets changed while results are in the pipeline judge each result whole."""

    sequence = SettingsChangeSequence


class CommitAroundBurstSequence(ReadoutSequence):
    async def body(self):
        rng = random.Random(117)
        spacing = 100
        delays = list(range(-24, 41))
        first_burst = START_WORD + 10
        sc = Scenario("commit_burst", first_burst + spacing * len(delays) + 20)
        sc.adc = random_adc(np.random.default_rng(117), len(sc.adc))
        for tone in range(sc.tones):
            sc.set_freq(tone, 8 * FIRST_GOOD_WORD, rng.getrandbits(32))
            sc.set_phase(tone, 8 * FIRST_GOOD_WORD, rng.getrandbits(32))
        # The two sets disagree on the state of nearly every result
        first = DiscCfg(4, 90000, 30000, 0, 1 << 35)
        second = DiscCfg(4, -90000, -30000, 0, -(1 << 35))
        needs = {"old": 0, "new": 0, "either": 0}
        for tone in range(sc.tones):
            sc.disc[tone] = [(0, first)]
            current = first
            for index, delay in enumerate(delays):
                word = first_burst + spacing * index
                # Eight closes in the burst word and one more in the next
                for offset in range(8):
                    sc.window(tone, 8 * word + offset, 1)
                sc.window(tone, 8 * (word + 1) + 3 + tone % 4, 1)
                commit = word + delay
                following = second if current == first else first
                sc.set_disc(tone, commit + 1, following)
                current = following
                if tone == 0:
                    for close_word in (word, word + 1):
                        if close_word <= commit - 32:
                            needs["old"] += 1
                        elif close_word >= commit + 16:
                            needs["new"] += 1
                        else:
                            needs["either"] += 1
        print(
            f"commit_burst: {len(delays)} bursts per tone, close words needing the old set "
            f"{needs['old']}, the new set {needs['new']}, either {needs['either']}"
        )
        board = await self.run_all("commit_burst", [sc])
        print(f"commit_burst: {board.records_checked} records checked, longest close word to record "
              f"{board.worst_record_delay} cycles")



@pyuvm.test()
class test_commit_around_burst(ReadoutTest):
    """A set change in each cycle from 24 before to 40 after a burst of eight closes."""

    sequence = CommitAroundBurstSequence