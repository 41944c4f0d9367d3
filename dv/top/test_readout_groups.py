"""Instruction groups on one sample, at the ports of etq_top."""

import os

import numpy as np
import pyuvm

from base_test import TopSequence, TopTest
from env import verify
from model import dsp
from model import regmap as rm
from model.readout import outcome_options
from model.script import Script
from model.stimulus import AdcStimulus
from test_readout_common import (BUILD, FIRST_WORD, DriveProgram, ToneProgram, check_windows, choose_discriminator,
                                 clip16, describe_worst, expect_clean, ideal_integral, last_tone, load,
                                 program_discriminators, random_frequency, read_errors, shifted_law)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
ENVELOPE_SAMPLES = 64
WAVES = [(0, 24), (1, 40), (2, 8), (0, 64)]


def random_envelope(rng):
    """Envelope with a strong first sample in every 16-sample block, where waveforms begin."""
    phase = np.cumsum(rng.uniform(0.1, 0.4, ENVELOPE_SAMPLES))
    magnitude = 9000 + 9000 * rng.random(ENVELOPE_SAMPLES)
    magnitude[::16] = 20000
    ei = np.round(magnitude * np.cos(phase)).astype(int)
    eq = np.round(magnitude * np.sin(phase)).astype(int)
    return list(zip(ei.tolist(), eq.tolist()))


def load_channel(s, rng, channel):
    envelope = random_envelope(rng)
    s.envelope(channel, envelope)
    for wave, (start, length) in enumerate(WAVES):
        s.waveform(channel, wave, start, length)
    return envelope


def first_sample_margin(envelope, program, sample, wave):
    """How far the pulse's first DAC sample moves if the commands on its sample
    act one sample late, in player tolerances."""
    ei, eq = envelope[16 * WAVES[wave][0]]
    values = []
    for law in (program.law(), shifted_law(program, sample)):
        c, s = law.carrier(np.array([sample]))
        values.append(float(dsp.player_ideal(ei, eq, c, s)[0]))
    return abs(values[0] - values[1]) / dsp.PLAYER_TOLERANCE


def tone_margin(adc, program, sample, length):
    """How far a window's integral moves if the commands on its first sample act one sample late, in bounds."""
    i_sum, q_sum, tol = ideal_integral(adc, program.tone, program.law(), sample, length)
    i_late, q_late, _ = ideal_integral(adc, program.tone, shifted_law(program, sample), sample, length)
    return max(abs(i_sum - i_late), abs(q_sum - q_late)) / tol


def issue_report(env, prediction, queue, first_word=None):
    """Log how each instruction of a queue issued, and return the late ones."""
    run = prediction.runs[0]
    late = []
    for issue in prediction.queues[queue].issues:
        if first_word is not None and issue.instr.word < first_word:
            continue
        where = "idle" if issue.cycle < run.w0 else f"word {issue.cycle - run.w0}"
        status = issue.status + (", late to " + f"{issue.word}.{issue.offset}" if issue.late else "")
        env.log.info(f"queue {queue}: {issue.instr.describe()} issued in {where}: {status}")
        if issue.late or issue.status != "command":
            late.append(issue)
    return late


def adc_noise(rng, words):
    return {line: clip16(rng.normal(0, 11000, 8 * words)) for line in range(BUILD.n_lines)}


class ToneGroupsSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED)
        adc = AdcStimulus(BUILD.n_lines, adc_noise(rng, 200))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            programs = []
            groups = []
            for tone in sorted({0, last_tone()}):
                p = ToneProgram(tone)
                p.set_freq(8 * FIRST_WORD, random_frequency(rng))
                p.set_phase(8 * FIRST_WORD, int(rng.integers(1 << 32)))
                p.window(8 * 24 + 3, 20)

                # Retune first, then the window
                p.set_freq(8 * 40 + 5, random_frequency(rng))
                p.window(8 * 40 + 5, 6)
                p.set_phase(8 * 50 + 2, int(rng.integers(1 << 32)))
                p.window(8 * 50 + 2, 5)

                # Window first, then the retune
                p.window(8 * 60 + 7, 1)
                p.set_freq(8 * 60 + 7, random_frequency(rng))
                p.window(8 * 70, 3)
                p.set_phase(8 * 70, int(rng.integers(1 << 32)))

                # All three kinds on one sample
                p.set_freq(8 * 80 + 4, random_frequency(rng))
                p.set_phase(8 * 80 + 4, int(rng.integers(1 << 32)))
                p.window(8 * 80 + 4, 12)
                p.window(8 * 100 + 1, 30)
                programs.append(p)
                groups += [(p, sample, length) for sample, length in
                           [(8 * 40 + 5, 6), (8 * 50 + 2, 5), (8 * 60 + 7, 1), (8 * 70, 3), (8 * 80 + 4, 12)]]
            for p, sample, length in groups:
                margin = tone_margin(adc, p, sample, length)
                assert margin > 2, f"tone {p.tone}: a late retune at {sample} moves the integral by {margin:.2f} bounds"
            env.log.info(f"{len(groups)} groups; a retune one sample late would move each window's integral by at"
                         f" least {min(tone_margin(adc, p, a, b) for p, a, b in groups):.1f} bounds")
            program_discriminators(s, rng, adc, programs)
            for p in programs:
                p.push(s)
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(150)
            prediction = await verify(env, "tone_groups")
            check_windows(env.log, prediction, programs)
            await expect_clean(env, prediction)
            env.log.info(describe_worst(prediction))

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_tone_groups(TopTest):
    """SET_FREQ or SET_PHASE with a WINDOW on one sample, in either push order."""

    sequence = ToneGroupsSequence


class DriveGroupsSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED + 1)
        adc = AdcStimulus(BUILD.n_lines, adc_noise(rng, 240))
        env = self.bench(adc)
        await env.start()
        first, second, target = 1, BUILD.n_drive - 1, 2
        tone_a, tone_b = 0, last_tone()
        arm_samples = {first: 8 * 50, second: 8 * 52 + 7}
        satisfied = {first: 50, second: 61}

        async def steps():
            s = Script(BUILD)
            envelopes = {channel: load_channel(s, rng, channel) for channel in (first, second, target)}

            # Windows that decide the arms, with predictable states
            readouts = [ToneProgram(tone_a), ToneProgram(tone_b)]
            readouts[0].set_freq(8 * FIRST_WORD, random_frequency(rng))
            readouts[0].window(8 * 49 + 2, 7)
            readouts[1].set_freq(8 * FIRST_WORD, random_frequency(rng))
            readouts[1].window(8 * 52 + 1, 6)
            readouts[1].window(8 * 56 + 3, 40)
            states = {}
            for program in readouts:
                integrals = [ideal_integral(adc, program.tone, program.law(), *w) for w in program.windows]
                settings = choose_discriminator(rng, integrals)
                (states[program.tone],), _ = outcome_options(*integrals[-1], settings)
                s.discriminator(program.tone, settings.shift, settings.coef_a, settings.coef_b, settings.thr0,
                                settings.thr1)
            s.entry(1, mask=1 << tone_a, value=states[tone_a] << tone_a, actions={target: 3, first: 1})
            s.entry(3, mask=1 << tone_b, value=states[tone_b] << tone_b, actions={target: 2})
            env.log.info(f"tone {tone_a} closes on sample {arm_samples[first]} with state {states[tone_a]},"
                         f" tone {tone_b} closes on sample {arm_samples[second] - 1} and then in word"
                         f" {satisfied[second]} with state {states[tone_b]}")

            checks = []
            programs = []
            for channel, entries in ((first, (1, 2)), (second, (3, 3))):
                group = arm_samples[channel]
                mask = 1 << (tone_a if channel == first else tone_b)
                p = DriveProgram(channel)
                p.set_freq(8 * FIRST_WORD, random_frequency(rng))
                p.set_phase(8 * FIRST_WORD, int(rng.integers(1 << 32)))

                # Phase then pulse, and pulse then phase
                p.set_phase(8 * 30 + 3, int(rng.integers(1 << 32)))
                p.play(8 * 30 + 3, 0)
                p.play(8 * 40 + 6, 1)
                p.set_phase(8 * 40 + 6, int(rng.integers(1 << 32)))

                # Four kinds on one sample, the wait last so that it holds back nothing of its group
                p.set_freq(group, random_frequency(rng))
                p.set_phase(group, int(rng.integers(1 << 32)))
                p.play(group, 2)
                p.wait_branch(group, mask, entries[0], entries[1], 100)

                # Continuation at the resume distance and the two words after it
                resume = satisfied[channel] + 36
                p.play(8 * resume + 3, 3)
                p.set_phase(8 * (resume + 1) + 5, int(rng.integers(1 << 32)))
                p.play(8 * (resume + 2) + 1, 0)
                programs.append(p)
                checks += [(p, 8 * 30 + 3, 0), (p, 8 * 40 + 6, 1), (p, group, 2)]

            # Push the groups in the order written, not sorted, so each group keeps it
            for p in programs:
                for instr in p.instructions:
                    s.push_drive(p.channel, instr)
            for p, sample, wave in checks:
                margin = first_sample_margin(envelopes[p.channel], p, sample, wave)
                env.log.info(f"channel {p.channel} group at {sample}: a retune one sample late moves the first"
                             f" DAC sample by {margin:.1f} tolerances")
                assert margin > 2, "the group's first sample does not show a late retune"
            for program in readouts:
                program.push(s)

            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(satisfied[second] + 80)
            prediction = await verify(env, "drive_groups")
            check_windows(env.log, prediction, readouts)
            await expect_clean(env, prediction)
            arms = {arm.channel: arm for arm in prediction.arms}
            for channel in (first, second):
                arm = arms[channel]
                env.log.info(arm.describe())
                assert arm.taken and arm.satisfied_word == satisfied[channel], arm.describe()
                for issue in prediction.queues[rm.DRIVE_QUEUE_FIRST + channel].issues:
                    env.log.info(f"channel {channel}: {issue.instr.describe()} on time at {issue.word}.{issue.offset}")
            played = [(start.sample, start.source) for start in prediction.players[(0, target)].starts]
            env.log.info(f"channel {target} starts {played}")
            assert played == [(8 * (satisfied[channel] + rm.FEEDBACK_LATENCY), "feedback")
                              for channel in (first, second)]

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_drive_groups(TopTest):
    """SET_PHASE with PLAY, and SET_FREQ, SET_PHASE, PLAY and WAIT_BRANCH, on one sample.

    Each wait counts results from its own sample on: the first arm's tone closes
    a window exactly on the arm's sample, and the second arm's tone closes one
    on the sample before it, in the same word, which must not count."""

    sequence = DriveGroupsSequence


def burst(p, first_word, rng, kinds=("phase",)):
    """Groups on consecutive words, each holding the given retunes and a PLAY on one sample."""
    for word in range(first_word, first_word + rm.AHEAD):
        sample = 8 * word + int(rng.integers(8))
        if "freq" in kinds:
            p.set_freq(sample, random_frequency(rng))
        if "phase" in kinds:
            p.set_phase(sample, int(rng.integers(1 << 32)))
        p.play(sample, int(rng.integers(4)))


class GroupBurstSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED + 2)
        adc = AdcStimulus(BUILD.n_lines, adc_noise(rng, 300))
        env = self.bench(adc)
        await env.start()
        channels = [0, 1, 2, BUILD.n_drive - 1]

        async def steps():
            s = Script(BUILD)
            for channel in channels:
                load_channel(s, rng, channel)
            programs = [DriveProgram(channel) for channel in channels]
            burst(programs[0], FIRST_WORD, rng)
            programs[1].set_freq(8 * FIRST_WORD, random_frequency(rng))
            burst(programs[1], 200, rng)
            programs[2].set_freq(8 * FIRST_WORD, random_frequency(rng))
            for word in range(170, 200):
                programs[2].play(8 * word + int(rng.integers(8)), int(rng.integers(4)))
            burst(programs[2], 200, rng)
            programs[3].set_freq(8 * FIRST_WORD + 5, random_frequency(rng))
            burst(programs[3], 100, rng)
            burst(programs[3], 100 + rm.AHEAD, rng)
            for p in programs:
                p.push(s)

            # Window groups on a tone as well
            readout = ToneProgram(0)
            readout.set_freq(8 * FIRST_WORD, random_frequency(rng))
            for word in range(120, 120 + rm.AHEAD):
                sample = 8 * word + word % 4
                readout.set_phase(sample, int(rng.integers(1 << 32)))
                readout.window(sample, 5)
            program_discriminators(s, rng, adc, [readout])
            readout.push(s)

            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(250)
            prediction = await verify(env, "group_burst")
            late = {}
            for p in programs:
                late[p.channel] = issue_report(env, prediction, rm.DRIVE_QUEUE_FIRST + p.channel)
            late["tone 0"] = issue_report(env, prediction, 0, first_word=120)
            error, counts = await read_errors(env)
            env.log.info(f"late or dropped per queue: { {k: len(v) for k, v in late.items()} };"
                         f" ERROR {error:#05x}, LATE count {counts[rm.COUNT_LATE]},"
                         f" ILLEGAL count {counts[rm.COUNT_ILLEGAL]}")
            env.log.info(describe_worst(prediction))

        await env.run(steps(), max_cycles=30000)


@pyuvm.test()
class test_group_burst(TopTest):
    """SET_PHASE and PLAY groups on AHEAD consecutive words: on the first words of a
    run, in the middle of a run, right after a PLAY on every word, and twice
    AHEAD words in a row. The model decides which instructions, if any, are late."""

    sequence = GroupBurstSequence


class GroupBurstOverloadSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED + 3)
        env = self.bench()
        await env.start()
        channel = BUILD.n_drive - 1

        async def steps():
            s = Script(BUILD)
            load_channel(s, rng, channel)
            p = DriveProgram(channel)
            p.set_freq(8 * FIRST_WORD, random_frequency(rng))
            burst(p, 200, rng, kinds=("freq", "phase"))
            p.play(8 * 240 + 2, 3)
            p.push(s)
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(280)
            prediction = await verify(env, "group_burst_overload")
            late = issue_report(env, prediction, rm.DRIVE_QUEUE_FIRST + channel, first_word=200)
            error, counts = await read_errors(env)
            env.log.info(f"{len(late)} of {3 * rm.AHEAD} burst instructions late or dropped; ERROR {error:#05x},"
                         f" LATE count {counts[rm.COUNT_LATE]}, ILLEGAL count {counts[rm.COUNT_ILLEGAL]}")
            # Keep the stimulus meaningful: the burst must overrun the queue
            assert late, "the model finds no late instruction, so the burst does not load the queue as meant"

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_group_burst_overload(TopTest):
    """SET_FREQ, SET_PHASE and PLAY on one sample in AHEAD consecutive words, more
    than one instruction per word can carry. The model decides which are late
    and which late ones meet a command of their kind and are dropped."""

    sequence = GroupBurstOverloadSequence


class GroupsOnFirstWordSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED + 4)
        adc = AdcStimulus(BUILD.n_lines, adc_noise(rng, 200))
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            checks = []
            for channel in range(BUILD.n_drive):
                envelope = load_channel(s, rng, channel)
                p = DriveProgram(channel)
                sample = 8 * FIRST_WORD + channel % 8
                if channel % 2:
                    p.set_freq(sample, random_frequency(rng))
                p.set_phase(sample, int(rng.integers(1 << 32)))
                p.play(sample, channel % 4)
                p.play(8 * (FIRST_WORD + 20) + channel % 5, 3)
                p.push(s)
                checks.append(first_sample_margin(envelope, p, sample, channel % 4))
            env.log.info(f"a retune one sample late would move the first DAC sample by at least {min(checks):.1f}"
                         " tolerances")
            assert min(checks) > 2
            programs = []
            for tone in range(BUILD.n_tones):
                p = ToneProgram(tone)
                sample = 8 * FIRST_WORD + tone % 8
                p.set_freq(sample, random_frequency(rng))
                p.set_phase(sample, int(rng.integers(1 << 32)))
                p.window(sample, int(rng.integers(1, 40)))
                programs.append(p)
            program_discriminators(s, rng, adc, programs)
            for p in programs:
                p.push(s)
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(80)
            prediction = await verify(env, "groups_on_first_word")
            check_windows(env.log, prediction, programs)
            await expect_clean(env, prediction)
            run = prediction.runs[0]
            idle = sum(issue.cycle < run.w0 for q in prediction.queues.values() for issue in q.issues)
            env.log.info(f"{idle} instructions issued before the run started")
            env.log.info(describe_worst(prediction))

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class test_groups_on_first_word(TopTest):
    """Programs pushed before START that open with a group on word 16, the first
    word a program may use, are on time."""

    sequence = GroupsOnFirstWordSequence
