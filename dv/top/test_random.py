"""Random programs on several tones and channels, checked against the model."""

import itertools
import os

import numpy as np
import pyuvm

from base_test import TopSequence, TopTest
from env import verify
from model import regmap as rm
from model.script import Script
from model.stimulus import AdcStimulus

BUILD = rm.BUILDS[os.environ.get("ETQ_BUILD", "large")]
TONES = [0, 5, 8, 15] if BUILD.n_tones == 16 else [0, 1, 2, 3]
CHANNELS = [0, 3, 9, 15] if BUILD.n_drive == 16 else [0, 1, 2, 3]
ENVELOPE_SAMPLES = 64
RUN_WORDS = 700


def tone_program(rng, tone, words):
    program = [rm.set_freq(8 * 16 + int(rng.integers(8)), int(rng.integers(1 << 32)))]
    cursor = 8 * 20 + int(rng.integers(8))
    last_word = None
    while cursor < 8 * (words - 60):
        start = cursor + int(rng.choice([0, 0, 0, rng.integers(1, 40)]))
        if start >> 3 == last_word and rng.random() > 0.2:
            start = 8 * (last_word + 1) + int(rng.integers(8))
        length = int(rng.choice([1, 2, 7, 8, 9, rng.integers(10, 200)]))
        program.append(rm.window(start, length))
        if rng.random() < 0.1:
            program.append(rm.set_phase(start + int(rng.integers(1, 30)), int(rng.integers(1 << 32))))
        last_word = start >> 3
        cursor = start + length
        if rng.random() < 0.15:
            cursor = start + max(1, length // 2)
    if rng.random() < 0.5:
        program.insert(int(rng.integers(1, len(program))), rm.play(8 * 100, 0))
    return program


def drive_program(rng, channel, words):
    program = [rm.set_freq(8 * 16, int(rng.integers(1 << 32))),
               rm.set_phase(8 * 16 + int(rng.integers(8)), int(rng.integers(1 << 32)))]
    cursor = 8 * 18 + int(rng.integers(8))
    while cursor < 8 * (words - 80):
        draw = rng.random()
        if draw < 0.15:
            mask = 0
            for tone in TONES:
                if rng.random() < 0.4:
                    mask |= 1 << tone
            first = int(rng.integers(1, 8))
            last = int(rng.integers(first, 12)) if rng.random() < 0.9 else first - 1
            timeout = int(rng.choice([0, 5, 40, 150]))
            program.append(rm.wait_branch(cursor, mask, first, last, timeout, skip=int(rng.integers(0, 3))))
            cursor += 8 * int(rng.integers(30, 80))
        elif draw < 0.2:
            program.append(rm.Instruction(cursor, int(rng.choice([0x00, 0x02, 0x06, 0xFF]))))
        else:
            program.append(rm.play(cursor, int(rng.integers(4))))
            if rng.random() < 0.1:
                program.append(rm.set_phase(cursor, int(rng.integers(1 << 32))))
            cursor += int(rng.choice([1, 5, 9, 16, rng.integers(17, 90)]))
    return program


def table_entries(rng):
    entries = []
    for index in range(12):
        mask = 0
        value = 0
        for tone in TONES:
            for bit in (tone, 16 + tone):
                if rng.random() < 0.3:
                    mask |= 1 << bit
                    value |= int(rng.integers(2)) << bit
        actions = {channel: int(rng.integers(4)) for channel in CHANNELS if rng.random() < 0.4}
        entries.append((index, mask, value, actions, int(rng.random() < 0.85)))
    return entries


def adc_signals(rng, words):
    n = np.arange(8 * words)
    signals = {}
    for line in range(BUILD.n_lines):
        x = rng.normal(0, 2500, len(n))
        for _ in range(3):
            x += rng.uniform(2000, 6000) * np.cos(2 * np.pi * rng.uniform(-0.5, 0.5) * n + rng.uniform(0, 6.3))
        signals[line] = np.clip(np.round(x), -32768, 32767).astype(np.int64)
    return signals


def load_setup(s, rng):
    """Envelopes, waveforms, discriminators and table entries for the used tones and channels."""
    for channel in CHANNELS:
        s.envelope(channel, [(int(a), int(b)) for a, b in rng.integers(-20000, 20000, (ENVELOPE_SAMPLES, 2))])
        for wave in range(4):
            start = int(rng.integers(0, 3))
            s.waveform(channel, wave, start, int(rng.integers(1, ENVELOPE_SAMPLES - 16 * start + 1)))
    for tone in TONES:
        s.discriminator(tone, shift=int(rng.integers(6, 14)), coef_a=int(rng.integers(-(1 << 17), 1 << 17)),
                        coef_b=int(rng.integers(-(1 << 17), 1 << 17)),
                        thr0=int(rng.integers(-(1 << 30), 1 << 30)), thr1=int(rng.integers(1 << 30, 1 << 34)))
    for index, mask, value, actions, enable in table_entries(rng):
        s.entry(index, mask, value, actions, enable)


def load_programs(s, rng, words):
    counts = {}
    for tone in TONES:
        program = tone_program(rng, tone, words)
        counts[f"tone {tone}"] = len(program)
        for instr in program:
            s.push_tone(tone, instr)
    for channel in CHANNELS:
        program = drive_program(rng, channel, words)
        counts[f"channel {channel}"] = len(program)
        for instr in program:
            s.push_drive(channel, instr)
    return counts


def summary(env, prediction):
    late = sum(q.late for q in prediction.queues.values())
    illegal = sum(q.illegal for q in prediction.queues.values())
    arms = prediction.arms
    env.log.info(f"model: {len(prediction.runs)} runs, {sum(len(r) for r in prediction.records.values())} windows,"
                 f" {sum(len(p.starts) for p in prediction.players.values())} pulses,"
                 f" {len(arms)} arms ({sum(a.taken for a in arms)} taken,"
                 f" {sum(a.timed_out for a in arms)} timed out, {sum(a.cancelled for a in arms)} cancelled),"
                 f" {late} late, {illegal} illegal, {len(prediction.dropped_starts)} collisions")


class RandomProgramsSequence(TopSequence):
    async def body(self):
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        rng = np.random.default_rng(seed)
        env = self.bench(AdcStimulus(BUILD.n_lines, adc_signals(rng, RUN_WORDS + 100)))
        await env.start()

        async def steps():
            s = Script(BUILD)
            load_setup(s, rng)
            counts = load_programs(s, rng, RUN_WORDS)
            env.log.info(f"seed {seed}: instructions per queue {counts}")
            await env.perform(s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(RUN_WORDS)
            summary(env, await verify(env, "random_programs"))

        await env.run(steps(), max_cycles=40000)


@pyuvm.test()
class random_programs(TopTest):
    """Random windows, pulses, retunes, waits and illegal instructions on four tones and channels."""

    sequence = RandomProgramsSequence


class RandomStopsGapsAndStallsSequence(TopSequence):
    async def body(self):
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 1000
        rng = np.random.default_rng(seed)
        first_words = 300
        valid = {line: rng.random(first_words + 600) > 0.02 for line in range(BUILD.n_lines)}
        env = self.bench(AdcStimulus(BUILD.n_lines, adc_signals(rng, first_words + 600), valid))
        stall_mask = (1 << BUILD.n_drive) - 1
        env.dac_ready = lambda cycle: stall_mask & ~(1 << (cycle % 53)) if cycle % 7 == 0 else stall_mask
        env.stream.set_pause_generator(itertools.cycle([False] * 40 + [True] * 14))
        await env.start()

        async def steps():
            s = Script(BUILD)
            load_setup(s, rng)
            counts = load_programs(s, rng, first_words)
            env.log.info(f"seed {seed}: first run instructions per queue {counts}")
            await env.perform(s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(first_words)

            # Stop, and start again at once, so the start waits for the drain
            await env.write(rm.REG_CTRL, rm.CTRL_STOP)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            status, _ = await env.read(rm.REG_STATUS)
            env.log.info(f"STATUS {status:#x} during the drain")
            assert status & 0x6 == 0x6, f"STATUS {status:#x} in the drain lacks STOPPING or START_HELD"
            while len(env.timebase.runs) < 2 or env.timebase.run_at(env.cycle + 1) is not env.timebase.runs[1]:
                await env.cycles(1)
            env.log.info(f"second run reads W = 0 in cycle {env.timebase.runs[1].w0}")

            # Push while running, some instructions too close to be on time
            for index in range(40):
                word = env.timebase.word(env.cycle) + int(rng.integers(8, 70))
                sample = 8 * word + int(rng.integers(8))
                if index % 2:
                    channel = CHANNELS[int(rng.integers(len(CHANNELS)))]
                    instr = rm.play(sample, int(rng.integers(4)))
                    s.push_drive(channel, instr)
                else:
                    tone = TONES[int(rng.integers(len(TONES)))]
                    s.push_tone(tone, rm.window(sample, int(rng.integers(1, 120))))
                await env.perform(s)
            await env.until_word(env.timebase.word(env.cycle) + 100)
            summary(env, await verify(env, "random_stops_gaps_and_stalls"))

        await env.run(steps(), max_cycles=50000)


@pyuvm.test()
class random_stops_gaps_and_stalls(TopTest):
    """Two runs joined by a START held in the drain, pushes while running, ADC gaps,
    DAC tready low and a stalling result stream."""

    sequence = RandomStopsGapsAndStallsSequence
