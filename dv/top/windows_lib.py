"""Shared stimulus and register helpers of the short-window and pre-roll tests."""

import os

import numpy as np

from model import regmap as rm

BUILD = rm.BUILDS[os.environ.get("ETQ_BUILD", "large")]
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
IN_FLIGHT = 32


def rng_for(salt):
    return np.random.default_rng(SEED * 1000 + salt)


def clip16(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def noise(rng, words, sigma=11000):
    return {line: clip16(rng.normal(0, sigma, 8 * words)) for line in range(BUILD.n_lines)}


async def load(env, script):
    """Perform a script's writes in order, several in flight."""
    pending = []
    for kind, a, b in script.ops:
        if kind == "wait":
            for event in pending:
                await event.wait()
            pending = []
            await env.cycles(a)
            continue
        if len(pending) >= IN_FLIGHT:
            await pending.pop(0).wait()
        pending.append(env.axil.init_write(a, (b & 0xFFFFFFFF).to_bytes(4, "little")))
    for event in pending:
        await event.wait()
    script.ops = []


async def read_errors(env):
    error, resp = await env.read(rm.REG_ERROR)
    assert resp == rm.RESP_OKAY
    counts = []
    for counter in range(rm.COUNTERS):
        value, resp = await env.read(rm.REG_COUNT_BASE + 4 * counter)
        assert resp == rm.RESP_OKAY
        counts.append(value)
    return error, counts
