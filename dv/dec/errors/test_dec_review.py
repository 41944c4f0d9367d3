"""Review tests of the decoder: the owed cases of the third design review round."""

import cocotb
import pyuvm

from dec.tb.env import DecSequence, DecTest
from dec.tb.stimulus import QubitMap
from dec.top.session_lib import new_map, noise_session, seeded
from dec_model import regmap as rm
from errors_lib import (
    Plan,
    ancilla,
    begin,
    clean_timing,
    counters,
    end_fields,
    expect_change,
    expect_flags,
    play_plan,
    reset_with,
    run_plan,
)

QUIET = dict(STALE=0, EARLY=0, DUPLICATE=0, MISSING=0)


def with_reset_measurements(env, qmap, session, rng, timing, calibrate=()):
    """A plan whose programs first measure every qubit once, as a reset does.

    The tones in `calibrate` first run 1,000 to 1,100 other windows."""
    geom = env.geom
    for q in calibrate:
        qmap.tones.take(qmap.tone[q], 1000 + int(rng.integers(100)))
    reset_seq = {q: qmap.tones.take(qmap.tone[q]) for q in range(geom.n_qubits)}
    plan = Plan(qmap, session, rng, timing)
    for source in {s for s, _ in qmap.tone.values()}:
        plan.delay_source(source, 12)
    for q, seq in reset_seq.items():
        plan.add(q % 4, q, seq, int(rng.integers(2)))
    return plan


class OneRoundSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            for basis in (1, 0, 1, 0):
                session = noise_session(env, basis, 1, 0.02, rng)
                plan = Plan(qmap, session, rng, timing)
                run = await run_plan(env, plan, round_timeout=0)
                assert run.end is not None, f"N_ROUNDS = 1, basis {'XZ'[basis]}: no end record"
                fields = end_fields(run.end)
                end = expect_flags(env, run.number, absent=("STOPPED", "TIMEOUT", "MISSING"))
                assert end.outcome_valid and fields["outcome_valid"], "N_ROUNDS = 1: outcome not valid"
                other = len(env.model.commits(run.number, 1 - basis))
                assert other == 0, f"N_ROUNDS = 1: the model has {other} commits of the other type"
                env.log.info(f"N_ROUNDS = 1, basis {'XZ'[basis]}: end record with outcome"
                             f" {fields['outcome']} after {fields['rounds']} round, model outcome"
                             f" {end.outcome}")
            await env.finish("one_round")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class one_round(DecTest):
    """N_ROUNDS = 1 in both bases, twice each: the other type has no detector rows,
    and the end record arrives with a valid logical outcome."""

    sequence = OneRoundSequence


class ResetMeasurementSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            timeout = 3 * timing.period
            ancillas = [ancilla(geom, t, k) for t in (0, 1) for k in range(geom.n_stab)]
            late_lost = late_seq = None
            for basis in (1, 0, 1):
                calibrate = [q for q in ancillas if rng.random() < 0.5]
                session = noise_session(env, basis, 2 * d + 1, 0.01, rng)
                plan = with_reset_measurements(env, qmap, session, rng, timing, calibrate)
                firsts = sorted({qmap.seq[q] for q in ancillas})
                before = counters(env)
                lost = int(rng.integers(geom.n_data))

                # Send the previous session's lost data record early in this one
                if late_seq is not None:
                    plan.add(0, late_lost, late_seq, 1)
                plan.remove(lost)
                run = await run_plan(env, plan, round_timeout=timeout)
                expect_change(env, before, "reset measurements and a late data record", STALE=0,
                              EARLY=0, DUPLICATE=0, MISSING=1)
                end = expect_flags(env, run.number, present=("TIMEOUT",))
                assert end.outcome_valid and run.end is not None, "reset measurements: no outcome"
                env.log.info(f"session {run.number}: {len(firsts)} different first sequence numbers over"
                             f" {len(ancillas)} ancillas, {len(calibrate)} tones ran 1,000 other windows,"
                             f" data qubit {lost} lost, outcome {end_fields(run.end)['outcome']}")
                late_lost, late_seq = lost, plan.seq(lost)
                await env.sources.driver.wait_idle()
            await env.finish("reset_measurement")

        await env.run(steps(), max_cycles=60_000)


@pyuvm.test()
class reset_measurement(DecTest):
    """Programs that start with a reset measurement of every qubit, ancillas with
    first sequence numbers far apart, and one data record of each session lost and
    sent late in the next: nothing is counted but the one MISSING of each."""

    sequence = ResetMeasurementSequence


class StartDelaySequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            timeout = 4 * timing.period
            for basis in (1, 0):
                before = counters(env)
                plan = Plan(qmap, noise_session(env, basis, 3 * d, 0.01, rng), rng, timing)
                run = await run_plan(env, plan, round_timeout=timeout, margin=3000)
                expect_change(env, before, "records 3,000 cycles after START", **QUIET)
                expect_flags(env, run.number, absent=("TIMEOUT", "STALE", "EARLY"))
                env.log.info(f"session {run.number}: first records {run.offset - run.start} cycles after"
                             f" START, round timeout {timeout}")
            await env.finish("start_delay")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class start_delay(DecTest):
    """START written 3,000 cycles before the first records, with a round timeout
    of four round periods: no round times out and nothing is counted."""

    sequence = StartDelaySequence


class LostRecordSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            timeout = 6 * timing.period
            for basis in (1, 0):
                n_rounds = 4 * d
                before = counters(env)
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.01, rng), rng, timing)
                t, k = int(rng.integers(2)), int(rng.integers(geom.n_stab))
                lost_round = int(rng.integers(1, n_rounds - 1))
                plan.remove(ancilla(geom, t, k), lost_round)
                run = await run_plan(env, plan, round_timeout=timeout)
                expect_change(env, before, "one record lost upstream", STALE=0, EARLY=0, DUPLICATE=0,
                              MISSING=1)
                expect_flags(env, run.number, present=("MISSING",), absent=("TIMEOUT", "STALE", "EARLY"))
                env.log.info(f"session {run.number}: ancilla {'XZ'[t]}{k} round {lost_round} lost, filled"
                             f" by the next record with a timeout of {timeout} cycles")
            await env.finish("lost_record")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class lost_record(DecTest):
    """One ancilla record lost upstream with a round timeout of six round periods:
    the next record of that ancilla fills it at once, one MISSING, no timeout,
    STALE or EARLY."""

    sequence = LostRecordSequence


class SilentSourceSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=48, data_delay=12)
            timeout = timing.period // 2
            for basis in (1, 0):
                n_rounds = 2 * d + 1
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.01, rng), rng, timing)
                source = qmap.tone[ancilla(geom, basis, int(rng.integers(geom.n_stab)))][0]
                on_source = [q for q in range(geom.n_qubits) if qmap.tone[q][0] == source]
                data = sum(1 for q in on_source if q < geom.n_data)
                missing = (len(on_source) - data) * n_rounds + data
                plan.silence_source(source)
                before = counters(env)
                run = await run_plan(env, plan, round_timeout=timeout)
                expect_change(env, before, f"source {source} silent", STALE=0, EARLY=0, MISSING=missing)
                expect_flags(env, run.number, present=("TIMEOUT", "MISSING"))
                env.log.info(f"session {run.number}: source {source} silent, {len(on_source) - data} ancillas"
                             f" and {data} data qubits filled at the timeout")
            await env.finish("silent_source")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class silent_source(DecTest):
    """A source that delivers nothing in a whole session: its ancilla bits are
    filled round by round at the timeout and its data bits at the data timeout."""

    sequence = SilentSourceSequence


class SkewSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=40, spread=2, skew=0, data_delay=60)
            timeout = 100
            n_rounds = 3 * d
            for basis, skew in ((1, timeout - 20), (0, timeout + 20)):
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.01, rng), rng, timing)
                source = qmap.tone[ancilla(geom, 1 - basis, int(rng.integers(geom.n_stab)))][0]
                late = [q for q in range(geom.n_data, geom.n_qubits) if qmap.tone[q][0] == source]

                # Keep the last two rounds on time over the timeout, so every late record
                # arrives while the session waits for its data records
                rounds = n_rounds if skew < timeout else n_rounds - 2
                for q in late:
                    for r in reversed(range(rounds)):
                        at = plan.where(q, plan.seq(q, r))[0]
                        plan.move(q, r, at + skew)
                before = counters(env)
                run = await run_plan(env, plan, round_timeout=timeout)
                after = counters(env)
                if skew < timeout:
                    expect_change(env, before, f"skew {skew} under the timeout", **QUIET)
                    expect_flags(env, run.number, absent=("TIMEOUT",))
                else:
                    assert after["STALE"] - before["STALE"] == len(late) * rounds, (
                        f"skew over the timeout: the model counts {after['STALE'] - before['STALE']} STALE"
                    )
                    expect_flags(env, run.number, present=("TIMEOUT", "STALE", "MISSING"))
                env.log.info(f"session {run.number}: {len(late)} ancillas on source {source} late by {skew}"
                             f" cycles, round timeout {timeout}")
            await env.finish("skew")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class skew(DecTest):
    """The ancilla records of one source late by 20 cycles less than the round
    timeout, then by 20 cycles more: nothing counted, then every late record STALE
    after its round was filled."""

    sequence = SkewSequence


class ResetHeldSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=24 if d > 3 else 16)
            n_rounds = 30 * d
            plan = Plan(qmap, noise_session(env, 1, n_rounds, 0.01, rng), rng, timing)
            start, number = await begin(env, qmap, 1, n_rounds)
            offset = await play_plan(env, plan, start)

            # Reset for long in mid-session while the sources hold and stage their records
            await env.to_edge(offset + plan.schedule.round_end[3 * d])
            task, after = await reset_with(env, 1000, lambda: env.raw_write(rm.REG_CTRL, rm.CTRL_START))
            await task
            assert not env.sources.driver.idle(), "reset held: the sources had nothing staged"
            env.predictor.flush()
            assert env.model.sessions()[-1:] == [1], "START in the first cycle after reset was not taken"
            await env.cycles(200)
            await env.stop_session()
            await env.wait_end(1)

            # Run the next session on the same tones while the staged records arrive
            qmap = QubitMap(env.build, env.geom, rng, tones=qmap.tones)
            before = counters(env)
            session = noise_session(env, 0, 3 * d, 0.01, rng)
            run = await run_plan(env, Plan(qmap, session, rng, timing))
            expect_change(env, before, "staged records of the session cut by reset", **QUIET)
            assert run.end is not None and end_fields(run.end)["outcome_valid"], "no outcome after reset"
            await env.sources.driver.wait_idle()
            await env.finish("reset_held")

        await env.run(steps(), max_cycles=60_000)


@pyuvm.test()
class reset_held(DecTest):
    """A reset of 1,000 cycles in mid-session while the sources hold and stage their
    records, START in the first cycle after it, then the next session exact."""

    sequence = ResetHeldSequence
