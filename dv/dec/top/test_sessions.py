"""Decoder sessions at every error rate and size, against the model."""

import cocotb
import pyuvm

from dec.tb.env import DecSequence, DecTest
from dec.tb.stimulus import Timing, error_session
from session_lib import fast_timing, new_map, noise_session, round_timeout, run_session, seeded

RATES = (0.0, 0.001, 0.01, 0.03)


class ErrorRatesSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = fast_timing(env)
            for basis in (1, 0):
                for p in RATES:
                    n_rounds = int(rng.integers(2 * d + 1, 4 * d + 1))
                    env.log.info(f"basis {'XZ'[basis]}, error rate {p:.1%}, {n_rounds} rounds")
                    session = noise_session(env, basis, n_rounds, p, rng)
                    await run_session(env, qmap, session, rng, timing, round_timeout(timing))
            await env.finish("error_rates")

        await env.run(steps(), max_cycles=400_000)


@pyuvm.test()
class error_rates(DecTest):
    """Noise sessions in both bases at error rates 0, 0.1%, 1% and 3%."""

    sequence = ErrorRatesSequence


class RoundCountsSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = fast_timing(env)
            counts = (1, d - 1, d, 2 * d, 2 * d + 1, 12 * d + 5)
            for index, n_rounds in enumerate(counts):
                for basis in (index % 2, 1 - index % 2):
                    env.log.info(f"{n_rounds} rounds, basis {'XZ'[basis]}")
                    session = noise_session(env, basis, n_rounds, 0.01, rng)
                    await run_session(env, qmap, session, rng, timing, round_timeout(timing))
            await env.finish("round_counts")

        await env.run(steps(), max_cycles=600_000)


@pyuvm.test()
class round_counts(DecTest):
    """N_ROUNDS of 1, D - 1, D, 2D, 2D + 1 and 12D + 5 in both bases at 1%."""

    sequence = RoundCountsSequence
