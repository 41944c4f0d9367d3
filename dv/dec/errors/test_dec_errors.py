"""Decoder error cases against the model."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from dec.tb.env import DecSequence, DecTest
from dec.tb.regs import STATUS_BUSY
from dec.top.session_lib import new_map, noise_session, seeded
from dec_model import regmap as rm
from errors_lib import (
    BacklogModel,
    Plan,
    ancilla,
    begin,
    clean_timing,
    counters,
    end_fields,
    expect_change,
    expect_flags,
    log_records,
    play_plan,
    run_plan,
)


def pick_ancillas(env, rng, count):
    geom = env.geom
    chosen = rng.choice(2 * geom.n_stab, count, replace=False)
    return [ancilla(geom, int(i) // geom.n_stab, int(i) % geom.n_stab) for i in chosen]


class StaleSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            period = timing.period
            n_rounds = 3 * d

            # Send a round's record again once the round is complete
            before = counters(env)
            plan = Plan(qmap, noise_session(env, 1, n_rounds, 0.01, rng), rng, timing)
            q = pick_ancillas(env, rng, 1)[0]
            plan.add(4 * period + 20, q, plan.seq(q, 1), plan.state(q, 1))
            run = await run_plan(env, plan)
            expect_change(env, before, "ancilla record after its round", STALE=1, MISSING=0)
            expect_flags(env, run.number, present=("STALE",), absent=("TIMEOUT",))

            # Send the data records early, one of them after the data timeout
            before = counters(env)
            timeout = 3 * period
            plan = Plan(qmap, noise_session(env, 0, n_rounds, 0.01, rng), rng, timing)
            late = int(rng.integers(env.geom.n_data))
            for q in range(env.geom.n_data):
                if q != late:
                    plan.move(q, 0, period + 10 + q % 4)
            plan.remove(late)
            plan.add(period + 10 + timeout + 40, late, plan.seq(late), plan.state(late))
            assert period + 10 + timeout + 40 < (n_rounds - 2) * period, "late record after the rounds"
            run = await run_plan(env, plan, round_timeout=timeout)
            expect_change(env, before, "data record after the data timeout", STALE=1, MISSING=1)
            expect_flags(env, run.number, present=("STALE", "TIMEOUT", "MISSING"))
            await env.finish("stale")

        await env.run(steps(), max_cycles=60_000)


@pyuvm.test()
class stale(DecTest):
    """An ancilla record of a round already complete, and a data record of a qubit
    whose bit was filled at the data timeout, each counted STALE and dropped."""

    sequence = StaleSequence


class EarlySequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=60)
            period = timing.period
            before = counters(env)
            plan = Plan(qmap, noise_session(env, 1, 3 * d, 0.01, rng), rng, timing)

            # Between rounds 1 and 2 the oldest incomplete round is 2: round 6 is
            # early and round 5 is placed, filling rounds 2 to 4 of its ancilla
            early, ahead = pick_ancillas(env, rng, 2)
            between = 2 * period - 12
            plan.add(between, early, plan.seq(early, 6), 1 - plan.state(early, 6))
            plan.move(ahead, 5, between)
            plan.add(5 * period + 6, ahead, plan.seq(ahead, 5), plan.state(ahead, 5))
            run = await run_plan(env, plan)
            expect_change(env, before, "rounds 6 and 5 between rounds 1 and 2", EARLY=1, MISSING=3,
                          DUPLICATE=4, STALE=0)
            expect_flags(env, run.number, present=("EARLY", "DUPLICATE", "MISSING"))
            await env.finish("early")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class early(DecTest):
    """A record four rounds ahead of the oldest incomplete round is EARLY; one three
    ahead is placed and fills the ancilla's rounds before it, whose records then
    count DUPLICATE."""

    sequence = EarlySequence


class DuplicateSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=60)
            period = timing.period
            before = counters(env)
            plan = Plan(qmap, noise_session(env, 0, 3 * d, 0.01, rng), rng, timing)
            first, slow, ahead = pick_ancillas(env, rng, 3)

            # Hold round 3 open with a slow record, and send another twice
            plan.move(slow, 3, 3 * period + 30)
            at = plan.where(first, plan.seq(first, 3))[0]
            plan.add(at + 2, first, plan.seq(first, 3), plan.state(first, 3))

            # Send a record of round 4 early and twice while round 3 is open
            plan.move(ahead, 4, 3 * period + 14)
            plan.add(3 * period + 16, ahead, plan.seq(ahead, 4), 1 - plan.state(ahead, 4))

            # Send the data records early, one of them twice
            for q in range(geom.n_data):
                plan.move(q, 0, period + 10 + q % 4)
            twice = int(rng.integers(geom.n_data))
            plan.add(2 * period + 10, twice, plan.seq(twice), 1 - plan.state(twice))
            run = await run_plan(env, plan)
            expect_change(env, before, "records sent twice", DUPLICATE=3, STALE=0, MISSING=0)
            expect_flags(env, run.number, present=("DUPLICATE",), absent=("TIMEOUT",))
            await env.finish("duplicate")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class duplicate(DecTest):
    """Second records of an ancilla in an open round and in the next round, and of a
    data qubit, each counted DUPLICATE and ignored."""

    sequence = DuplicateSequence


class AbortedSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            before = counters(env)
            n_rounds = 2 * d + 1
            plan = Plan(qmap, noise_session(env, 1, n_rounds, 0.02, rng), rng, timing)
            first, other = pick_ancillas(env, rng, 2)
            for q, r in ((first, 0), (other, d), (first, n_rounds - 1)):
                at = plan.where(q, plan.seq(q, r))[0]
                plan.remove(q, r)
                plan.add(at, q, plan.seq(q, r), 1, aborted=True)
            q = int(rng.integers(geom.n_data))
            at = plan.where(q, plan.seq(q))[0]
            plan.remove(q)
            plan.add(at, q, plan.seq(q), 1, aborted=True)
            run = await run_plan(env, plan)
            expect_change(env, before, "ABORTED records", MISSING=4, STALE=0, DUPLICATE=0)
            end = expect_flags(env, run.number, present=("MISSING",), absent=("TIMEOUT", "STALE"))
            assert end.outcome_valid, "ABORTED: the data row should be complete"
            await env.finish("aborted")

        await env.run(steps(), max_cycles=30_000)


@pyuvm.test()
class aborted(DecTest):
    """ABORTED ancilla records in the first, a middle and the last round, and an ABORTED
    data record: filled, MISSING counted once each, no sticky error."""

    sequence = AbortedSequence


class TimeoutAncillaSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=80, spread=2, skew=2, data_delay=12)
            timeout = 40
            before = counters(env)
            n_rounds = 2 * d + 2
            plan = Plan(qmap, noise_session(env, 0, n_rounds, 0.01, rng), rng, timing)
            lost = pick_ancillas(env, rng, 3)
            plan.remove(lost[0], 1)
            plan.remove(lost[1], d)
            plan.remove(lost[1], d + 1)
            plan.remove(lost[2], n_rounds - 1)
            run = await run_plan(env, plan, round_timeout=timeout)
            expect_change(env, before, "ancilla records missing", MISSING=4, STALE=0, EARLY=0)
            end = expect_flags(env, run.number, present=("TIMEOUT", "MISSING"))
            assert end.outcome_valid, "round timeout: the session should end normally"
            await env.finish("timeout_ancilla")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class timeout_ancilla(DecTest):
    """Ancilla records missing in one round, in two rounds in a row and in the last
    round: each round is filled at the timeout, with MISSING per bit and TIMEOUT."""

    sequence = TimeoutAncillaSequence


class TimeoutDataSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            timeout = 2 * timing.period
            for basis, count in ((1, 2), (0, geom.n_data)):
                before = counters(env)
                plan = Plan(qmap, noise_session(env, basis, 2 * d, 0.01, rng), rng, timing)
                lost = [int(q) for q in rng.choice(geom.n_data, count, replace=False)]
                keep = [q for q in range(geom.n_data) if q not in lost]
                for q in lost:
                    plan.remove(q)
                run = await run_plan(env, plan, round_timeout=timeout)
                expect_change(env, before, f"{count} data records missing", MISSING=count, STALE=0)
                end = expect_flags(env, run.number, present=("TIMEOUT", "MISSING"))
                assert end.outcome_valid, "data timeout: the data row is complete, outcome valid"
                env.log.info(f"{count} data records missing, {len(keep)} arrived: outcome"
                             f" {end_fields(run.end)['outcome'] if run.end else None}")
            await env.finish("timeout_data")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class timeout_data(DecTest):
    """Two data records missing, then every one: the data row completes at the
    timeout with the missing bits read as 0, MISSING per bit and TIMEOUT."""

    sequence = TimeoutDataSequence


class BacklogSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        env.model = env.predictor.model = BacklogModel(env.build)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=1, spread=0, skew=0)
            n_rounds = 12 * d
            plan = Plan(qmap, noise_session(env, 1, n_rounds, 0.03, rng), rng, timing)

            # Find the round at which a FIFO is full in a first run
            start, number = await begin(env, qmap, 1, n_rounds)
            await play_plan(env, plan, start)
            item = await env.wait_end(number)
            assert item is not None, "backlog: no end record"
            fields = end_fields(item.value)
            flags = fields["flags"]
            assert flags >> rm.FLAG_BACKLOG & 1, f"backlog: end record flags {flags:#x} without BACKLOG"
            assert not flags >> rm.FLAG_STOPPED & 1, "backlog: end record carries STOPPED"
            assert not fields["outcome_valid"], "backlog: outcome valid after BACKLOG"
            backlog_round = fields["rounds"] - 1
            assert backlog_round >= 2 * d, (
                f"backlog: round {backlog_round} found a FIFO full before 2D rows were pushed"
            )
            env.log.info(f"backlog: rounds one per cycle, round {backlog_round} found a FIFO full")
            await env.sources.driver.wait_idle()
            await env.reset(check=False)

            # Repeat the stimulus after reset, with the model told the round
            env.model.backlog_round = backlog_round
            before = counters(env)
            run = await run_plan(env, plan)
            log_records(env, run.number)
            assert run.end is not None and end_fields(run.end)["rounds"] == backlog_round + 1, (
                "backlog: the second run found a FIFO full at another round"
            )
            expect_flags(env, run.number, present=("BACKLOG",), absent=("STOPPED",))
            after = counters(env)
            env.log.info(f"backlog: {after['DECODES'] - before['DECODES']} decodes before the end")
            await env.finish("backlog")

        await env.run(steps(), max_cycles=60_000)


@pyuvm.test()
class backlog(DecTest):
    """Rounds that complete one a cycle, faster than any decode: a FIFO fills, the
    session ends with BACKLOG, and the commits made before it are exact."""

    sequence = BacklogSequence


class OverrunSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            for limit, basis in ((1, 1), (8, 0), (0, 1)):
                before = counters(env)
                plan = Plan(qmap, noise_session(env, basis, 2 * d + 3, 0.02, rng), rng, timing)
                run = await run_plan(env, plan, decode_limit=limit)
                after = counters(env)
                decodes = after["DECODES"] - before["DECODES"]
                overruns = after["OVERRUN"] - before["OVERRUN"]
                expected = decodes if limit else 0
                assert decodes > 0 and overruns == expected, (
                    f"DECODE_LIMIT {limit}: the model has {overruns} overruns of {decodes} decodes"
                )
                if limit:
                    expect_flags(env, run.number, present=("OVERRUN",))
                env.log.info(f"DECODE_LIMIT {limit}: {overruns} of {decodes} decodes OVERRUN")
            await env.finish("overrun")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class overrun(DecTest):
    """DECODE_LIMIT 1 and 8 make every decode OVERRUN, with no correction; a limit of
    0 then decodes normally, with the sticky error left set."""

    sequence = OverrunSequence


class DropSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=24 if d > 3 else 16)
            n_rounds = 12 * d + 5
            plan = Plan(qmap, noise_session(env, 1, n_rounds, 0.01, rng), rng, timing)
            env.set_ready("stall", stall=3 * n_rounds * timing.period // 4)
            run = await run_plan(env, plan, check=False)
            env.set_ready("always")
            await env.check_registers(f"after session {run.number}")
            assert run.end is not None, "drop: the end record was dropped, the stall was too long"
            flags = end_fields(run.end)["flags"]
            assert flags >> rm.FLAG_DROP & 1, f"drop: end record flags {flags:#x} without DROP"
            dropped = counters(env)["DROP"]
            assert dropped > 0, "drop: the model counts no drop"
            env.log.info(f"drop: {dropped} records dropped, end record with DROP")
            await env.finish("drop")

        await env.run(steps(), max_cycles=60_000)


@pyuvm.test()
class drop(DecTest):
    """tready low for three quarters of a long session: records that find the staging
    full are dropped and counted, and the end record carries DROP."""

    sequence = DropSequence


class StopDecodeSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            caught = 0
            for attempt, (basis, window) in enumerate([(1, 2 * d), (0, 3 * d)] * 3):
                # Send the rounds up to a full window only, so no record comes near the STOP
                plan = Plan(qmap, noise_session(env, basis, window + 1, 0.25, rng), rng, timing)
                start, number = await begin(env, qmap, basis, 0)
                offset = await play_plan(env, plan, start)
                await env.to_edge(offset + plan.schedule.round_end[window])

                # Wait for a decode, stop, and see whether it still runs
                for _ in range(100):
                    (status, _), = await env.read_many([rm.REG_STATUS])
                    if status & STATUS_BUSY:
                        break
                stop = await env.stop_session()
                (status, _), = await env.read_many([rm.REG_STATUS])
                read_at = env.cycle
                busy = [t for t in (0, 1) if status >> (rm.STATUS_X_BUSY + t) & 1]
                item = await env.wait_end(number)
                assert item is not None, "stop during a decode: no end record"
                assert end_fields(item.value)["flags"] >> rm.FLAG_STOPPED & 1, "no STOPPED"
                if busy:
                    assert status >> rm.STATUS_STOPPING & 1, f"STATUS {status:#x}: busy but not STOPPING"
                    caught += 1
                for t in busy:
                    later = [r for r in env.record_board.records
                             if r.cycle > read_at and r.value & 3 == rm.KIND_COMMIT
                             and r.value >> 2 & 1 == t and r.value >> 56 & 0xFF == number]
                    assert later, f"stop during a decode: the {'XZ'[t]} decode busy after STOP made no commit"
                env.log.info(f"session {number}: STOP in cycle {stop}, engines {busy or 'none'} busy in"
                             f" cycle {read_at}, end record in cycle {item.cycle}")
                log_records(env, number)
                await env.sources.driver.wait_idle()
                await env.check_registers(f"after session {number}")
            assert caught >= 2, f"stop during a decode: a decode ran after STOP in {caught} of 6 sessions"
            await env.finish("stop_decode")

        await env.run(steps(), max_cycles=80_000)


@pyuvm.test()
class stop_decode(DecTest):
    """STOP while a decode runs, in a session of N_ROUNDS = 0: the decode commits,
    no other starts, and the end record carries STOPPED."""

    sequence = StopDecodeSequence


class StartAfterEndSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            counters_at_start = dict(qmap.tones.next_seq)
            n_rounds = d + 2
            number = None
            for index in range(4):
                # Keep the map, so the tones repeat their sequence numbers
                qmap.tones.next_seq = dict(counters_at_start)
                plan = Plan(qmap, noise_session(env, 1, n_rounds, 0.02, rng), rng, timing)
                if number is None:
                    await env.program(qmap, 1, n_rounds)
                else:
                    # Start in the cycle after the end record is taken
                    while env.record_board.ends.get(number) is None:
                        await RisingEdge(env.dut.i_clk)
                start, number = await env.start_session()
                await play_plan(env, plan, start)

                # Write START while running, which is ignored
                if index == 2:
                    await env.to_edge(start + 20)
                    before = env.model.sessions()[-1]
                    await env.raw_write(rm.REG_CTRL, rm.CTRL_START)
                    env.predictor.flush()
                    assert env.model.sessions()[-1] == before, "START while running was taken"
                item = await env.wait_end(number)
                assert item is not None, f"session {number}: no end record"
                await env.sources.driver.wait_idle()
            await env.check_registers("after four sessions")
            await env.finish("start_after_end")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class start_after_end(DecTest):
    """START written as soon as the previous session's end record is taken, and a
    START while a session runs, which is ignored."""

    sequence = StartAfterEndSequence


class StopEndlessSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            for basis, n_rounds in ((1, 3 * d + 1), (0, 2)):
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.02, rng), rng, timing)
                start, number = await begin(env, qmap, basis, 0)
                await play_plan(env, plan, start)
                await env.sources.driver.wait_idle()
                await env.cycles(400)
                await env.stop_session()
                item = await env.wait_end(number)
                assert item is not None, "N_ROUNDS = 0: no end record after STOP"
                fields = end_fields(item.value)
                assert fields["rounds"] == n_rounds, f"N_ROUNDS = 0: {fields['rounds']} rounds, sent {n_rounds}"
                end = expect_flags(env, number, present=("STOPPED",), absent=("TIMEOUT", "MISSING"))
                assert not end.outcome_valid, "N_ROUNDS = 0: outcome valid"
                await env.check_registers(f"after session {number}")
            await env.finish("stop_endless")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class stop_endless(DecTest):
    """N_ROUNDS = 0: rounds are decoded in windows, data records are ignored, and STOP
    ends the session with STOPPED and no outcome."""

    sequence = StopEndlessSequence
