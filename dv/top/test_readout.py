"""Readout tests at the ports of etq_top."""

import os

import numpy as np
import pyuvm

from base_test import TopSequence, TopTest
from env import verify
from model import regmap as rm
from model.readout import NcoLaw
from model.script import Script
from model.stimulus import AdcStimulus
from test_readout_common import (BUILD, FIRST_WORD, ToneProgram, check_windows, clip16, describe_worst,
                                 expect_clean, ideal_integral, last_tone, load, program_discriminators,
                                 random_frequency, read_errors, tones_of_line, worst_error)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
RANDOM_RUN_WORDS = 640
SHORT_LENGTHS = [1, 2, 3, 4, 5, 6, 7, 8, 9, 15, 16, 17]
LONGEST = 65536


async def run_and_verify(env, script, until_word, name):
    """Load a program, start, run up to a word, then stop and check every port."""
    env.log.info(f"{name}: loading {sum(op[0] == 'write' for op in script.ops)} register writes")
    await load(env, script)
    await env.write(rm.REG_CTRL, rm.CTRL_START)
    env.log.info(f"{name}: running to word {until_word}")
    await env.until_word(until_word)
    return await verify(env, name)


def pick_length(rng):
    draw = rng.random()
    if draw < 0.5:
        return int(rng.choice(SHORT_LENGTHS))
    if draw < 0.97:
        return int(rng.integers(18, 400))
    return int(rng.integers(400, 3000))


def random_tone_program(rng, tone, end_word):
    """Windows of random lengths and offsets, and retunes, one instruction per word.

    Every instruction after the opening pair sits in a word of its own, so a
    queue that issues one instruction per word keeps every one on time.
    """
    program = ToneProgram(tone)
    program.set_freq(8 * FIRST_WORD + int(rng.integers(8)), random_frequency(rng, negative=tone % 2 == 1))
    program.set_phase(8 * FIRST_WORD + int(rng.integers(8)), int(rng.integers(1 << 32)))
    used = {FIRST_WORD}
    cursor = 8 * (FIRST_WORD + 4) + int(rng.integers(8))
    while True:
        length = pick_length(rng)
        start = cursor if rng.random() < 0.4 else cursor + int(rng.integers(1, 60))
        while start >> 3 in used:
            start = 8 * ((start >> 3) + 1) + int(rng.integers(8))
        if start + length > 8 * end_word:
            break
        program.window(start, length)
        used.add(start >> 3)
        cursor = start + length

        # Retune now and then, inside the window or after it
        if rng.random() < 0.15:
            sample = start + int(rng.integers(1, length + 40))
            if sample >> 3 not in used and sample < 8 * end_word:
                used.add(sample >> 3)
                if rng.random() < 0.5:
                    program.set_freq(sample, random_frequency(rng))
                else:
                    program.set_phase(sample, int(rng.integers(1 << 32)))
    return program


def random_line_signal(rng, words, frequencies):
    """Noise over the full range plus tones at some of the programmed frequencies."""
    n = np.arange(8 * words)
    x = rng.uniform(-12000, 12000, len(n))
    for freq in frequencies:
        x += rng.uniform(2000, 5000) * np.cos(2 * np.pi * rm.signed(freq, 32) / 2**32 * n + rng.uniform(0, 6.3))
    return clip16(x)


class AllTonesRandomSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED)
        programs = [random_tone_program(rng, tone, RANDOM_RUN_WORDS - 40) for tone in range(BUILD.n_tones)]
        signals = {}
        for line in range(BUILD.n_lines):
            freqs = [program.freq_cmds[0][1] for program in programs if BUILD.line_of(program.tone) == line]
            signals[line] = random_line_signal(rng, RANDOM_RUN_WORDS + 100, freqs[:3])
        adc = AdcStimulus(BUILD.n_lines, signals)
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            program_discriminators(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            windows = sum(len(p.windows) for p in programs)
            retunes = sum(len(p.instructions) - len(p.windows) - 2 for p in programs)
            lengths = [length for p in programs for _, length in p.windows]
            env.log.info(f"seed {SEED}: {windows} windows on {BUILD.n_tones} tones, lengths {min(lengths)} to"
                         f" {max(lengths)}, {retunes} retunes between or inside windows")
            prediction = await run_and_verify(env, s, RANDOM_RUN_WORDS, "all_tones_random")
            check_windows(env.log, prediction, programs)
            await expect_clean(env, prediction)
            for tone in range(BUILD.n_tones):
                error, _ = worst_error(prediction, [tone])
                env.log.info(f"tone {tone} (line {BUILD.line_of(tone)}): {len(prediction.records[tone])} records,"
                             f" worst integral error {error:.4f} of the bound")
            env.log.info(f"all tones: {describe_worst(prediction)}")

        await env.run(steps(), max_cycles=60000)


@pyuvm.test()
class test_all_tones_random(TopTest):
    """Every tone runs windows at once, with random frequencies, phases, lengths,
    offsets and ADC input."""

    sequence = AllTonesRandomSequence


def coherent_pair(rng, tone_a, tone_b, freq_new):
    """Tone A runs on its own frequency, retunes to the new one and back to the
    common phase; tone B runs on the new frequency from the start."""
    freq_old = random_frequency(rng, negative=rm.signed(freq_new, 32) > 0)
    freq_other = random_frequency(rng)
    phase = int(rng.integers(1 << 32))
    a = ToneProgram(tone_a)
    b = ToneProgram(tone_b)
    a.set_freq(8 * FIRST_WORD + 1, freq_old)
    a.set_phase(8 * FIRST_WORD + 2, phase)
    b.set_freq(8 * FIRST_WORD + 1, freq_new)
    b.set_phase(8 * FIRST_WORD + 2, phase)

    # Old frequency, then the retune at an offset between two windows
    a.window(8 * 24 + 3, 40)
    a.window(8 * 39 + 3, 8)
    a.set_freq(8 * 40 + 3, freq_new)
    a.window(8 * 41 + 5, 30)

    # Phase step inside a window, and the return to the common phase between two
    a.window(8 * 50 + 1, 12)
    a.set_phase(8 * 50 + 6, int(rng.integers(1 << 32)))
    a.window(8 * 59 + 2, 10)
    a.set_phase(8 * 60 + 4, phase)

    # A second excursion to another frequency, returning inside a word
    a.set_freq(8 * 120 + 2, freq_other)
    a.window(8 * 121 + 1, 20)
    a.set_freq(8 * 125 + 6, freq_new)

    common = [(8 * 61, 64), (8 * 75 + 5, 100), (8 * 100 + 7, 9), (8 * 110 + 4, 1), (8 * 126 + 3, 50),
              (8 * 140, 300), (8 * 190 + 6, 8)]
    for start, length in common:
        a.window(start, length)
        b.window(start, length)
    b.window(8 * 30 + 2, 16)
    return a, b, freq_old


class CoherentRetuneSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED + 3)
        pairs = []
        for line in range(BUILD.n_lines):
            tones = tones_of_line(line)
            pairs += [(tones[0], tones[1]), (tones[2], tones[3])]
        news = [random_frequency(rng, negative=bool(k % 2)) for k in range(len(pairs))]
        programs = []
        olds = []
        for (tone_a, tone_b), freq_new in zip(pairs, news):
            a, b, old = coherent_pair(rng, tone_a, tone_b, freq_new)
            programs += [a, b]
            olds.append(old)
        words = 240
        n = np.arange(8 * (words + 60))
        signals = {}
        for line in range(BUILD.n_lines):
            x = rng.normal(0, 1500, len(n))
            for (tone_a, _), new, old in zip(pairs, news, olds):
                if BUILD.line_of(tone_a) == line:
                    x += 9000 * np.cos(2 * np.pi * rm.signed(new, 32) / 2**32 * n + rng.uniform(0, 6.3))
                    x += 4000 * np.cos(2 * np.pi * rm.signed(old, 32) / 2**32 * n)
            signals[line] = clip16(x)
        adc = AdcStimulus(BUILD.n_lines, signals)
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            program_discriminators(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            env.log.info(f"pairs {pairs}, new frequencies {[f'{f:#010x}' for f in news]}")
            prediction = await run_and_verify(env, s, words, "coherent_retune")
            check_windows(env.log, prediction, programs)
            await expect_clean(env, prediction)

            worst_pair = 0.0
            worst_continuous = None
            compared = 0
            for index, (tone_a, tone_b) in enumerate(pairs):
                a, b = programs[2 * index], programs[2 * index + 1]
                law_a, law_b = a.law(), b.law()
                by_start = {r.start: r for r in prediction.records[tone_b]}
                for record in prediction.records[tone_a]:
                    other = by_start.get(record.start)
                    samples = np.arange(record.start, record.close + 1)
                    if other is None or other.close != record.close:
                        continue
                    if not np.array_equal(law_a.phases(samples), law_b.phases(samples)):
                        continue
                    got_a, got_b = record.observed, other.observed
                    bound = record.tol + other.tol
                    gap = max(abs(got_a.i - got_b.i), abs(got_a.q - got_b.q))
                    worst_pair = max(worst_pair, gap / bound)
                    compared += 1
                    assert gap <= bound, (f"tones {tone_a} and {tone_b} differ by {gap} over samples"
                                          f" {record.start}..{record.close}, bound {bound:.0f}")

                    # Show that a phase-continuous retune would have been caught
                    continuous = continuous_law(a, record.start)
                    if continuous is not None:
                        i_c, q_c, tol = ideal_integral(adc, tone_a, continuous, record.start, record.count)
                        miss = max(abs(i_c - record.i), abs(q_c - record.q)) / tol
                        worst_continuous = miss if worst_continuous is None else min(worst_continuous, miss)
            env.log.info(f"{compared} windows compared between retuned and steady tones, largest difference"
                         f" {worst_pair:.4f} of the summed bounds")
            assert compared >= 6 * len(pairs), f"only {compared} windows could be compared"
            assert worst_continuous is not None and worst_continuous > 2.0, \
                f"a phase-continuous NCO would miss the integral by only {worst_continuous} bounds"
            env.log.info(f"a phase-continuous retune would miss by at least {worst_continuous:.1f} bounds")
            env.log.info(describe_worst(prediction))

        await env.run(steps(), max_cycles=40000)


@pyuvm.test()
class test_coherent_retune(TopTest):
    """SET_FREQ and SET_PHASE inside a word between windows: a retuned tone agrees with
    a tone that ran on the new frequency from the start."""

    sequence = CoherentRetuneSequence


def continuous_law(program, before):
    """Law of an NCO that accumulates phase, so that the last retune before
    `before` keeps the running phase instead of the absolute one."""
    changes = [(sample, freq) for sample, freq in sorted(program.freq_cmds) if sample < before]
    if len(changes) < 2:
        return None
    (_, old), (retune, new) = changes[-2], changes[-1]
    jump = ((rm.signed(old, 32) - rm.signed(new, 32)) * (retune - 1)) & 0xFFFFFFFF
    phases = [(sample, (value + jump) & 0xFFFFFFFF) for sample, value in program.phase_cmds]
    return NcoLaw(0, jump, program.freq_cmds, phases)


class OneSampleWindowOnSample7Sequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED + 4)
        adc = AdcStimulus(BUILD.n_lines, {line: clip16(rng.uniform(-32768, 32767, 8 * 200))
                                          for line in range(BUILD.n_lines)})
        env = self.bench(adc)
        await env.start()
        tones = sorted({0, last_tone()})
        starts = [8 * w + 7 for w in (20, 23, 31, 40, 41, 42, 60)]

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in tones:
                program = ToneProgram(tone)
                # Tone 0 keeps F = 0 and PH = 0, so each result is x(n) * 32767
                if tone != 0:
                    program.set_freq(8 * FIRST_WORD + 3, random_frequency(rng))
                    program.set_phase(8 * FIRST_WORD + 5, int(rng.integers(1 << 32)))
                for start in starts:
                    program.window(start, 1)
                programs.append(program)
            program_discriminators(s, rng, adc, programs)
            for program in programs:
                program.push(s)
                law = program.law()
                for start in starts:
                    i_sum, q_sum, tol = ideal_integral(adc, program.tone, law, start, 1)
                    for neighbour in (start - 1, start + 1):
                        i_n, q_n, _ = ideal_integral(adc, program.tone, law, neighbour, 1)
                        assert max(abs(i_n - i_sum), abs(q_n - q_sum)) > 2 * tol, \
                            f"tone {program.tone}: sample {neighbour} cannot be told from {start}"
            env.log.info(f"windows of one sample at {starts} on tones {tones}; neighbouring samples differ by"
                         " more than twice the bound")
            prediction = await run_and_verify(env, s, 80, "one_sample_window_on_sample_7")
            check_windows(env.log, prediction, programs)
            await expect_clean(env, prediction)
            for record in prediction.records[0][:3]:
                env.log.info(f"tone 0 sample {record.start}: x = {adc.port_word(0, record.start >> 3)[7]},"
                             f" I {record.observed.i} (model {record.i:.0f})")
            env.log.info(describe_worst(prediction))

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_one_sample_window_on_sample_7(TopTest):
    """One-sample windows on offset 7 of their words, on the first and last tone."""

    sequence = OneSampleWindowOnSample7Sequence


class TwoTonesSameFrequencySequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED + 5)
        freq = random_frequency(rng)
        phase = int(rng.integers(1 << 32))
        n = np.arange(8 * 260)
        x = 15000 * np.cos(2 * np.pi * rm.signed(freq, 32) / 2**32 * n + 0.7) + rng.normal(0, 3000, len(n))
        signal = clip16(x)
        adc = AdcStimulus(BUILD.n_lines, {line: signal for line in range(BUILD.n_lines)})
        env = self.bench(adc)
        await env.start()
        same = [0, 1] + ([BUILD.tones_per_line] if BUILD.n_lines > 1 else [])
        shifted = 2
        windows = [(8 * 20 + 3, 64), (8 * 30, 8), (8 * 31 + 7, 1), (8 * 32 + 2, 200), (8 * 60 + 5, 17),
                   (8 * 70 + 1, 1000), (8 * 200 + 6, 33)]

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in same + [shifted]:
                program = ToneProgram(tone)
                program.set_freq(8 * FIRST_WORD, freq)
                program.set_phase(8 * FIRST_WORD, phase if tone != shifted else phase ^ 0x4000_0000)
                for start, length in windows:
                    program.window(start, length)
                programs.append(program)

            # Judge the tones that share F and PH by one set of settings
            chosen = program_discriminators(s, rng, adc, programs[:1] + programs[-1:])
            settings = chosen[same[0]]
            for tone in same[1:]:
                s.discriminator(tone, settings.shift, settings.coef_a, settings.coef_b, settings.thr0, settings.thr1)
            for program in programs:
                program.push(s)
            env.log.info(f"tones {same} at F {freq:#010x} PH {phase:#010x}, tone {shifted} a quarter turn apart")
            prediction = await run_and_verify(env, s, 240, "two_tones_same_frequency")
            check_windows(env.log, prediction, programs)
            await expect_clean(env, prediction)
            reference = prediction.records[same[0]]
            worst = 0.0
            for tone in same[1:]:
                largest = 0
                for ref, record in zip(reference, prediction.records[tone]):
                    a, b = ref.observed, record.observed
                    gap = max(abs(a.i - b.i), abs(a.q - b.q))
                    largest = max(largest, gap)
                    worst = max(worst, gap / (ref.tol + record.tol))
                    assert gap <= ref.tol + record.tol, f"tone {tone} differs from tone {same[0]} by {gap}"
                    assert (a.state, a.leak) == (b.state, b.leak), f"tone {tone} is judged apart from tone {same[0]}"
                env.log.info(f"tone {tone} (line {BUILD.line_of(tone)}) against tone {same[0]}: largest difference"
                             f" {largest} LSB" + (", bit-identical" if largest == 0 else ""))
            for ref, record in zip(reference, prediction.records[shifted]):
                apart = max(abs(ref.i - record.i), abs(ref.q - record.q))
                assert apart > 2 * record.tol or record.count < 8, \
                    f"tone {shifted} cannot be told from tone {same[0]} over {record.describe()}"
            env.log.info(f"tones {same}: largest difference {worst:.6f} of the summed bounds")
            env.log.info(describe_worst(prediction))

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_two_tones_same_frequency(TopTest):
    """Tones at one frequency and phase give the same results for the same windows."""

    sequence = TwoTonesSameFrequencySequence


class HalfBandFrequencySequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED + 6)
        n = np.arange(8 * 200)
        alternating = np.where(n % 2 == 0, 32767, -32768)
        mixed = np.where(n < 8 * 60, alternating, clip16(rng.uniform(-32768, 32767, len(n))))
        adc = AdcStimulus(BUILD.n_lines, {line: mixed for line in range(BUILD.n_lines)})
        env = self.bench(adc)
        await env.start()
        phases = {0: 0, 1: 0x4000_0000, last_tone(): int(rng.integers(1 << 32))}
        windows = [(8 * 20, 1), (8 * 21 + 1, 1), (8 * 22 + 3, 8), (8 * 24 + 4, 9), (8 * 30 + 7, 100),
                   (8 * 60 + 2, 64), (8 * 80 + 5, 511), (8 * 150 + 1, 7)]

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone, phase in phases.items():
                program = ToneProgram(tone)
                program.set_freq(8 * FIRST_WORD + tone % 8, 0x8000_0000)
                program.set_phase(8 * FIRST_WORD + tone % 8, phase)
                for start, length in windows:
                    program.window(start, length)
                programs.append(program)
            program_discriminators(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            prediction = await run_and_verify(env, s, 180, "half_band_frequency")
            check_windows(env.log, prediction, programs)
            await expect_clean(env, prediction)
            for tone, phase in phases.items():
                record = prediction.records[tone][4]
                env.log.info(f"tone {tone} PH {phase:#010x} over {record.describe()}: I {record.observed.i}"
                             f" Q {record.observed.q} (model {record.i:.0f}, {record.q:.0f})")
            env.log.info(describe_worst(prediction))

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_half_band_frequency(TopTest):
    """F = 0x80000000, half the band, on three tones with different phases."""

    sequence = HalfBandFrequencySequence


class FullScaleLongestWindowSequence(TopSequence):
    async def body(self):
        words = 20 + LONGEST // 8 + 40
        n = np.arange(8 * words)
        signals = {0: np.full(len(n), -32768)}
        if BUILD.n_lines > 1:
            signals[1] = np.where(n % 2 == 0, 32767, -32768)
        adc = AdcStimulus(BUILD.n_lines, signals)
        env = self.bench(adc)
        await env.start()
        settings = {0: (0, 0), 1: (0, 0x8000_0000), 2: (0, 0x4000_0000), 3: (0, 0xC000_0000)}
        if BUILD.n_lines > 1:
            settings[BUILD.tones_per_line] = (0x8000_0000, 0)
            settings[BUILD.tones_per_line + 1] = (0x8000_0000, 0x4000_0000)
            settings[last_tone()] = (0x8000_0000, 0x8000_0000)

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone, (freq, phase) in settings.items():
                program = ToneProgram(tone)
                program.set_freq(8 * FIRST_WORD, freq)
                program.set_phase(8 * FIRST_WORD, phase)
                program.window(8 * 20 + tone % 8, LONGEST)
                programs.append(program)
            program_discriminators(s, rng_for(7), adc, programs)
            for program in programs:
                program.push(s)
            prediction = await run_and_verify(env, s, words - 10, "full_scale_longest_window")
            check_windows(env.log, prediction, programs)
            await expect_clean(env, prediction)
            for tone in settings:
                (record,) = prediction.records[tone]
                got = record.observed
                env.log.info(f"tone {tone} F {settings[tone][0]:#010x} PH {settings[tone][1]:#010x}:"
                             f" I {got.i} ({got.i / (LONGEST * 2**30):+.6f} of full scale), Q {got.q}"
                             f" ({got.q / (LONGEST * 2**30):+.6f}); model I {record.i:.0f} Q {record.q:.0f}")
            env.log.info(describe_worst(prediction))

        await env.run(steps(), max_cycles=30000)


@pyuvm.test()
class test_full_scale_longest_window(TopTest):
    """Full-scale input over 65,536-sample windows, at phases that put the whole
    integral in I or in Q and at half the band."""

    sequence = FullScaleLongestWindowSequence


def rng_for(offset):
    return np.random.default_rng(SEED + offset)


class BackToBackWindowsSequence(TopSequence):
    async def body(self):
        rng = rng_for(8)
        words = 40 + LONGEST // 8 + 40
        adc = AdcStimulus(BUILD.n_lines, {line: clip16(rng.normal(0, 9000, 8 * words))
                                          for line in range(BUILD.n_lines)})
        env = self.bench(adc)
        await env.start()
        chain = [(8 * 20 + 7, 1), (8 * 21, 1)]
        start = 8 * 22 + 1
        for length in (7, 8, 9, LONGEST):
            chain.append((start, length))
            start += length

        async def steps():
            s = Script(BUILD)
            programs = []
            for tone in sorted({0, last_tone()}):
                program = ToneProgram(tone)
                program.set_freq(8 * FIRST_WORD + 1, random_frequency(rng))
                program.set_phase(8 * FIRST_WORD + 2, int(rng.integers(1 << 32)))
                for first, length in chain:
                    program.window(first, length)
                programs.append(program)
            program_discriminators(s, rng, adc, programs)
            for program in programs:
                program.push(s)
            env.log.info(f"chain of windows (start, length): {chain}")
            prediction = await run_and_verify(env, s, words - 10, "back_to_back_windows")
            check_windows(env.log, prediction, programs)
            await expect_clean(env, prediction)
            for program in programs:
                records = prediction.records[program.tone]
                assert [r.seq for r in records] == list(range(len(chain))), "sequence numbers out of order"
                for record in records:
                    env.log.info(f"tone {program.tone} seq {record.seq}: samples {record.start}..{record.close},"
                                 f" close word {record.close_word}, I {record.observed.i} Q {record.observed.q}")
            env.log.info(describe_worst(prediction))

        await env.run(steps(), max_cycles=30000)


@pyuvm.test()
class test_back_to_back_windows(TopTest):
    """Windows that each start on the sample after the last one's end: 1 and 1
    across a word boundary, then 7, 8, 9 and 65,536 samples.

    The 7-sample window cannot follow the second one-sample window directly,
    because both would start in one word, so it begins on the next word."""

    sequence = BackToBackWindowsSequence


class TwoStartsInOneWordSequence(TopSequence):
    async def body(self):
        rng = rng_for(9)
        adc = AdcStimulus(BUILD.n_lines, {line: clip16(rng.normal(0, 9000, 8 * 200))
                                          for line in range(BUILD.n_lines)})
        env = self.bench(adc)
        await env.start()
        word = 30

        async def steps():
            s = Script(BUILD)
            first = ToneProgram(0)
            second = ToneProgram(1)
            for program in (first, second):
                program.set_freq(8 * FIRST_WORD, random_frequency(rng))
            first.window(8 * word + 2, 4)
            first.window(8 * word + 6, 2)
            first.window(8 * word + 6, 1)
            first.window(8 * (word + 10) + 1, 20)
            second.window(8 * word + 6, 2)
            second.window(8 * word + 2, 4)
            second.window(8 * word + 2, 3)
            second.window(8 * (word + 10) + 1, 20)
            kept = [(8 * word + 2, 4), (8 * word + 6, 2), (8 * (word + 10) + 1, 20)]
            program_discriminators(s, rng, adc, [first, second])
            # Push in program order, so tone 1 issues its later start first and a repeated sample second
            for program in (first, second):
                program.push(s, ordered=False)
            prediction = await run_and_verify(env, s, 120, "two_starts_in_one_word")
            for tone in (0, 1):
                got = [(r.start, r.length) for r in prediction.records[tone]]
                assert got == kept, f"tone {tone}: model windows {got}, expected {kept}"
                assert [r.seq for r in prediction.records[tone]] == [0, 1, 2]
                assert all(r.observed is not None for r in prediction.records[tone])
            error, counts = await read_errors(env)
            env.log.info(f"ERROR {error:#05x}, ILLEGAL count {counts[rm.COUNT_ILLEGAL]}")
            assert error == 1 << rm.ERR_ILLEGAL, f"ERROR {error:#05x}, expected ILLEGAL alone"
            assert counts[rm.COUNT_ILLEGAL] == 2, f"ILLEGAL count {counts[rm.COUNT_ILLEGAL]}, expected 2"
            assert sum(counts) == 2
            env.log.info("both tones opened the starts at offsets 2 and 6, numbered in start order, and dropped"
                         " the repeated sample")

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_two_starts_in_one_word(TopTest):
    """Window starts on two samples of one word both open, whichever is pushed first,
    and are numbered in start order. A second WINDOW on a sample that already
    starts one is dropped with ILLEGAL, gives no result, and numbering goes on
    without it."""

    sequence = TwoStartsInOneWordSequence


class ShortWindowsInOneWordSequence(TopSequence):
    async def body(self):
        rng = rng_for(10)
        adc = AdcStimulus(BUILD.n_lines, {0: clip16(rng.normal(0, 12000, 8 * 200))})
        env = self.bench(adc)
        await env.start()
        windows = [(800, 4), (804, 4)]

        async def steps():
            s = Script(BUILD)
            program = ToneProgram(0)
            program.set_freq(8 * FIRST_WORD, random_frequency(rng))
            for start, length in windows:
                program.window(start, length)
            program_discriminators(s, rng, adc, [program])
            program.push(s)
            prediction = await run_and_verify(env, s, 140, "short_windows_in_one_word")
            received = [record.observed for record in prediction.records[0] if record.observed is not None]
            error, counts = await read_errors(env)
            env.log.info(f"windows {windows}: {len(received)} records received, ERROR {error:#05x},"
                         f" ILLEGAL count {counts[rm.COUNT_ILLEGAL]}")
            law = program.law()
            assert len(received) == len(windows), f"{len(received)} results for {len(windows)} windows"
            for (start, length), record in zip(windows, received):
                i_sum, q_sum, tol = ideal_integral(adc, 0, law, start, length)
                assert abs(record.i - i_sum) <= tol and abs(record.q - q_sum) <= tol, \
                    f"window at {start}: I {record.i} Q {record.q}, ideal {i_sum:.0f} {q_sum:.0f}"
            assert error == 0, f"ERROR {error:#05x}"

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_short_windows_in_one_word(TopTest):
    """Two 4-sample windows at samples 800 and 804 give two results.

    The requirements allow windows of any length to start on any sample and
    follow each other back to back. The ports are first checked against the
    model, and then the records against the requirement."""

    sequence = ShortWindowsInOneWordSequence
