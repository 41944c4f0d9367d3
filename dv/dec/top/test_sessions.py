"""Decoder sessions at every error rate and size, against the model."""

import cocotb
import pyuvm

from dec_model import regmap as rm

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
            wide = Timing(period=160, spread=40, skew=60)
            profiles = ((fast_timing(env), 2 * d + 1, 4 * d), (wide, 2 * d + 1, 4 * d),
                        (fast_timing(env), 8 * d, 10 * d))
            for basis in (1, 0):
                for p in RATES:
                    for timing, shortest, longest in profiles:
                        n_rounds = int(rng.integers(shortest, longest + 1))
                        env.log.info(f"basis {'XZ'[basis]}, error rate {p:.1%}, {n_rounds} rounds, one every"
                                     f" {timing.period} cycles")
                        session = noise_session(env, basis, n_rounds, p, rng)
                        await run_session(env, qmap, session, rng, timing, round_timeout(timing))
            await env.finish("error_rates")

        await env.run(steps(), max_cycles=400_000)


@pyuvm.test()
class error_rates(DecTest):
    """Noise sessions in both bases at error rates 0, 0.1%, 1% and 3%: short ones
    with rounds close together and with rounds spread wide over the sources,
    and long ones of 8D to 10D rounds."""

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
            counts = (1, d - 1, d, 2 * d, 2 * d + 1, 20 * d + 3)
            for index, n_rounds in enumerate(counts):
                for basis in (index % 2, 1 - index % 2):
                    env.log.info(f"{n_rounds} rounds, basis {'XZ'[basis]}")
                    session = noise_session(env, basis, n_rounds, 0.01, rng)
                    await run_session(env, qmap, session, rng, timing, round_timeout(timing))
            await env.finish("round_counts")

        await env.run(steps(), max_cycles=600_000)


@pyuvm.test()
class round_counts(DecTest):
    """N_ROUNDS of 1, D - 1, D, 2D, 2D + 1 and 20D + 3 in both bases at 1%."""

    sequence = RoundCountsSequence


def row_round(basis, t, row):
    """Round whose detector row is window row `row` of a session's type t."""
    return row if t == basis else row + 1


def check_outcomes(env, runs, what):
    """Single isolated errors must be corrected: the outcome is the prepared value."""
    wrong = [run.number for run in runs if run.end is None or (run.end >> 3 & 1) != run.session.true_logical]
    env.log.info(f"{what}: {len(runs) - len(wrong)} of {len(runs)} outcomes equal the prepared logical value")
    assert not wrong, f"{what}: sessions {wrong} did not correct a single error"


class DataErrorsSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = fast_timing(env)
            runs = []
            for q in range(geom.n_data):
                basis = q % 2
                errors = [(int(rng.integers(0, d + 1)), t, q) for t in (0, 1)]
                env.log.info(f"data qubit {q}: errors (round, type, qubit) {errors}, basis {'XZ'[basis]}")
                session = error_session(geom, basis, d, rng, data_errors=errors)
                runs.append(await run_session(env, qmap, session, rng, timing, round_timeout(timing),
                                              check=q % 8 == 7))
            check_outcomes(env, runs, "data errors")
            await env.finish("data_errors")

        await env.run(steps(), max_cycles=60_000 + 1_500 * geom.n_data)


@pyuvm.test()
class data_errors(DecTest):
    """One X and one Z error on each data qubit in turn, at a random round."""

    sequence = DataErrorsSequence


class MeasurementErrorsSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = fast_timing(env)
            n_rounds = 4 * d + 3
            runs = []
            for index in range(2 * geom.n_stab):
                t, k = divmod(index, geom.n_stab)
                basis = index % 2
                errors = [(r, t, k) for r in (0, 2 * d + 1, n_rounds - 1)]
                env.log.info(f"ancilla {'XZ'[t]}{k}: measurement errors in rounds 0, {2 * d + 1} and"
                             f" {n_rounds - 1}, basis {'XZ'[basis]}")
                session = error_session(geom, basis, n_rounds, rng, meas_errors=errors)
                runs.append(await run_session(env, qmap, session, rng, timing, round_timeout(timing),
                                              check=index % 8 == 7))
            check_outcomes(env, runs, "measurement errors")
            await env.finish("measurement_errors")

        await env.run(steps(), max_cycles=60_000 + 3_000 * geom.n_stab * 2)


@pyuvm.test()
class measurement_errors(DecTest):
    """One measurement error on each ancilla in its first, middle and last round,
    2D + 1 rounds apart, so that no window holds two."""

    sequence = MeasurementErrorsSequence


class CommitBoundarySequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        def neighbours(t, q):
            """Data qubits that share a type-t stabilizer with q."""
            return sorted({p for support in geom.support[t] if q in support for p in support} - {q})

        async def steps():
            qmap = new_map(env, rng)
            timing = fast_timing(env)
            n_rounds = 3 * d + 2
            for basis in (1, 0):
                for pattern in ("measurement", "data", "chain", "pair"):
                    data, meas = [], []
                    for t in (0, 1):
                        boundary = int(rng.choice([d, 2 * d]))
                        k = int(rng.integers(geom.n_stab))
                        q = int(rng.choice(geom.support[t][k]))
                        before, after = row_round(basis, t, boundary - 1), row_round(basis, t, boundary)
                        if pattern == "measurement":
                            meas.append((before, t, k))
                        elif pattern == "data":
                            data.append((after, t, q))
                        elif pattern == "chain":
                            data.append((before, t, q))
                            meas.append((before, t, k))
                        else:
                            data.append((before, t, q))
                            data.append((after, t, int(rng.choice(neighbours(t, q)))))
                    env.log.info(f"{pattern} errors across the commit boundary, basis {'XZ'[basis]}:"
                                 f" data {data}, measurement {meas}")
                    session = error_session(geom, basis, n_rounds, rng, data_errors=data, meas_errors=meas)
                    await run_session(env, qmap, session, rng, timing, round_timeout(timing))
            await env.finish("commit_boundary")

        await env.run(steps(), max_cycles=100_000)


@pyuvm.test()
class commit_boundary(DecTest):
    """Errors on both sides of the first and second commit boundary of each type:
    a measurement error in the last committed row, a data error in the first row
    kept, a data and measurement error chain, and two data errors in adjacent rows."""

    sequence = CommitBoundarySequence


class BackToBackSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            await env.write(rm.REG_IRQ_ENABLE, 1 << rm.ERR_END)
            for index in range(8):
                basis = int(rng.integers(2))
                n_rounds = int(rng.integers(1, 3 * d + 1))
                timing = fast_timing(env, period=int(rng.integers(24, 64)), spread=int(rng.integers(2, 12)),
                                     skew=int(rng.integers(0, 16)))
                if index == 3:
                    timing.data_delay = -2 * timing.period
                env.log.info(f"session {index + 1} of 8: basis {'XZ'[basis]}, {n_rounds} rounds, period"
                             f" {timing.period}, data records {timing.data_delay or timing.period} cycles"
                             f" after the last round's")
                session = noise_session(env, basis, n_rounds, 0.01, rng)
                await run_session(env, qmap, session, rng, timing, round_timeout(timing), check=index == 4)
                if index == 4:
                    # Clear END and the decode counter between two sessions
                    await env.write(rm.REG_ERROR, 1 << rm.ERR_END)
                    await env.write(rm.count_addr(rm.COUNT_DECODES), 0)
                    await env.check_registers("after clearing END and DECODES")
            await env.finish("back_to_back")

        await env.run(steps(), max_cycles=120_000)


@pyuvm.test()
class back_to_back(DecTest):
    """Eight sessions at 1%, each START written as soon as the previous end record
    is taken, with varied sizes and timing, data records early in one of them,
    and the END interrupt enabled, cleared and raised again."""

    sequence = BackToBackSequence


class OutputStallsSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = fast_timing(env)
            patterns = (("stall", dict(stall=1 << 30)), ("random", dict(rng=rng, low=0.7)),
                        ("bursts", dict(stall=1500, period=1600)))
            for kind, options in patterns:
                env.log.info(f"output tready pattern {kind}")
                env.set_ready(kind, **options)
                session = noise_session(env, int(rng.integers(2)), 12 * d + 5, 0.01, rng)
                run = await run_session(env, qmap, session, rng, timing, round_timeout(timing), check=False)
                env.set_ready("always")
                await env.check_registers(f"after session {run.number}")
                counters = env.model.counters()
                env.log.info(f"session {run.number}: {counters['DROP']} records dropped so far,"
                             f" {counters['DECODES']} decodes, frames X {env.model.frames(0):#x}"
                             f" Z {env.model.frames(1):#x}")
            assert env.model.counters()["DROP"] > 0, "no record was dropped, the stall did not fill the staging"
            await env.finish("output_stalls")

        await env.run(steps(), max_cycles=200_000)


@pyuvm.test()
class output_stalls(DecTest):
    """Sessions with tready held low, low at random and low in long bursts: records
    are dropped and counted, the rest keep their order, and the frames stay exact."""

    sequence = OutputStallsSequence
