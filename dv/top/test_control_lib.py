"""Shared steps of the control tests: header names, bulk accesses and checks."""

import os
from pathlib import Path

import numpy as np

from env import verify
from model import regmap as rm
from model.cheader import Header

BUILD = rm.BUILDS[os.environ.get("ETQ_BUILD", "large")]
ROOT = Path(__file__).resolve().parents[2]
H = Header.read(ROOT / "sw" / "etq_regs.h")
IN_FLIGHT = 32
DRIVE_FIRST = H.ETQ_DRIVE_QUEUE_FIRST


def tones():
    return list(range(BUILD.n_tones))


def channels():
    return list(range(BUILD.n_drive))


def rng_for(salt):
    return np.random.default_rng(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + salt)


async def write_many(env, writes):
    """Writes in order through the register agent, several in flight."""
    await env.write_many(writes, IN_FLIGHT)


async def read_many(env, addrs):
    """Reads in order through the register agent, several in flight. Returns (data, resp) pairs."""
    return await env.read_many(addrs)


def instr_words(sample, opcode, arg=0, skip=0, tone_mask=0):
    """Four push words of an instruction, built with the header's macros."""
    return [H.ETQ_INSTR_SAMPLE_LO(sample), H.ETQ_INSTR_SAMPLE_HI(sample),
            H.ETQ_INSTR_CONTROL(opcode, skip, tone_mask), arg & 0xFFFFFFFF]


def push_writes(queue, words):
    return [(H.ETQ_QUEUE_PUSH(queue, index), word) for index, word in enumerate(words)]


def push_instr(queue, instr):
    """Push writes of a model instruction through the header's addresses."""
    return push_writes(queue, instr_words(instr.sample, instr.opcode, instr.arg, instr.skip, instr.tone_mask))


def envelope_writes(channel, samples, first=0):
    return [(H.ETQ_ENV(channel, first + k), H.ETQ_ENV_SAMPLE(ei, eq)) for k, (ei, eq) in enumerate(samples)]


def smooth_envelope(rng, count, scale=12000):
    phase = np.cumsum(rng.uniform(0.1, 0.4, count))
    magnitude = scale * (0.6 + 0.4 * rng.random(count))
    return list(zip(np.round(magnitude * np.cos(phase)).astype(int).tolist(),
                    np.round(magnitude * np.sin(phase)).astype(int).tolist()))


def tone_signal(rng, words, freqs, amplitude=9000, noise=800):
    """ADC samples holding a carrier per frequency word, with slow amplitude steps."""
    n = np.arange(8 * words)
    x = rng.normal(0, noise, len(n))
    for freq in freqs:
        cycles = rm.signed(freq, 32) / (1 << 32)
        steps = np.repeat(rng.choice([-1.0, 1.0], size=words // 4 + 1), 32)[:len(n)]
        x += amplitude / max(1, len(freqs)) * 2 * steps * np.cos(2 * np.pi * cycles * n + rng.uniform(0, 6.3))
    return np.clip(np.round(x), -32768, 32767).astype(np.int64)


async def check_all(env, name):
    """Stop, drain and check every port, register read and o_irq in every cycle against the model."""
    return await verify(env, name, check_values=True)


def expect(condition, message, failures, log):
    """Collect a failed check without stopping the test, so every check runs."""
    if not condition:
        failures.append(message)
        log.error(message)
