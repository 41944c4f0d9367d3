"""Chain tests at the ports of etq_top: pulses, windows and feedback."""

import os

import numpy as np
import pyuvm

from base_test import TopSequence, TopTest
from env import verify
from model import regmap as rm
from model.script import Script
from model.stimulus import AdcStimulus

BUILD = rm.BUILDS[os.environ.get("ETQ_BUILD", "large")]
DRIVE = 1
TONE = 0
TONE_FREQ = rm.freq_word(0.0625)


def random_envelope(rng, count, scale=14000):
    phase = np.cumsum(rng.uniform(0.1, 0.4, count))
    magnitude = scale * (0.6 + 0.4 * rng.random(count))
    ei = np.round(magnitude * np.cos(phase)).astype(int)
    eq = np.round(magnitude * np.sin(phase)).astype(int)
    return list(zip(ei.tolist(), eq.tolist()))


def readout_signal(rng, words, amplitude=12000, noise=1500):
    n = np.arange(8 * words)
    x = amplitude * np.cos(2 * np.pi * 0.0625 * n + 0.3) + 3000 * np.cos(2 * np.pi * 0.19 * n)
    x += rng.normal(0, noise, len(n))
    return np.clip(np.round(x), -32768, 32767).astype(np.int64)


async def check_identity(env):
    value, resp = await env.read(rm.REG_ID)
    assert resp == rm.RESP_OKAY and value == rm.BLOCK_ID, f"ID reads {value:#x} ({resp})"
    value, resp = await env.read(rm.REG_BUILD)
    assert resp == rm.RESP_OKAY and value == BUILD.build_word(), f"BUILD reads {value:#x}"
    env.log.info(f"ID {rm.BLOCK_ID:#x} and BUILD {value:#010x} ({BUILD.name} build) read back")


class PulsesAtEveryOffsetSequence(TopSequence):
    async def body(self):
        env = self.bench()
        await env.start()

        async def steps():
            rng = np.random.default_rng(11)
            await check_identity(env)
            s = Script(BUILD)
            s.envelope(DRIVE, random_envelope(rng, 64))
            s.waveform(DRIVE, 0, 0, 9)
            s.waveform(DRIVE, 1, 1, 17)
            s.waveform(DRIVE, 2, 2, 1)
            s.push_drive(DRIVE, rm.set_freq(8 * 16, rm.freq_word(0.0371)))
            s.push_drive(DRIVE, rm.set_phase(8 * 16, 0x2000_0000))
            starts = []
            starts += [(8 * 24 + 9 * k, 0) for k in range(8)]
            starts += [(8 * 40 + 3 + 17 * k, 1) for k in range(8)]
            starts += [(8 * 70 + 9 * k, 2) for k in range(8)]
            starts += [(8 * 90 + 5, 1), (8 * 91 + 2, 0)]
            for sample, wave in starts:
                s.push_drive(DRIVE, rm.play(sample, wave))
            env.log.info(f"loading {len(starts)} PLAYs on channel {DRIVE}, offsets"
                         f" {sorted({sample & 7 for sample, _ in starts})}")
            await env.perform(s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(110)
            prediction = await verify(env, "pulses_at_every_offset")

            player = prediction.players[(0, DRIVE)]
            run = prediction.runs[0]
            for start in player.starts:
                first = _first_nonzero(env, run, DRIVE, start.sample, start.end)
                where = "none" if first is None else f"{first >> 3}.{first & 7}"
                env.log.info(f"pulse waveform {start.wave} at sample {start.sample}"
                             f" ({start.word}.{start.sample & 7}), {start.end - start.sample} samples:"
                             f" first nonzero DAC sample {where}")
            assert len(player.starts) == len(starts)

        await env.run(steps(), max_cycles=12000)


@pyuvm.test()
class pulses_at_every_offset(TopTest):
    """PLAYs at all eight offsets, back to back, on one drive channel."""

    sequence = PulsesAtEveryOffsetSequence


class WindowsOnOneToneSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(23)
        adc = AdcStimulus(BUILD.n_lines, {BUILD.line_of(TONE): readout_signal(rng, 600)})
        env = self.bench(adc)
        await env.start()

        async def steps():
            s = Script(BUILD)
            s.discriminator(TONE, shift=12, coef_a=3, coef_b=-2, thr0=2_000_000, thr1=30_000_000)
            s.push_tone(TONE, rm.set_freq(8 * 16, TONE_FREQ))
            s.push_tone(TONE, rm.set_phase(8 * 16, 0x1000_0000))
            windows = [(8 * 30 + 5, 8), (8 * 31 + 5, 7), (8 * 32 + 4, 1), (8 * 33 + 7, 1), (8 * 34, 1),
                       (8 * 36 + 3, 9), (8 * 40 + 1, 100), (8 * 60 + 6, 1000), (8 * 200 + 2, 50),
                       (8 * 204 + 1, 20), (8 * 230, 2000)]
            for sample, length in windows:
                s.push_tone(TONE, rm.window(sample, length))
            env.log.info(f"loading {len(windows)} windows on tone {TONE}")
            await env.perform(s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(480)
            prediction = await verify(env, "windows_on_one_tone")
            for record in prediction.records[TONE]:
                got = results_of(record)
                env.log.info(f"window {record.describe()}: model I {record.i + 0.0:.0f} Q {record.q + 0.0:.0f}"
                             f" state {sorted(record.states)} leak {sorted(record.leaks)}; {got}")
            assert len(prediction.records[TONE]) == len(windows)

        await env.run(steps(), max_cycles=12000)


@pyuvm.test()
class windows_on_one_tone(TopTest):
    """Windows of several lengths and start offsets on one tone."""

    sequence = WindowsOnOneToneSequence


class FeedbackLatencySequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(37)
        adc = AdcStimulus(BUILD.n_lines, {BUILD.line_of(TONE): readout_signal(rng, 400)})
        env = self.bench(adc)
        await env.start()
        close_sample = 8 * 40 + 3 + 63

        async def steps():
            s = Script(BUILD)
            for channel in (0, DRIVE):
                envelope = random_envelope(rng, 64)
                # Make the conditional pulse's first sample large, so its arrival is unmistakable
                envelope[16] = (20000, 0)
                s.envelope(channel, envelope)
                s.waveform(channel, 0, 0, 12)
                s.waveform(channel, 3, 1, 24)
            s.discriminator(TONE, shift=0, coef_a=1, thr0=0, thr1=1 << 46)
            s.entry(2, mask=1 << TONE, value=1 << TONE, actions={DRIVE: 3})
            s.entry(5, mask=1 << TONE, value=0, actions={0: 3})
            s.push_tone(TONE, rm.set_freq(8 * 16, TONE_FREQ))
            s.push_tone(TONE, rm.window(8 * 40 + 3, 64))
            close_word = close_sample >> 3
            # Taken arm on DRIVE skips one PLAY, then plays one later
            s.push_drive(DRIVE, rm.wait_branch(8 * 30 + 1, 1 << TONE, 0, 63, 200, skip=1))
            s.push_drive(DRIVE, rm.play(8 * (close_word + 40), 0))
            s.push_drive(DRIVE, rm.play(8 * (close_word + 60) + 2, 0))
            # Arm on channel 0 that matches nothing. Its continuation sits at the resume
            # distance, so the third instruction (needing W + 38) is late by one word.
            s.push_drive(0, rm.wait_branch(8 * 30 + 4, 1 << TONE, 5, 5, 200))
            s.push_drive(0, rm.play(8 * (close_word + 36) + 1, 3))
            s.push_drive(0, rm.set_phase(8 * (close_word + 37), 0x4000_0000))
            s.push_drive(0, rm.set_freq(8 * (close_word + 37), rm.freq_word(0.05)))
            await env.perform(s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(close_word + 100)
            prediction = await verify(env, "feedback_latency")

            run = prediction.runs[0]
            close_cycle = run.cycle_of_word(close_word)
            arms = {arm.channel: arm for arm in prediction.arms}
            assert arms[DRIVE].taken and arms[DRIVE].satisfied_word == close_word
            assert not arms[0].taken and arms[0].satisfied_word == close_word
            fb_cycle = None
            for cycle in range(close_cycle, env.cycle + 1):
                word = env.dac_word(cycle, DRIVE)
                if word is not None and any(word):
                    fb_cycle = cycle
                    break
            assert fb_cycle is not None, "no conditional pulse on the DAC"
            first = env.dac_word(fb_cycle, DRIVE)
            env.log.info(f"window closes at sample {close_sample} (word {close_word}, cycle {close_cycle});"
                         f" conditional pulse first on the DAC in cycle {fb_cycle}, samples {first}")
            latency = fb_cycle - close_cycle
            env.log.info(f"feedback latency {latency} cycles")
            assert latency == rm.FEEDBACK_LATENCY, f"feedback latency {latency}, specified {rm.FEEDBACK_LATENCY}"
            assert first[0] != 0, "the conditional pulse does not start on sample 0 of its word"
            env.log.info(f"channel 0 resumes in word {arms[0].resume_cycle - run.w0}")
            continuation = prediction.queues[rm.DRIVE_QUEUE_FIRST].issues[1:]
            for n, issue in enumerate(continuation, 1):
                env.log.info(f"continuation {n}: {issue.instr.describe()} issues in word {issue.cycle - run.w0},"
                             f" {'late, takes effect on' if issue.late else 'on time at'}"
                             f" {issue.word}.{issue.offset}")
            assert [issue.late for issue in continuation] == [False, False, True]

        await env.run(steps(), max_cycles=12000)


@pyuvm.test()
class feedback_latency(TopTest):
    """A WAIT_BRANCH on one tone whose conditional pulse leaves at W + 32."""

    sequence = FeedbackLatencySequence


class FeedbackCollisionsAndTimeoutSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(41)
        adc = AdcStimulus(BUILD.n_lines, {BUILD.line_of(TONE): readout_signal(rng, 400)})
        env = self.bench(adc)
        await env.start()
        close_word = 50

        async def steps():
            s = Script(BUILD)
            for channel in range(4):
                s.envelope(channel, random_envelope(rng, 64))
                s.waveform(channel, 0, 0, 20)
                s.waveform(channel, 3, 2, 30)
            s.discriminator(TONE, shift=0, coef_a=1, thr0=0, thr1=1 << 46)
            s.entry(2, mask=1 << TONE, value=1 << TONE, actions={1: 3})
            s.entry(4, mask=1 << TONE, value=1 << TONE, actions={1: 0, 3: 0})
            s.push_tone(TONE, rm.set_freq(8 * 16, TONE_FREQ))
            s.push_tone(TONE, rm.window(8 * 30 + 6, 8 * (close_word - 30) + 1))
            s.push_drive(0, rm.wait_branch(8 * 25, 1 << TONE, 0, 3, 100))
            s.push_drive(2, rm.wait_branch(8 * 25 + 7, 1 << TONE, 4, 9, 100))
            s.push_drive(1, rm.play(8 * (close_word + 32) + 5, 0))
            s.push_drive(3, rm.wait_branch(8 * 26, 1 << 1, 0, 63, 10))
            s.push_drive(3, rm.play(8 * (26 + 10 + 36), 3))
            await env.perform(s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(close_word + 120)
            prediction = await verify(env, "feedback_collisions_and_timeout")
            arms = {arm.channel: arm for arm in prediction.arms}
            assert arms[0].taken and arms[2].taken and arms[3].timed_out
            assert len(prediction.dropped_starts) == 2
            assert prediction.counters[rm.COUNT_COLLISION] == (1, 1)
            for run, start in prediction.dropped_starts:
                env.log.info(f"dropped start: channel {start.channel} {start.source} at sample {start.sample}")
            for start in prediction.players[(0, 1)].starts + prediction.players[(0, 3)].starts:
                env.log.info(f"played: channel {start.channel} {start.source} waveform {start.wave}"
                             f" at sample {start.sample}")

        await env.run(steps(), max_cycles=12000)


@pyuvm.test()
class feedback_collisions_and_timeout(TopTest):
    """Two arms satisfied by one window start channel 1 on one word, and a PLAY there
    too: the lower arm wins and the channel counts one collision for that word. A third arm
    times out."""

    sequence = FeedbackCollisionsAndTimeoutSequence


class LongestWindowFullScaleSequence(TopSequence):
    async def body(self):
        words = 8400
        adc = AdcStimulus(BUILD.n_lines, {0: np.full(8 * words, -32768)})
        env = self.bench(adc)
        await env.start()
        tones = {0: 0, 1: 0x8000_0000, 2: 0}

        async def steps():
            s = Script(BUILD)
            for tone, freq in tones.items():
                s.discriminator(tone, shift=0, coef_a=-1, thr0=1 << 22, thr1=(1 << 23) - 1)
                s.push_tone(tone, rm.set_freq(8 * 16, freq))
                s.push_tone(tone, rm.window(8 * 20 + tone, 65536))
            await env.perform(s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(20 + 8192 + 8)
            prediction = await verify(env, "longest_window_full_scale")
            for tone in tones:
                (record,) = prediction.records[tone]
                env.log.info(f"tone {tone} F {tones[tone]:#010x}: {record.describe()}, model I {record.i:.0f}"
                             f" Q {record.q + 0.0:.0f}; {results_of(record)}")

        await env.run(steps(), max_cycles=12000)


@pyuvm.test()
class longest_window_full_scale(TopTest):
    """Full-scale input over 65,536-sample windows, on two tones at one frequency
    and one tone at half the band."""

    sequence = LongestWindowFullScaleSequence


def _first_nonzero(env, run, channel, first, end):
    for sample in range(first, end):
        cycle = run.cycle_of_word(sample >> 3)
        word = env.dac_word(cycle, channel)
        if word is not None and word[sample & 7] != 0:
            return sample
    return None


def results_of(record):
    if record.observed is None:
        return "no record"
    got = record.observed
    return f"received I {got.i} Q {got.q} state {got.state} leak {got.leak}"
