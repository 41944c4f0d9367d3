"""Rounds completed together, against the model."""

import cocotb
import pyuvm

from dec.errors.errors_lib import Plan, ancilla, begin, counters, expect_change, expect_flags, play_plan
from dec.tb.env import DecSequence, DecTest
from dec.tb.scoreboard import describe
from dec.tb.stimulus import ErrorSession, Timing, error_session
from dec.top.session_lib import new_map, seeded
from dec_model import regmap as rm

N_ROUNDS = 8
PERIOD = 100
DATA_CYCLE = 850
FILL_LAG = 30
FILL_CYCLE = 3 * PERIOD + FILL_LAG
MARGIN = 10
HANG_CYCLES = 1000
TIMEOUT = 400
CASE_CYCLES = 6000
TEST_CYCLES = 60_000
HALF = rm.SEQ_MOD // 2


def exact_timing():
    """Every record in the cycle planned for it, with nothing else on the tones."""
    return Timing(period=PERIOD, spread=0, skew=0, data_delay=DATA_CYCLE - (N_ROUNDS - 1) * PERIOD,
                  other_windows=False, unmapped_rate=0.0)


def quiet_session(geom, basis):
    anc = [[[0] * geom.n_stab, [0] * geom.n_stab] for _ in range(N_ROUNDS)]
    return ErrorSession(geom, basis, N_ROUNDS, anc, [0] * geom.n_data, 0)


def ancillas(geom):
    """Every ancilla qubit, X then Z."""
    return [ancilla(geom, t, k) for t in (0, 1) for k in range(geom.n_stab)]


def pick_pair(env, qmap, rng, late=None):
    """Ancilla a, which completes rounds 0 to 3 with one record, and ancilla b on
    another source, which sends its round-7 record soon after."""
    every = ancillas(env.geom)
    if late is None:
        late = every[int(rng.integers(len(every)))]
    others = [q for q in every if qmap.tone[q][0] != qmap.tone[late][0]]
    return others[int(rng.integers(len(others)))], late


def fill_plan(qmap, session, rng, a, b, lag):
    """a loses rounds 0 to 2 and sends round 3 at FILL_CYCLE; b loses rounds 4 to 6
    and sends round 7 `lag` cycles after a's record."""
    plan = Plan(qmap, session, rng, exact_timing())
    for r in range(3):
        plan.remove(a, r)
    assert plan.move(a, 3, FILL_CYCLE) == FILL_CYCLE, "a's round-3 record not in its cycle"
    for r in range(4, 7):
        plan.remove(b, r)
    assert plan.move(b, 7, FILL_CYCLE + lag) == FILL_CYCLE + lag, "b's round-7 record not in its cycle"
    return plan


def advance_plan(qmap, session, rng, a, first, advance):
    """a loses rounds first to first + advance - 2 and sends round first + advance - 1
    FILL_LAG cycles after the others, which completes `advance` rounds together.
    Returns the plan and the cycle of a's record."""
    plan = Plan(qmap, session, rng, exact_timing())
    last = first + advance - 1
    for r in range(first, last):
        plan.remove(a, r)
    cycle = last * PERIOD + FILL_LAG
    assert plan.move(a, last, cycle) == cycle, "a's completing record not in its cycle"
    return plan, cycle


def advance_case(env, rng, every, label, first, advance):
    """A case whose ancilla a completes rounds first to first + advance - 1 with one
    record, and four other ancillas to send more records after it. Returns the case,
    a, its plan, the cycle of a's record and the four ancillas."""
    case = RoundCase(env, label)
    qmap = new_map(env, rng)
    a = every[int(rng.integers(len(every)))]
    plan, fill = advance_plan(qmap, quiet_session(env.geom, 1), rng, a, first, advance)
    others = [q for q in every if q != a]
    picked = [others[int(i)] for i in rng.choice(len(others), 4, replace=False)]
    return case, a, plan, fill, picked


def add_exact(plan, cycle, q, r, state):
    """Add a record of offset r in exactly `cycle`. Returns (qubit, sequence number, cycle)."""
    seq = plan.seq(q, r)
    at = plan.add(cycle, q, seq, state)
    assert at == cycle, f"added record of qubit {q} in cycle {at}, not {cycle}"
    return q, seq, cycle


class RoundCase:
    """One session of the pattern, its checks against the model and their failures."""

    def __init__(self, env, label):
        self.env = env
        self.label = label
        self.failures = []

    def fail(self, message):
        self.failures.append(message)
        self.env.log.error(f"{self.label}: {message}")

    async def clear_counters(self):
        writes = [(rm.count_addr(i), 0) for i in range(rm.COUNTERS)] + [(rm.REG_ERROR, 0xFFFFFFFF)]
        await self.env.write_many(writes)

    async def run(self, plan, round_timeout=0, watched=(), added=(), n_rounds=N_ROUNDS):
        """Play the plan from START + MARGIN, wait for the end record or STOP the
        session HANG_CYCLES after its last record, and compare the outcome. With
        n_rounds 0 the session is stopped once quiet after its last record."""
        await self.env.run(self.play(plan, round_timeout, watched, added, n_rounds), max_cycles=CASE_CYCLES)

    async def play(self, plan, round_timeout, watched, added, n_rounds):
        env = self.env
        await self.clear_counters()
        self.before = counters(env)
        start, number = await begin(env, plan.qmap, plan.session.basis, n_rounds, round_timeout)
        self.number = number

        # Planned cycles of the records whose cycles are checked
        keys = {}
        for q, r in watched:
            source, slot = plan.qmap.tone[q]
            seq = plan.seq(q, r)
            keys[(source, slot, seq)] = (f"qubit {q} round {r}", plan.where(q, seq)[0])
        for q, seq, cycle in added:
            source, slot = plan.qmap.tone[q]
            keys[(source, slot, seq)] = (f"qubit {q} offset {(seq - plan.qmap.seq[q]) % rm.SEQ_MOD}", cycle)
        env.sources.monitor.watch(keys)
        # A transfer planned for cycle c is taken in cycle offset + c + 1
        offset = await play_plan(env, plan, start, margin=MARGIN - 1) + 1
        env.log.info(f"{self.label}: session {number}, START in cycle {start}, t0 = {offset},"
                     f" records up to t0 + {plan.schedule.last_cycle}")

        # End an unbounded session by STOP once its records are in
        if n_rounds == 0:
            await env.to_edge(offset + plan.schedule.last_cycle + 1)
            await env.wait_quiet()
            await env.stop_session()

        # Wait for the end record, and STOP a session that hangs
        ends = env.record_board.ends
        give_up = offset + plan.schedule.last_cycle + HANG_CYCLES
        while ends.get(number) is None and env.cycle < give_up:
            await env.clock.poll(16, lambda: ends.get(number), limit=max(1, (give_up - env.cycle) // 16))
        item = ends.get(number)
        if item is None:
            (status, _), (rounds, _) = await env.read_many([rm.REG_STATUS, rm.REG_ROUNDS])
            self.fail(f"no end record {HANG_CYCLES} cycles after the last record: STATUS {status:#x},"
                      f" ROUNDS {rounds}; STOP written")
            await env.stop_session()
            item = await env.wait_end(number)

        # Cycles in which the records of the pattern were taken
        for key, (name, planned) in keys.items():
            taken = env.sources.monitor.watched.get(key)
            assert taken == offset + planned, \
                f"{self.label}: {name} taken in cycle {taken}, planned t0 + {planned}"
            env.log.info(f"{self.label}: {name} taken in cycle {taken} (t0 + {taken - offset})")
        await self.compare(item)

    async def compare(self, item):
        """End record, commit records, then every register once quiet."""
        env = self.env
        number = self.number
        env.predictor.flush(before=env.cycle)
        env.model.advance(env.cycle - 1)
        model_end = env.model.end_record(number)
        assert model_end is not None, f"{self.label}: session {number} has not ended in the model"
        expected = model_end.pack()
        if item.value != expected:
            self.fail(f"end record\n      seen     {describe(item.value)}\n      expected {describe(expected)}")
        for t, letter in enumerate("XZ"):
            got = [r.value for r in env.record_board.records
                   if r.value & 3 == rm.KIND_COMMIT and r.value >> 56 & 0xFF == number and r.value >> 2 & 1 == t]
            wanted = [c.pack() for c in env.model.commits(number, t)]
            if got != wanted:
                self.fail(f"{letter} commit records, {len(got)} seen and {len(wanted)} expected"
                          + env.record_board.first_difference(got, wanted))
        verdict = env.register_verdict
        seen = len(verdict.failures)
        errors = len(env.predictor.errors)
        await env.check_registers(self.label)
        for message in verdict.failures[seen:] + env.predictor.errors[errors:]:
            self.fail(message)
        fields = describe(item.value)
        env.log.info(f"{self.label}: {'PASS' if not self.failures else 'FAIL'}, end record {fields}")

    def expect(self, **changes):
        """Test intent on the model."""
        return expect_change(self.env, self.before, self.label, **changes)


class RoundsTogetherSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        geom = env.geom
        every = ancillas(geom)
        cases = []

        async def lagged_records():
            for lag in (1, 2, 3, 4, 12):
                case = RoundCase(env, f"round 7 at lag {lag}")
                qmap = new_map(env, rng)
                a, b = pick_pair(env, qmap, rng)
                plan = fill_plan(qmap, quiet_session(geom, 1), rng, a, b, lag)
                env.log.info(f"{case.label}: a is qubit {a} on source {qmap.tone[a][0]},"
                             f" b is qubit {b} on source {qmap.tone[b][0]}")
                await case.run(plan, watched=((a, 3), (b, 7)))
                case.expect(MISSING=6, EARLY=0, STALE=0, DUPLICATE=0)
                end = expect_flags(env, case.number, present=("MISSING",),
                                   absent=("EARLY", "STALE", "DUPLICATE", "TIMEOUT", "STOPPED"))
                assert end.rounds == N_ROUNDS and end.outcome_valid, f"{case.label}: the model ends {end}"
                cases.append(case)

        async def repeated_records():
            case = RoundCase(env, "round 3 repeated after rounds 0 to 3 completed")
            qmap = new_map(env, rng)
            a, b = pick_pair(env, qmap, rng)
            plan = fill_plan(qmap, quiet_session(geom, 1), rng, a, b, 8)

            # Send round 3 again on four other ancillas, one a cycle after a's record
            others = [q for q in every if q not in (a, b)]
            again = [others[int(i)] for i in rng.choice(len(others), 4, replace=False)]
            added = [add_exact(plan, FILL_CYCLE + lag, q, 3, plan.state(q, 3)) for lag, q in enumerate(again, 1)]
            env.log.info(f"{case.label}: qubits {again} at t0 + {FILL_CYCLE + 1} to {FILL_CYCLE + 4}")
            await case.run(plan, watched=((a, 3), (b, 7)), added=added)
            case.expect(STALE=4, DUPLICATE=0, EARLY=0, MISSING=6)
            expect_flags(env, case.number, present=("STALE", "MISSING"), absent=("DUPLICATE", "EARLY"))
            cases.append(case)

        async def stale_after_advance():
            # Repeats of the first three completed rounds in the next cycle, where
            # they meet the new R0, and one more two cycles after a's record
            for first, advance in ((0, 4), (2, 3)):
                label = (f"rounds {first} to {first + 2} repeated after rounds {first} to"
                         f" {first + advance - 1} completed")
                case, a, plan, fill, again = advance_case(env, rng, every, label, first, advance)
                added = [add_exact(plan, fill + 1, q, first + n, plan.state(q, first + n))
                         for n, q in enumerate(again[:3])]
                added.append(add_exact(plan, fill + 2, again[3], first + 1, plan.state(again[3], first + 1)))
                env.log.info(f"{case.label}: a is qubit {a}, a's record at t0 + {fill}, repeats of rounds"
                             f" {first} to {first + 2} by qubits {again[:3]} at t0 + {fill + 1} and of round"
                             f" {first + 1} by qubit {again[3]} at t0 + {fill + 2}")
                await case.run(plan, watched=((a, first + advance - 1),), added=added)
                case.expect(STALE=4, DUPLICATE=0, EARLY=0, MISSING=advance - 1)
                expect_flags(env, case.number, present=("STALE",), absent=("DUPLICATE", "EARLY", "STOPPED"))
                cases.append(case)

        async def far_after_advance():
            # Offsets R0 + 2^15 + i read as far behind the old R0. Once R0 has moved
            # past R0 + i they read as far ahead, which is EARLY in an unbounded
            # session and beyond N_ROUNDS otherwise.
            combinations = [(0, (0, 1), (2, 2), (1, 3), (3, 4)), (N_ROUNDS, (0, 1), (1, 3), (4, 4))]
            for n_rounds, *pairs in combinations:
                for first, advance in pairs:
                    label = f"offsets {first} + 2^15 + i, R0 {first} to {first + advance}, N_ROUNDS {n_rounds}"
                    case, a, plan, fill, far = advance_case(env, rng, every, label, first, advance)
                    added = [add_exact(plan, fill + 1, q, first + HALF + i, 1) for i, q in enumerate(far)]
                    env.log.info(f"{case.label}: a is qubit {a}, a's record at t0 + {fill}, offsets"
                                 f" {first} + 2^15 + i from qubits {far} at t0 + {fill + 1}")
                    await case.run(plan, watched=((a, first + advance - 1),), added=added, n_rounds=n_rounds)
                    early = 0 if n_rounds else min(advance, len(far))
                    case.expect(EARLY=early, STALE=0, DUPLICATE=0, MISSING=advance - 1)
                    flagged = ("EARLY",) if early else ()
                    end = expect_flags(env, case.number, present=flagged,
                                       absent=("STALE", "DUPLICATE") + (() if early else ("EARLY",)))
                    if n_rounds:
                        assert end.rounds == n_rounds and end.outcome_valid, f"{case.label}: the model ends {end}"
                    else:
                        assert end.flags >> rm.FLAG_STOPPED & 1 and end.rounds == N_ROUNDS, \
                            f"{case.label}: the model ends {end}"
                    cases.append(case)

        async def timeout_fill():
            # A data error before round 7 changes b's bit in round 7 only, so a fill
            # from round 6 would give b's stabilizer different detector rows
            choices = [(0, 0, 0)] + ([(1, 0, 3)] if geom.d == 3 else [])
            for t, k, q in choices:
                b = ancilla(geom, t, k)
                assert geom.support_mask[t][k] >> q & 1, f"qubit {q} is not in stabilizer {'XZ'[t]}{k}"
                case = RoundCase(env, f"ROUND_TIMEOUT {TIMEOUT}, b is {'XZ'[t]}{k}, error on qubit {q}")
                qmap = new_map(env, rng)
                a, _ = pick_pair(env, qmap, rng, late=b)
                session = error_session(geom, 1, N_ROUNDS, rng, data_errors=[(N_ROUNDS - 1, t, q)])
                plan = fill_plan(qmap, session, rng, a, b, 2)
                assert plan.state(b, 7) != plan.state(b, 3), f"{case.label}: b's round-7 bit equals round 3's"
                await case.run(plan, round_timeout=TIMEOUT, watched=((a, 3), (b, 7)))
                case.expect(MISSING=6, EARLY=0, STALE=0, DUPLICATE=0)
                end = expect_flags(env, case.number, present=("MISSING",), absent=("TIMEOUT", "EARLY"))
                assert end.outcome == session.true_logical, f"{case.label}: the model's outcome is wrong"
                flips = [hex(c.flips) for t in (0, 1) for c in env.model.commits(case.number, t)]
                env.log.info(f"{case.label}: model flips {flips}")
                cases.append(case)

        async def steps():
            await lagged_records()
            await repeated_records()
            await stale_after_advance()
            await far_after_advance()
            await timeout_fill()
            for case in cases:
                env.log.info(f"case {case.label}: {'pass' if not case.failures else 'FAIL'}"
                             f" ({len(case.failures)} mismatches)")
            failed = [case.label for case in cases if case.failures]
            env.log.info(f"rounds_together: {len(cases) - len(failed)} of {len(cases)} cases pass")
            await env.finish("rounds_together")
            assert not failed, f"cases failed: {failed}"

        await env.run(steps(), max_cycles=TEST_CYCLES)


@pyuvm.test()
class rounds_together(DecTest):
    """One record completes rounds 0 to 3 at once. A round-7 record one to twelve
    cycles later is placed, a repeated record of round 3 is STALE, and with a
    round timeout the placed bit, not a fill, goes into the detector rows. In the
    cycle after a record that completes one to four rounds, repeats of those rounds
    are STALE, and offsets 2^15 past the old R0 are read against the new R0."""

    sequence = RoundsTogetherSequence
