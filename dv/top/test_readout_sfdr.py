"""NCO spurious-free dynamic range at the DAC ports of etq_top."""

import os

import numpy as np
import pyuvm

from base_test import TopSequence, TopTest
from env import verify
from model import dsp
from model import regmap as rm
from model.script import Script
from test_readout_common import BUILD, FIRST_WORD, DriveProgram, expect_clean, load

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SFDR_TARGET_DBC = 84.0
WAVE_SAMPLES = rm.ENV_SAMPLES
CAPTURE_SAMPLES = 2 * WAVE_SAMPLES
CAPTURE_WORDS = CAPTURE_SAMPLES // 8
SEGMENT_WORDS = CAPTURE_WORDS + 16
FIRST_PULSE_WORD = FIRST_WORD + 8

# Frequencies on whole fractions of the band repeat their phase errors with a
# short period, so their spurs gather in few bins. Both signs are used.
FIXED_FREQUENCIES = [0x1000_0000, 0xD555_5555, 0x2492_4925, 0x1234_5679, 0x4000_0001, 0xFA00_0000]


def frequencies(rng):
    """Ten frequency words, kept far enough from DC and half the band that the
    carrier and its mirror stay apart in an 8,192-point transform."""
    chosen = list(FIXED_FREQUENCIES)
    while len(chosen) < 10:
        value = float(rng.uniform(0.01, 0.49)) * (1 if len(chosen) % 2 else -1)
        chosen.append(rm.freq_word(value))
    return chosen


def layout():
    """Channels used in parallel and the segments each one plays in turn."""
    if BUILD.n_drive >= 16:
        return [0, 5, 10, 15], 3
    return [0, BUILD.n_drive - 1], 5


class NcoSfdrAtDacSequence(TopSequence):
    async def body(self):
        rng = np.random.default_rng(SEED)
        freqs = frequencies(rng)
        channels, segments = layout()
        plan = []
        for index, freq in enumerate(freqs):
            segment, slot = divmod(index, len(channels))
            plan.append((channels[slot], segment, freq))
        assert max(segment for _, segment, _ in plan) < segments
        words = FIRST_PULSE_WORD + segments * SEGMENT_WORDS + 20
        env = self.bench()
        await env.start()

        async def steps():
            s = Script(BUILD)
            for channel in channels:
                s.envelope(channel, [(32767, 0)] * WAVE_SAMPLES)
                s.waveform(channel, 0, 0, WAVE_SAMPLES)
            programs = {channel: DriveProgram(channel) for channel in channels}
            for channel, segment, freq in plan:
                first = FIRST_PULSE_WORD + segment * SEGMENT_WORDS
                p = programs[channel]
                p.set_freq(8 * (first - 4) + 3, freq)
                p.set_phase(8 * (first - 4) + 3, int(rng.integers(1 << 32)))
                p.play(8 * first, 0)
                p.play(8 * first + WAVE_SAMPLES, 0)
            for p in programs.values():
                p.push(s)
            env.log.info(f"loading {WAVE_SAMPLES}-sample envelopes on channels {channels},"
                         f" {segments} segments of {CAPTURE_SAMPLES} samples each")
            await load(env, s)
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(words)
            prediction = await verify(env, "nco_sfdr_at_dac")
            await expect_clean(env, prediction)

            run = prediction.runs[0]
            figures = []
            for channel, segment, freq in plan:
                first = FIRST_PULSE_WORD + segment * SEGMENT_WORDS
                samples = []
                for word in range(first, first + CAPTURE_WORDS):
                    value = env.dac_word(run.cycle_of_word(word), channel)
                    assert value is not None, f"channel {channel} DAC word {word} is not known"
                    samples += value
                samples = np.array(samples, dtype=np.float64)
                figure = dsp.sfdr_dbc(samples)
                peak = int(np.max(np.abs(samples)))
                figures.append(figure)
                env.log.info(f"channel {channel} F {freq:#010x}"
                             f" ({rm.signed(freq, 32) / 2**32:+.6f} of the sample rate):"
                             f" SFDR {figure:.1f} dBc over {len(samples)} samples, peak {peak}")
            worst = min(figures)
            env.log.info(f"worst SFDR {worst:.1f} dBc over {len(figures)} frequencies, target {SFDR_TARGET_DBC} dBc")
            assert worst >= SFDR_TARGET_DBC, f"SFDR {worst:.1f} dBc is below {SFDR_TARGET_DBC} dBc"

        await env.run(steps(), max_cycles=120000)


@pyuvm.test()
class test_nco_sfdr_at_dac(TopTest):
    """A constant full-scale envelope (EI = 32767, EQ = 0) played as two 4,096-sample
    pulses back to back, so 8,192 consecutive DAC samples carry the bare NCO
    cosine, at ten frequencies."""

    sequence = NcoSfdrAtDacSequence
