"""Result stream unit tests: one record per tone and cycle in, staging, drops and order."""

import random

import pyuvm

from readout_bench import guarded
from stream_bench import STAGING
from stream_env import StreamSequence, StreamTest


class FullRateReadySequence(StreamSequence):
    async def body(self):
        self.setup("full_rate", 301)

        async def steps():
            await self.reset()
            drops = await self.run(2000, [1.0] * self.tones, lambda step: True)
            assert sum(drops) == 0, f"drops {drops} with tready high"

        await guarded(self.dut, steps(), 2200, "full_rate")


@pyuvm.test()
class test_full_rate_ready(StreamTest):
    """Every tone gives a record in every cycle with tready high: nothing is dropped."""

    sequence = FullRateReadySequence


class BackpressureSequence(StreamSequence):
    async def body(self):
        self.setup("backpressure", 302)
        pattern = random.Random(303)
        stalls = set()
        step = 50
        while step < 5000:
            length = pattern.choice((1, 2, 5, 17, 30, 60, 200))
            stalls.update(range(step, step + length))
            step += length + pattern.choice((1, 3, 10, 40))

        async def steps():
            await self.reset()
            rates = [1.0, 0.5, 0.9, 0.1, 0.7, 0.3, 1.0, 0.05][: self.tones]
            rates += [0.6] * (self.tones - len(rates))
            drops = await self.run(5000, rates, lambda s: s not in stalls)
            assert drops[0] > 0, "the full-rate tone never filled its staging"

        await guarded(self.dut, steps(), 5300, "backpressure")


@pyuvm.test()
class test_backpressure(StreamTest):
    """Long and short stalls at several rates: order kept, drops only with a full staging."""

    sequence = BackpressureSequence


class StagingDepthSequence(StreamSequence):
    async def body(self):
        self.setup("staging_depth", 304)

        async def steps():
            await self.reset()
            drops = await self.run(60, [1.0] * self.tones, lambda s: s >= 50)
            kept = [self.sent[t] - drops[t] for t in range(self.tones)]
            print(f"staging_depth: kept {kept} of {self.sent} through a stall")
            # Sixteen staged, perhaps the offered one besides, and ten taken after the stall
            assert all(STAGING + 10 <= k <= STAGING + 1 + 10 for k in kept), f"kept {kept}"

        await guarded(self.dut, steps(), 300, "staging_depth")


@pyuvm.test()
class test_staging_depth(StreamTest):
    """A stall from the first record: each tone keeps the offered record and sixteen more."""

    sequence = StagingDepthSequence
