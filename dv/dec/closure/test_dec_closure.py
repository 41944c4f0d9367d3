"""Decoder closure scenarios against the model."""

import cocotb
import pyuvm

from closure_lib import LimitModel, ShapeLog, split_write, summary
from dec.errors.errors_lib import (
    BacklogModel,
    Plan,
    ancilla,
    begin,
    clean_timing,
    counters,
    end_fields,
    expect_change,
    expect_flags,
    play_plan,
    run_plan,
)
from dec.tb.env import QUIET_CYCLES, REG_TAIL, DecSequence, DecTest
from dec.tb.predictor import resp_code
from dec.tb.regs import STATUS_ACTIVE, STATUS_BUSY, quiet_registers
from dec.tb.scoreboard import check_reads
from dec.tb.stimulus import Schedule, error_session, pack_record
from dec.top.session_lib import fast_timing, new_map, noise_session, round_timeout, seeded
from dec_model import regmap as rm
from dec_model.geometry import TYPES
from dec_model.window import SPACE, TIME_BOUNDARY, decode_window
from tb.common import value_of


def close_epoch(env):
    """Check the records so far, so that a later reset may forget the rest unchecked."""
    env.predictor.flush(before=env.cycle)
    verdict = env.record_board.check(env.model, env.cycle, env.allow_drops)
    env.epochs.append(verdict)
    env.record_board.new_epoch(len(env.model.sessions()))
    return verdict


def session_records(env, number):
    """Records of a session that the sink took, as (commits of X, commits of Z, end or None)."""
    commits = [[], []]
    end = None
    for item in env.record_board.records:
        value = item.value
        if value & 3 == rm.KIND_COMMIT and value >> 56 & 0xFF == number:
            commits[value >> 2 & 1].append(value)
        elif value & 3 == rm.KIND_END and value >> 48 & 0xFF == number:
            end = value
    return commits, end


def time_boundary_stabilizer(geom, t):
    """The stabilizer of type t whose lone defect in a session's first row is
    matched in time rather than in space, or the first one if none is."""
    for k in range(geom.n_stab):
        result = decode_window(geom, t, [1 << k, 0], True, False, 1)
        if any(kind == TIME_BOUNDARY for kind, _, _ in result.edges):
            return k, True
    return 0, False


def deepest_stabilizer(geom, t, length):
    """The stabilizer of type t whose two defects `length` rows apart take the
    most growth steps to pair."""
    def steps(k):
        rows = [0] * geom.window_rows
        rows[1] ^= 1 << k
        rows[1 + length] ^= 1 << k
        return decode_window(geom, t, rows, False, False, geom.d).growth_steps
    return max(range(geom.n_stab), key=steps)


def interior_qubit(geom):
    """A data qubit held by two stabilizers of each type."""
    for q in range(geom.n_data):
        if all(sum(q in support for support in geom.support[t]) == 2 for t in TYPES):
            return q
    raise ValueError("no interior data qubit")


def decodes_of(n_rows, d):
    """Decodes of a type with n_rows detector rows in a session."""
    if n_rows == 0:
        return 0
    if n_rows <= 2 * d:
        return 1
    return 1 + -(-(n_rows - 2 * d) // d)


# Decode shapes

class DecodeShapesSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom
        shapes = ShapeLog(geom).install()

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=24 if d > 3 else 16)
            spacing = 2 * d + 1
            n_rounds = 5 * spacing
            middle = interior_qubit(geom)
            for basis in (1, 0):
                other = 1 - basis
                k_time, matched_in_time = time_boundary_stabilizer(geom, other)
                run_length = min(2 * d - 2, 6)
                deep = deepest_stabilizer(geom, basis, run_length)

                # Corner errors, an interior error, a chain of two, and long measurement error runs
                data = [(spacing // 2, t, 0) for t in TYPES]
                data += [(spacing + d, t, middle) for t in TYPES]
                data += [(2 * spacing + d, basis, middle), (2 * spacing + d, basis, middle + 1)]
                meas = [(0, other, k_time), (n_rounds - 1, other, k_time)]
                meas += [(3 * spacing + r, basis, deep) for r in range(run_length)]
                meas += [(4 * spacing + r, basis, deep) for r in range(run_length // 2 + 1)]
                session = error_session(geom, basis, n_rounds, rng, data_errors=data, meas_errors=meas)
                env.log.info(f"basis {'XZ'[basis]}: data errors {data}, measurement errors {meas}")

                mark = shapes.mark()
                plan = Plan(qmap, session, rng, timing)
                run = await run_plan(env, plan)
                made = shapes.since(mark)
                totals = summary(made)
                env.log.info(f"session {run.number}: model decode shapes {totals}")

                # Intent on the model's decodes
                by_type = [[s for s in made if s.t == t] for t in TYPES]
                for t in TYPES:
                    letter = "XZ"[t]
                    assert sum(s.space_reach for s in by_type[t]) > 0, f"no {letter} cluster reached B in space"
                    assert sum(s.odd_merges for s in by_type[t]) > 0, f"no two odd {letter} clusters merged"
                    assert len(by_type[t]) >= 4, f"{len(by_type[t])} {letter} decodes, commit and slide not repeated"
                first = [s for s in by_type[other] if s.time_reach_first]
                last = [s for s in by_type[other] if s.time_reach_last and s.last]
                assert first, "no cluster reached B through the first row's time edge"
                assert last, "no cluster reached B through the last row's time edge"
                if matched_in_time:
                    peeled = [kind for s in by_type[other] for kind, _ in s.peeled]
                    assert peeled.count(TIME_BOUNDARY) >= 2, "no correction took a time edge to B"
                steps_seen = sorted({s.growth_steps for s in made})
                wanted = 2 if d == 3 else 4
                assert max(steps_seen) >= wanted, f"growth steps {steps_seen}, none of {wanted} or more"
                assert sum(1 for s in made if s.growth_steps >= 2) >= 4, "fewer than four decodes grew twice"
                peeled_space = sum(1 for s in made for kind, _ in s.peeled if kind == SPACE)
                env.log.info(f"basis {'XZ'[basis]}: growth steps seen {steps_seen}, {len(first)} first-row and"
                             f" {len(last)} last-row time reaches, {peeled_space} space edges peeled,"
                             f" time edge to B matched {'in time' if matched_in_time else 'with space'}")
            await env.finish("decode_shapes")

        try:
            await env.run(steps(), max_cycles=60_000)
        finally:
            shapes.remove()


@pyuvm.test()
class decode_shapes(DecTest):
    """Directed errors that make clusters reach B in space and in time in the
    session's first and last rows, merge two odd clusters into an even one, and
    grow over several steps, in windows that commit and slide repeatedly."""

    sequence = DecodeShapesSequence


# Decode limit at the edge

class DecodeLimitSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        env.model = env.predictor.model = LimitModel(env.build)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=24 if d > 3 else 16)
            basis = 1
            n_rounds = 2 * d - 1
            middle = interior_qubit(geom)
            data = [(d - 1, t, middle) for t in TYPES] + [(1, t, 0) for t in TYPES]
            meas = [(d, t, 1) for t in TYPES]
            session = error_session(geom, basis, n_rounds, rng, data_errors=data, meas_errors=meas)
            plan = Plan(qmap, session, rng, timing)
            observed = {}

            async def replay(limit, program=False):
                if program:
                    await env.program(qmap, basis, n_rounds, 0, limit)
                else:
                    await env.write(rm.REG_DECODE_LIMIT, limit)
                start, number = await env.start_session()
                await play_plan(env, plan, start)
                item = await env.wait_end(number)
                assert item is not None, f"DECODE_LIMIT {limit}: no end record"
                await env.sources.driver.wait_idle()
                commits, _ = session_records(env, number)
                assert all(len(commits[t]) == 1 for t in TYPES), (
                    f"DECODE_LIMIT {limit}: commits X {len(commits[0])} Z {len(commits[1])}, one of each sent"
                )
                bits = tuple(commits[t][0] >> 3 & 1 for t in TYPES)
                observed[limit] = bits
                env.log.info(f"DECODE_LIMIT {limit}: OVERRUN X {bits[0]} Z {bits[1]}")
                return bits, number

            # Search the smallest limit that each decode meets
            low = [8, 8]
            high = [None, None]
            bits, _ = await replay(8, program=True)
            assert bits == (1, 1), f"DECODE_LIMIT 8: OVERRUN X {bits[0]} Z {bits[1]}, every decode must overrun"
            limit = 16
            while None in high:
                assert limit <= rm.DECODE_LIMIT_MASK, f"decodes still overrun at DECODE_LIMIT {limit // 2}"
                bits, _ = await replay(limit)
                for t in TYPES:
                    if bits[t]:
                        low[t] = max(low[t], limit)
                    elif high[t] is None:
                        high[t] = limit
                limit *= 2
            while any(high[t] - low[t] > 1 for t in TYPES):
                t = max(TYPES, key=lambda u: high[u] - low[u])
                limit = (low[t] + high[t]) // 2
                bits, _ = await replay(limit)
                for u in TYPES:
                    if bits[u]:
                        low[u] = max(low[u], limit)
                    else:
                        high[u] = min(high[u], limit)
            reversed_pairs = [(a, b) for a in observed for b in observed
                              if a < b and any(observed[b][t] > observed[a][t] for t in TYPES)]
            assert not reversed_pairs, f"a higher DECODE_LIMIT overran where a lower one did not: {reversed_pairs}"
            env.log.info(f"decode lengths: X {high[0] - 1} cycles, Z {high[1] - 1} cycles"
                         f" ({len(observed)} sessions searched)")

            # Repeat at each edge after a reset, with the model told which decode overruns
            await env.reset(check=False)
            limits = sorted({high[t] + delta for t in TYPES for delta in (-1, 0)}) + [0]
            for index, limit in enumerate(limits):
                env.model.overruns = {t for t in TYPES if limit and limit < high[t]}
                before = counters(env)
                if index == 0:
                    await env.program(qmap, basis, n_rounds, 0, limit)
                else:
                    await env.write(rm.REG_DECODE_LIMIT, limit)
                start, number = await env.start_session()
                await play_plan(env, plan, start)
                item = await env.wait_end(number)
                assert item is not None, f"DECODE_LIMIT {limit}: no end record after the reset"
                await env.sources.driver.wait_idle()
                await env.check_registers(f"DECODE_LIMIT {limit}")
                expect_change(env, before, f"DECODE_LIMIT {limit}", DECODES=2,
                              OVERRUN=len(env.model.overruns))
                for t in TYPES:
                    model_bit = env.model.commits(number, t)[0].overrun
                    edge = "at" if limit == high[t] - 1 else "one above" if limit == high[t] else "off"
                    env.log.info(f"DECODE_LIMIT {limit}: {'XZ'[t]} decode {edge} its length, model OVERRUN"
                                 f" {model_bit}")
            await env.finish("decode_limit_edge")

        await env.run(steps(), max_cycles=120_000)


@pyuvm.test()
class decode_limit_edge(DecTest):
    """DECODE_LIMIT at each decode's length and one above it: the decode that
    reaches the limit ends with OVERRUN and no correction, the one that ends a
    cycle short of it commits its correction."""

    sequence = DecodeLimitSequence


# Full detector-row FIFO

def spread_from(qmap, fast, n_rounds, first, gap=None, period=1):
    """A schedule of one round a cycle with round `first` and every later round
    and the data row moved to `gap` cycles after round `first` was due, one
    round a period, or left out when `gap` is None."""
    geom = qmap.geom
    owner = {qmap.tone[q]: q for q in range(geom.n_qubits)}
    schedule = Schedule()
    schedule.data_keys = set(fast.data_keys)
    for (cycle, source), slots in fast.transfers.items():
        for slot, record in slots.items():
            q = owner[(source, slot)]
            seq = record >> 96 & 0xFFFF
            round_number = n_rounds if q < geom.n_data else (seq - qmap.seq[q]) % rm.SEQ_MOD
            assert cycle == round_number, f"record of round {round_number} at cycle {cycle}"
            moved = cycle
            if round_number >= first and gap is None:
                continue
            if round_number >= first:
                moved = first + gap + (round_number - first) * period
            schedule.transfers.setdefault((moved, source), {})[slot] = record
            schedule.last_cycle = max(schedule.last_cycle, moved)
    return schedule


async def backlog_rounds(env, qmap, plan, basis, n_rounds, schedule):
    """Run a schedule unchecked and reset. Returns the end record's round count
    if the session ended with BACKLOG, else None."""
    plan.schedule = schedule
    start, number = await begin(env, qmap, basis, n_rounds)
    await play_plan(env, plan, start)
    item = await env.wait_end(number)
    assert item is not None, f"session {number}: no end record"
    fields = end_fields(item.value)
    await env.sources.driver.wait_idle()
    await env.reset(check=False)
    return fields["rounds"] if fields["flags"] >> rm.FLAG_BACKLOG & 1 else None


async def burst_backlog(env, qmap, plan, basis, n_rounds, schedule):
    """Run a burst of rounds with nothing after it, unchecked, until the session
    has ended or its engines are idle, and reset. Returns the end record's round
    count if the session ended with BACKLOG, else None."""
    plan.schedule = schedule
    start, number = await begin(env, qmap, basis, n_rounds)
    await play_plan(env, plan, start)
    await env.sources.driver.wait_idle()
    while True:
        await env.cycles(QUIET_CYCLES)
        (status, _), = await env.read_many([rm.REG_STATUS])
        if not status & STATUS_ACTIVE or not status & STATUS_BUSY:
            break
    rounds = None
    if not status & STATUS_ACTIVE:
        item = await env.wait_end(number)
        fields = end_fields(item.value)
        assert fields["flags"] >> rm.FLAG_BACKLOG & 1, f"a burst ended without BACKLOG: {fields['flags']:#x}"
        rounds = fields["rounds"]
    await env.reset(check=False)
    return rounds


async def shortest_backlog_burst(env, qmap, plan, basis, n_rounds, fast):
    """The fewest rounds sent one a cycle, then a pause, that end in BACKLOG.
    Returns that count and the rounds counted by the session of all rounds one a
    cycle."""
    d = env.build.d
    every = await backlog_rounds(env, qmap, plan, basis, n_rounds, fast)
    assert every is not None, "rounds one a cycle: no BACKLOG"
    low, high = 2 * d, every
    while high - low > 1:
        burst = (low + high) // 2
        rounds = await burst_backlog(env, qmap, plan, basis, n_rounds,
                                     spread_from(qmap, fast, n_rounds, burst))
        env.log.info(f"basis {'XZ'[basis]}: {burst} rounds one a cycle, then a pause:"
                     f" {'BACKLOG after ' + str(rounds) + ' rounds' if rounds else 'no BACKLOG'}")
        if rounds is None:
            low = burst
        else:
            assert rounds <= burst, f"BACKLOG after {rounds} rounds, only {burst} were sent"
            high = burst
    return high, every


class FifoFullSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            n_rounds = 12 * d
            slow = 24 if d > 3 else 16
            for basis in (1, 0):
                close_epoch(env)
                timing = clean_timing(env, period=1, spread=0, skew=0)
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.03, rng), rng, timing)
                fast = plan.schedule

                # One round more than fits finds a FIFO full, so one fewer leaves it full
                shortest, _ = await shortest_backlog_burst(env, qmap, plan, basis, n_rounds, fast)
                burst = shortest - 1
                env.log.info(f"basis {'XZ'[basis]}: {shortest} rounds one a cycle end in BACKLOG, so {burst}"
                             f" leave a detector-row FIFO full")

                # Send that many, pause, and send the rest slowly
                plan.schedule = spread_from(qmap, fast, n_rounds, burst, 1000, slow)
                before = counters(env)
                run = await run_plan(env, plan)
                assert run.end is not None, "rounds up to a full FIFO: no end record"
                expect_flags(env, run.number, absent=("BACKLOG", "STOPPED", "TIMEOUT"))
                expect_change(env, before, "rounds up to a full FIFO, then slowly", MISSING=0, STALE=0)
                await env.sources.driver.wait_idle()
            await env.finish("fifo_full")

        await env.run(steps(), max_cycles=400_000)


@pyuvm.test()
class fifo_full(DecTest):
    """Rounds one a cycle until a detector-row FIFO is full but not past it, as
    found in earlier runs, then a pause and the rest slowly: no BACKLOG, and every
    row that waited in the full FIFO is decoded exactly."""

    sequence = FifoFullSequence


class BacklogRoundSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            n_rounds = 12 * d
            differ = []
            for basis in (1,):
                timing = clean_timing(env, period=1, spread=0, skew=0)
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.03, rng), rng, timing)

                # The session of all rounds shares its records up to that round with the shortest burst
                shortest, every = await shortest_backlog_burst(env, qmap, plan, basis, n_rounds,
                                                               plan.schedule)
                env.log.info(f"basis {'XZ'[basis]}: round {shortest - 1} finds a FIFO full after a burst of"
                             f" {shortest}; with every round one a cycle, BACKLOG after {every} rounds")
                if every != shortest:
                    differ.append((basis, shortest, every))
            assert not differ, (
                f"(basis, rounds of the shortest burst into BACKLOG, rounds counted with every round sent):"
                f" {differ}; the round that finds a FIFO full cannot depend on the rounds after it"
            )
            await env.finish("backlog_round")

        await env.run(steps(), max_cycles=400_000)


@pyuvm.test()
class backlog_round(DecTest):
    """Rounds one a cycle: the session of every round must end in BACKLOG at the
    same round as the shortest burst, followed by a pause, that ends in BACKLOG,
    since the two send the same records up to that round."""

    sequence = BacklogRoundSequence


class StartAfterBacklogSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        env.model = env.predictor.model = BacklogModel(env.build)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            n_rounds = 12 * d
            timing = clean_timing(env, period=1, spread=0, skew=0)
            plan = Plan(qmap, noise_session(env, 1, n_rounds, 0.03, rng), rng, timing)

            # Find the BACKLOG round, then repeat the session with the model told it
            rounds = await backlog_rounds(env, qmap, plan, 1, n_rounds, plan.schedule)
            assert rounds is not None, "rounds one a cycle: no BACKLOG"
            env.model.backlog_round = rounds - 1
            run = await run_plan(env, plan)
            expect_flags(env, run.number, present=("BACKLOG",), absent=("STOPPED",))
            await env.sources.driver.wait_idle()

            # A whole session without a reset in between
            plan = Plan(qmap, noise_session(env, 0, 3 * d, 0.02, rng), rng, clean_timing(env))
            run = await run_plan(env, plan)
            assert run.end is not None, "no end record after the BACKLOG session"
            expect_flags(env, run.number, absent=("BACKLOG", "STOPPED", "TIMEOUT"))
            await env.finish("start_after_backlog")

        await env.run(steps(), max_cycles=80_000)


@pyuvm.test()
class start_after_backlog(DecTest):
    """A session ended by BACKLOG, then START of a whole session without a reset
    in between, which must be exact."""

    sequence = StartAfterBacklogSequence


# Full output staging

class StagingFullSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=24 if d > 3 else 16)
            for formed in (rm.OUT_DEPTH, rm.OUT_DEPTH + 1):
                basis = formed % 2
                n_rounds = next(n for n in range(1, 40 * d)
                                if decodes_of(n + 1, d) + decodes_of(n - 1, d) == formed - 1)
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.02, rng), rng, timing)
                before = counters(env)

                # Hold tready low over the whole session and a while after its end
                env.set_ready("stall", stall=1 << 30)
                start, number = await begin(env, qmap, basis, n_rounds, 0)
                await play_plan(env, plan, start)
                await env.wait_end(number)
                await env.sources.driver.wait_idle()
                await env.cycles(400)
                counters(env)
                env.model.advance(env.cycle)
                assert not session_records(env, number)[0][0] and not session_records(env, number)[0][1], (
                    "records taken while tready was low"
                )
                made = len(env.model.commits(number, 0)) + len(env.model.commits(number, 1))
                assert made + 1 == formed, f"the model forms {made + 1} records, the test meant {formed}"
                env.set_ready("always")
                await env.cycles(64)
                commits, end = session_records(env, number)
                taken = len(commits[0]) + len(commits[1]) + (end is not None)
                env.log.info(f"session {number}: {formed} records formed under a stall, {taken} taken after it,"
                             f" end record {'taken' if end is not None else 'dropped'}")
                await env.check_registers(f"after session {number}")
                dropped = counters(env)["DROP"] - before["DROP"]
                assert dropped == formed - rm.OUT_DEPTH, f"the model counts {dropped} drops"
                assert taken == rm.OUT_DEPTH, f"{taken} records taken, the staging holds {rm.OUT_DEPTH}"
            await env.finish("staging_full")

        await env.run(steps(), max_cycles=80_000)


@pyuvm.test()
class staging_full(DecTest):
    """tready low while a session forms exactly eight records, which the staging
    holds without a drop, then nine, of which the last (the end record) is dropped
    and counted."""

    sequence = StagingFullSequence


# STOP in a session of N_ROUNDS > 0

class StopRoundsSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            n_rounds = 2 * d + 4
            cases = ((1, d + 1, None), (0, 2 * d, None), (1, n_rounds - 1, 200))
            for basis, last_round, data_delay in cases:
                timing = clean_timing(env, period=48, data_delay=data_delay)
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.02, rng), rng, timing)
                before = counters(env)
                start, number = await begin(env, qmap, basis, n_rounds, 0)
                offset = await play_plan(env, plan, start)

                # Stop between two rounds, with records still to come
                await env.to_edge(offset + plan.schedule.round_end[last_round] + 20)
                stop = await env.stop_session()
                cycles = sorted(offset + c for c, _ in plan.schedule.transfers)
                near = [c for c in cycles if stop < c < stop + 3]
                later = [c for c in cycles if c >= stop + 3]
                assert not near, f"records in cycles {near}, within two cycles of the STOP in cycle {stop}"
                assert later, "no record sent after the STOP"
                item = await env.wait_end(number)
                assert item is not None, "STOP: no end record"
                await env.sources.driver.wait_idle()
                end = expect_flags(env, number, present=("STOPPED",), absent=("BACKLOG",))
                assert end.rounds == last_round + 1, f"the model completed {end.rounds} rounds"
                expect_change(env, before, "records after the STOP", STALE=0, EARLY=0, DUPLICATE=0,
                              MISSING=0)
                env.log.info(f"session {number}: STOP in cycle {stop} after round {last_round},"
                             f" {len(later)} transfers after it, end record after {end_fields(item.value)['rounds']}"
                             f" rounds")
                await env.check_registers(f"after session {number}")

            # A whole session after the stopped ones
            plan = Plan(qmap, noise_session(env, 1, n_rounds, 0.02, rng), rng,
                        clean_timing(env, period=24 if d > 3 else 16))
            run = await run_plan(env, plan)
            expect_flags(env, run.number, absent=("STOPPED", "TIMEOUT", "MISSING"))
            await env.finish("stop_rounds")

        await env.run(steps(), max_cycles=80_000)


@pyuvm.test()
class stop_rounds(DecTest):
    """STOP between two rounds of a session of N_ROUNDS > 0, early, late and after
    the last round before the data records, with records still arriving: the
    session ends with STOPPED, the later records count nothing, and the next
    session is exact."""

    sequence = StopRoundsSequence


# Shared and unmapped slots

class SharedSlotsSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom
        build = env.build

        async def steps():
            timing = clean_timing(env)
            n_rounds = 2 * d + 2
            for basis in (1, 0):
                qmap = new_map(env, rng)
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.01, rng), rng, timing)
                data = [int(q) for q in rng.choice(geom.n_data, 5, replace=False)]
                anc = [ancilla(geom, t, int(k)) for t, k in
                       zip((0, 1, 0, 1), rng.choice(geom.n_stab, 4, replace=False))]

                # A data qubit reads out on an ancilla's tone after its rounds
                q, a = data[0], anc[0]
                state = plan.state(q)
                cycle = plan.remove(q)
                seq = qmap.tones.take(qmap.tone[a])
                assert seq == plan.seq(a, n_rounds), "the ancilla's tone has other windows"
                qmap.tone[q], qmap.seq[q] = qmap.tone[a], seq
                plan.add(cycle, q, seq, state)

                # An ancilla of the other type takes the same records as another
                b = anc[1]
                for r in range(n_rounds):
                    plan.remove(b, r)
                qmap.tone[b], qmap.seq[b] = qmap.tone[anc[0]], plan.seq(anc[0])

                # Two data qubits share one readout
                q1, q2 = data[1], data[2]
                plan.remove(q2)
                qmap.tone[q2], qmap.seq[q2] = qmap.tone[q1], qmap.seq[q1]

                # A data qubit takes an ancilla's round-2 record as its readout
                q3, a3 = data[3], anc[2]
                plan.remove(q3)
                qmap.tone[q3], qmap.seq[q3] = qmap.tone[a3], plan.seq(a3, 2)

                before = counters(env)
                run = await run_plan(env, plan)
                expect_change(env, before, "shared slots", STALE=0, EARLY=0, DUPLICATE=0, MISSING=0)
                end = expect_flags(env, run.number, absent=("TIMEOUT", "STOPPED"))
                assert end.outcome_valid, "shared slots: outcome not valid"
                await env.sources.driver.wait_idle()

            # Ancillas whose entry names no slot take nothing and are filled at the timeout
            entries = [("MAPPED clear", lambda seq, source, slot: rm.map_entry(seq, source, slot, mapped=False)),
                       ("SOURCE N_SRC", lambda seq, source, slot: rm.map_entry(seq, build.n_src, slot))]
            if build.n_slots < 16:
                entries.append(("SLOT N_SLOTS", lambda seq, source, slot: rm.map_entry(seq, source, build.n_slots)))
            timeout = timing.period // 2 + 8
            for label, entry in entries:
                basis = int(rng.integers(2))
                qmap = new_map(env, rng)
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.01, rng), rng, timing)
                a = ancilla(geom, int(rng.integers(2)), int(rng.integers(geom.n_stab)))
                source, slot = qmap.tone[a]
                before = counters(env)
                await env.program(qmap, basis, n_rounds, timeout, 0)
                await env.write(rm.map_addr(a), entry(qmap.seq[a], source, slot))
                start, number = await env.start_session()
                await play_plan(env, plan, start)
                item = await env.wait_end(number)
                assert item is not None, f"{label}: no end record"
                await env.sources.driver.wait_idle()
                await env.check_registers(f"after session {number}")
                expect_change(env, before, label, MISSING=n_rounds, STALE=0, EARLY=0, DUPLICATE=0)
                expect_flags(env, number, present=("TIMEOUT", "MISSING"))
                env.log.info(f"{label}: ancilla {a} took nothing, {n_rounds} rounds filled at the timeout")
            await env.finish("shared_slots")

        await env.run(steps(), max_cycles=80_000)


@pyuvm.test()
class shared_slots(DecTest):
    """Several qubits on one slot: a data readout after an ancilla's rounds on its
    tone, two ancillas and two data qubits on one record each, and a data qubit
    that takes an ancilla's record; then ancillas whose map entry is unmapped or
    names a source or slot the build does not have."""

    sequence = SharedSlotsSequence


# Session number wrap

class SessionWrapSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            await env.program(qmap, 1, 0)

            # Start and stop sessions 1 to 255, each START once the last end record is out
            for number in range(1, rm.SESSION_MOD):
                await env.raw_write(rm.REG_CTRL, rm.CTRL_START)
                await env.raw_write(rm.REG_CTRL, rm.CTRL_STOP)
                env.predictor.flush()
                assert env.model.sessions()[-1] == number, f"the model took START as session {env.model.sessions()[-1]}"
                await env.wait_end(number, poll=4)
                if number % 64 == 0:
                    env.log.info(f"session {number} started and stopped")
            last = env.model.sessions()[-1]
            assert last == rm.SESSION_MOD - 1, f"the model's last session is {last}"
            item = await env.wait_end(last)
            assert item is not None, f"no end record of session {last}"
            await env.check_registers(f"after session {last}")

            # Check those sessions apart, since their numbers come round again
            verdict = close_epoch(env)
            env.log.info(f"sessions 1 to {last}: {verdict.ends} end records, {len(verdict.failures)} mismatches")

            # Sessions 0, 1 and 2 after the wrap
            timing = clean_timing(env)
            for basis in (1, 0, 1):
                plan = Plan(qmap, noise_session(env, basis, d + 2, 0.02, rng), rng, timing)
                run = await run_plan(env, plan)
                assert run.end is not None, f"session {run.number}: no end record"
                env.log.info(f"session {run.number}: end record session field {end_fields(run.end)['session']}")
            assert env.model.sessions()[-3:] == [0, 1, 2], f"model sessions {env.model.sessions()[-3:]}"
            await env.finish("session_wrap")

        await env.run(steps(), max_cycles=120_000)


@pyuvm.test()
class session_wrap(DecTest):
    """255 sessions started and stopped at once, then three whole sessions whose
    numbers wrap to 0, 1 and 2 in the records and in SESSION."""

    sequence = SessionWrapSequence


# Control and register edges

async def byte_write(env, addr, value):
    """Write one byte to an aligned address, so that WSTRB holds lane 0 only."""
    env.reg_busy += 1
    env.reg_wake.set()
    try:
        await env.axil.driver.master.write(addr, bytes([value]))
    finally:
        env.reg_busy -= 1
        env.reg_tail = REG_TAIL


async def read_quiet(env, label):
    """Read the registers that are exact while quiet and compare them with the model,
    in a session whose sources have sent nothing for QUIET_CYCLES cycles."""
    last = env.sources.monitor.last_transfer or 0
    assert env.cycle >= last + QUIET_CYCLES, f"{label}: a transfer {env.cycle - last} cycles ago"
    count = len(env.predictor.reads)
    await env.read_many(quiet_registers())
    await env.cycles(2)
    env.predictor.flush(before=env.cycle)
    reads = env.predictor.reads[count:]
    before = len(env.register_verdict.failures)
    check_reads(reads, env.register_verdict)
    env.log.info(f"registers {label}: {len(reads)} read, {len(env.register_verdict.failures) - before}"
                 f" mismatches")
    return {read.addr: read for read in reads}


async def early_record(env, qmap, ctrl, lag, label):
    """Write CTRL and send a record in the third cycle after the write is accepted.
    The record is five rounds ahead of round 0, so it counts EARLY if it is taken
    in a session of N_ROUNDS = 0. `lag` is the cycles from the call of a raw write
    to its acceptance, since the record must be queued before the write."""
    q = env.geom.n_data
    source, slot = qmap.tone[q]
    seq = (qmap.seq[q] + 5) % rm.SEQ_MOD
    schedule = Schedule()
    schedule.place(0, source, slot, pack_record(seq, 1, slot))
    env.sources.monitor.watch({(source, slot, seq)})
    # Plan it a cycle early, since an idle source offers a transfer in the cycle after the planned one
    call = env.cycle
    env.play(schedule, call + lag + 2)
    accepted = await env.raw_write(rm.REG_CTRL, ctrl)
    assert accepted == call + lag, f"{label}: accepted in cycle {accepted}, expected {call + lag}"
    await env.to_edge(accepted + 6)
    taken = env.sources.monitor.watched[(source, slot, seq)]
    assert taken == accepted + 3, f"{label}: the record was taken in cycle {taken}, the write in {accepted}"
    env.log.info(f"{label} accepted in cycle {accepted}, record taken in cycle {taken}")


class ControlEdgesSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env)

            # STOP, and START with STOP, while idle
            call = env.cycle
            lag = await env.raw_write(rm.REG_CTRL, rm.CTRL_STOP) - call
            await env.raw_write(rm.REG_CTRL, rm.CTRL_START | rm.CTRL_STOP)
            env.predictor.flush()
            assert not env.model.sessions(), "the model started a session on START with STOP"
            await env.check_registers("after STOP while idle")

            # A whole session, whose outcome STATUS keeps
            plan = Plan(qmap, noise_session(env, 1, 2 * d, 0.02, rng), rng, timing)
            run = await run_plan(env, plan)
            end = expect_flags(env, run.number, absent=("STOPPED",))
            assert end.outcome_valid, "the first session has no outcome"

            # Read STATUS in a quiet session of N_ROUNDS = 0, with an early record three cycles after START
            await env.write(rm.REG_N_ROUNDS, 0)
            before = counters(env)
            await early_record(env, qmap, rm.CTRL_START, lag, "START")
            env.predictor.flush()
            number = env.model.sessions()[-1]
            await env.cycles(QUIET_CYCLES + 16)
            reads = await read_quiet(env, "in a quiet session")
            status = reads[rm.REG_STATUS].expected
            assert status >> rm.STATUS_RUNNING & 1 and status >> rm.STATUS_OUTCOME_VALID & 1, (
                f"model STATUS {status:#x}: not running with the last outcome kept"
            )
            assert (status >> rm.STATUS_OUTCOME & 1) == end.outcome, "model STATUS: another outcome"

            # START with STOP while running: only STOP acts, and a record three cycles later is ignored
            sessions = len(env.model.sessions())
            await early_record(env, qmap, rm.CTRL_START | rm.CTRL_STOP, lag, "START with STOP")
            item = await env.wait_end(number)
            assert item is not None, "START with STOP: no end record"
            assert len(env.model.sessions()) == sessions, "the model started a session on START with STOP"
            expect_flags(env, number, present=("STOPPED",))
            await env.sources.driver.wait_idle()
            await env.check_registers(f"after session {number}")
            expect_change(env, before, "early records three cycles after START and after STOP", EARLY=1)

            # Byte writes: WSTRB is ignored, so the whole word is written
            writes = ((rm.map_addr(0), 0x12), (rm.REG_IRQ_ENABLE, 0x5A), (rm.REG_DECODE_LIMIT, 0x34),
                      (rm.REG_ROUND_TIMEOUT, 0x7F))
            for addr, value in writes:
                await env.write(addr, 0xFFFFFFFF)
                await byte_write(env, addr, value)
                await env.cycles(4)
                env.predictor.flush(before=env.cycle)
                model_value, _ = env.model.read(env.cycle, addr)
                assert model_value == value, f"model reads {model_value:#x} after a byte write of {value:#x}"
                env.log.info(f"byte {value:#04x} with WSTRB 0001 to {addr:#07x}: model reads {model_value:#x},"
                             f" the upper bytes would stay ones if WSTRB were taken")
            await env.check_registers("after byte writes")
            await env.finish("control_edges")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class control_edges(DecTest):
    """STOP and START with STOP while idle, a record three cycles after START,
    which is taken, STATUS in a quiet session keeping the last outcome, START with
    STOP while running and a record three cycles after it, which is ignored, and
    byte writes that show WSTRB ignored."""

    sequence = ControlEdgesSequence


# Keep bits and tone field

class KeepAndToneSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        build = env.build
        noise = seeded(cocotb.RANDOM_SEED + 1)
        driver = env.sources.driver
        counts = {"filled": 0, "empty": 0}

        def sparse_transfer(slots):
            """Filled slots with bit 16t of tkeep set and the rest of their keep
            bits at random, empty slots with random data and every keep bit but
            bit 16t at random."""
            data = keep = 0
            for slot in range(build.n_slots):
                lane_keep = int(noise.integers(0, 1 << 16))
                if slot in slots:
                    data |= slots[slot] << (128 * slot)
                    keep |= (lane_keep | 1) << (16 * slot)
                    counts["filled"] += 1
                else:
                    data |= int.from_bytes(noise.bytes(16), "little") << (128 * slot)
                    keep |= (lane_keep & ~1) << (16 * slot)
                    counts["empty"] += int(lane_keep & ~1 != 0)
            return data, keep

        async def steps():
            qmap = new_map(env, rng)
            timing = fast_timing(env)
            driver.transfer = sparse_transfer
            try:
                for basis in (1, 0):
                    plan = Plan(qmap, noise_session(env, basis, 3 * d, 0.01, rng), rng, timing)

                    # Give every record a tone field of its own
                    for slots in plan.schedule.transfers.values():
                        for slot, record in slots.items():
                            slots[slot] = record & ~(0xF << 112) | int(noise.integers(0, 16)) << 112
                    before = counters(env)
                    run = await run_plan(env, plan, round_timeout=round_timeout(timing))
                    assert run.end is not None, f"session {run.number}: no end record"
                    expect_change(env, before, "keep bits and tone fields", STALE=0, EARLY=0, DUPLICATE=0,
                                  MISSING=0)
                    await env.sources.driver.wait_idle()
            finally:
                del driver.transfer
            env.log.info(f"{counts['filled']} filled slots with random keep bits, {counts['empty']} empty slots"
                         f" with keep bits other than the first")
            assert counts["empty"] > 0, "no empty slot carried keep bits"
            await env.finish("keep_and_tone")

        await env.run(steps(), max_cycles=60_000)


@pyuvm.test()
class keep_and_tone(DecTest):
    """Records whose tone field differs from their slot, filled slots with random
    keep bits beside bit 16t, and empty slots with random data and keep bits
    other than bit 16t, which must be ignored."""

    sequence = KeepAndToneSequence


# Sticky errors, interrupts and counters

class ErrorRegistersSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        geom = env.geom

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=80, spread=2, skew=2, data_delay=12)
            period = timing.period
            n_rounds = 2 * d + 2
            plan = Plan(qmap, noise_session(env, 1, n_rounds, 0.02, rng), rng, timing)
            lost, stale, early = (ancilla(geom, t, int(k)) for t, k in
                                  zip((0, 1, 0), rng.choice(geom.n_stab, 3, replace=False)))

            # Plant one fault of each kind that the records can raise
            plan.remove(lost, 1)
            plan.add(2 * period + 40, stale, plan.seq(stale, 1), plan.state(stale, 1))
            plan.add(2 * period + 44, early, plan.seq(early, 7), plan.state(early, 7))

            # Send the data records early, one of them twice, since the session ends soon after the last
            for q in range(geom.n_data):
                plan.move(q, 0, period + 10 + q % 4)
            twice = int(rng.integers(geom.n_data))
            plan.add(2 * period + 10, twice, plan.seq(twice), plan.state(twice))
            before = counters(env)
            run = await run_plan(env, plan, round_timeout=40, decode_limit=1)
            after = expect_change(env, before, "planted faults", STALE=1, EARLY=1, DUPLICATE=1, MISSING=1,
                                  OVERRUN=counters(env)["DECODES"] - before["DECODES"])
            expect_flags(env, run.number, present=("STALE", "EARLY", "DUPLICATE", "MISSING", "TIMEOUT",
                                                   "OVERRUN"))
            raised = env.model.error()
            env.log.info(f"ERROR {raised:#x} after the session, counters {after}")
            await env.sources.driver.wait_idle()

            # Enable one ERROR bit at a time and compare o_irq
            for bit in range(8):
                await env.write(rm.REG_IRQ_ENABLE, 1 << bit)
                await env.cycles(4)
                env.predictor.flush(before=env.cycle)
                seen = value_of(env.dut.o_irq)
                if seen != env.model.irq():
                    env.register_verdict.fail(f"IRQ_ENABLE bit {bit}: o_irq {seen}, expected {env.model.irq()}")
            await env.write(rm.REG_IRQ_ENABLE, 0xFF)

            # Clear the ERROR bits one at a time, then each counter
            for bit in range(8):
                await env.write(rm.REG_ERROR, 1 << bit)
                await read_quiet(env, f"after writing ERROR bit {bit}")
            for index in range(rm.COUNTERS):
                await env.write(rm.count_addr(index), int(rng.integers(0, 1 << 32)))
                await read_quiet(env, f"after writing COUNT[{rm.COUNTER_NAMES[index]}]")
            assert env.model.error() == 0 and not any(env.model.counts), "the model kept an error or a count"
            await env.check_registers("after the clears")
            await env.finish("error_registers")

        await env.run(steps(), max_cycles=40_000)


@pyuvm.test()
class error_registers(DecTest):
    """A session with a lost, a stale, an early and a twice-sent record and
    DECODE_LIMIT 1, then o_irq with one IRQ_ENABLE bit at a time, and every ERROR
    bit and counter cleared one by one."""

    sequence = ErrorRegistersSequence


# Write address and data apart

UNMAPPED = 0x030


class SplitWritesSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d
        verdict = env.register_verdict

        async def steps():
            targets = ((rm.REG_IRQ_ENABLE, 0xFF), (rm.REG_DECODE_LIMIT, 0xFFFF), (rm.REG_ROUND_TIMEOUT, 0xFFFFFF),
                       (UNMAPPED, 0))
            cases = [(addr, mask, first, stall) for stall in (0, 5) for first in ("aw", "w")
                     for addr, mask in targets]
            answers = {0: 0, 2: 0}
            for number, (addr, mask, first, stall) in enumerate(cases):
                gap = 2 + number % 3
                data = int(rng.integers(0, 1 << 32))
                result = await split_write(env, addr, data, first=first, gap=gap, stall=stall)
                label = f"{first.upper()} first, gap {gap}, BREADY low {stall}: write {data:#010x} to {addr:#07x}"
                for problem in result.problems:
                    verdict.fail(f"{label}: {problem}")

                # Check the intent on the model
                meant = resp_code("SLVERR" if addr == UNMAPPED else "OKAY")
                assert result.expected_resp == meant, f"{label}: the model answers {result.expected_resp}"
                answers[meant] += 1

                # Compare the response on the pins
                if result.resp != result.expected_resp:
                    verdict.fail(f"{label}: BRESP {result.resp}, expected {result.expected_resp}")
                if result.answered != result.accepted + 1:
                    verdict.fail(f"{label}: accepted in cycle {result.accepted}, answered in cycle"
                                 f" {result.answered}, expected {result.accepted + 1}")
                if stall and result.taken < result.answered + stall:
                    verdict.fail(f"{label}: response taken in cycle {result.taken} with BREADY held low")

                # Read back and compare with the model
                count = len(env.predictor.reads)
                await env.read(addr)
                await env.cycles(2)
                env.predictor.flush(before=env.cycle)
                (read,) = env.predictor.reads[count:]
                model_value = read.expected
                if addr != UNMAPPED:
                    assert model_value == data & mask, f"{label}: the model reads {model_value:#x}"
                if read.data != model_value or read.resp != read.expected_resp:
                    verdict.fail(f"{label}: read {read.data:#x} resp {read.resp}, expected {model_value:#x}"
                                 f" resp {read.expected_resp}")
                env.log.info(f"{label}: AW taken in cycle {result.aw_taken}, W in {result.w_taken}, answered"
                             f" in {result.answered} BRESP {result.resp} (model {result.expected_resp}),"
                             f" taken in {result.taken}, reads {read.data:#x} (model {model_value:#x})")
            env.log.info(f"{len(cases)} split writes, {answers[0]} meant OKAY and {answers[2]} SLVERR")
            await env.check_registers("after the split writes")

            # Run a whole session
            qmap = new_map(env, rng)
            plan = Plan(qmap, noise_session(env, 1, 2 * d, 0.02, rng), rng, clean_timing(env))
            run = await run_plan(env, plan)
            assert run.end is not None, f"session {run.number}: no end record"
            await env.finish("split_writes")

        await env.run(steps(), max_cycles=20_000)


@pyuvm.test()
class split_writes(DecTest):
    """Writes to IRQ_ENABLE, DECODE_LIMIT, ROUND_TIMEOUT and an unmapped address
    with AW and W offered two to four cycles apart in both orders, with and
    without BREADY held low, then a whole session."""

    sequence = SplitWritesSequence
