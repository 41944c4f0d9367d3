"""Decode engine unit tests."""

import statistics

import pyuvm

from dec_model import DIRS
from engine_bench import Row, Session, Stimulus, build, type_name
from engine_env import EngineSequence, EngineTest

D, TYPE = build()
WR = 2 * D
LABEL = f"{type_name(TYPE)} engine, D = {D}"


def stimulus(seed):
    return Stimulus(D, TYPE, seed + 100 * D + TYPE)


class RandomDensitySequence(EngineSequence):
    async def body(self):
        stim = stimulus(1)
        rng = stim.rng
        sessions = []
        plans = [("noise", 0.001), ("noise", 0.01), ("noise", 0.03), ("bits", 0.05),
                 ("bits", 0.2), ("bits", 0.5)]
        for kind, level in plans:
            for repeat in range(2):
                n = rng.randint(2 * WR, 4 * WR)
                boundary = rng.random() < 0.5
                if kind == "noise":
                    masks = stim.noise(n, level, first_reference=boundary)
                else:
                    masks = stim.density(n, level)
                sessions.append(
                    Session(f"{kind} {level} #{repeat}", stim.mark_last(masks), boundary,
                            ready=rng.choice([1.0, 0.6, 0.25]))
                )
        await self.run_sessions(sessions, f"random density, {LABEL}")


@pyuvm.test()
class random_density(EngineTest):
    """Noise at 0.1%, 1% and 3% and random bits at 5%, 20% and 50%, several windows each."""

    sequence = RandomDensitySequence


class MergesSequence(EngineSequence):
    async def body(self):
        stim = stimulus(2)
        rng = stim.rng
        separations = range(1, 4) if D == 3 else range(1, 7)
        per_case = 6 if D == 3 else 4
        cases = stim.pair_cases(separations, per_case, WR)
        cases += stim.bent_cases(12 if D == 3 else 16, WR)
        sessions = []
        for index, (name, s, start, end) in enumerate(cases):
            lowest = max(start[0], end[0])
            if index % 3 == 2:
                # Put the pair in a sliding window, then end the session two rows on
                n = WR + 2
            else:
                n = min(WR, lowest + 1 + rng.randint(0, 2))
            masks = stim.window(n, [start, end])
            extra = None
            if index % 5 == 4:
                # Add a third defect next to one end, for a merge of three
                extra = stim.walk(end, [rng.randrange(6)], n)
                if extra is not None and extra not in (start, end):
                    masks[extra[0]] ^= 1 << extra[1]
            sessions.append(
                Session(f"merge {name} x{s} {start}->{end}" + (f" +{extra}" if extra else ""),
                        stim.mark_last(masks), rng.random() < 0.5,
                        ready=rng.choice([1.0, 1.0, 0.5]), idle_before=1)
            )
        straight = {}
        for name, s, _, _ in cases:
            if "+" not in name:
                straight.setdefault(name, []).append(s)
        for name in sorted(straight):
            print(f"merges along {name}: separations {sorted(set(straight[name]))}, "
                  f"{len(straight[name])} cases")
        print(f"merges: {len(cases)} cases, {len(cases) - sum(map(len, straight.values()))} bent")
        await self.run_sessions(sessions, f"merges, {LABEL}")


@pyuvm.test()
class merges(EngineTest):
    """Two defects a straight walk of 1 to 6 edges apart in each of the six directions,
    at positions all over the window, bent walks and merges of three."""

    sequence = MergesSequence


class BoundariesSequence(EngineSequence):
    async def body(self):
        stim = stimulus(3)
        rng = stim.rng
        sessions = []

        # Place single defects at each distance from the space boundary
        for distance, masks in stim.space_boundary_rows(WR):
            sessions.append(Session(f"space boundary at {distance}", stim.mark_last(masks),
                                    rng.random() < 0.5, idle_before=1))

        # Place defects in the first and last rows, time boundary on and off
        for boundary in (False, True):
            for k in range(stim.v):
                n = rng.randint(1, WR)
                where = [(0, k)] if k % 2 == 0 else [(n - 1, k)]
                if k % 3 == 0 and n > 1:
                    where.append((n - 1, (k + 1) % stim.v))
                sessions.append(Session(f"time boundary {boundary} stabilizer {k}",
                                        stim.mark_last(stim.window(n, where)), boundary,
                                        idle_before=1))

        # Straddle the commit boundary, where time-like corrections toggle the next window
        for k in range(stim.v):
            n = WR + rng.randint(1, D)
            pairs = [[(D - 1, k), (D, k)], [(D - 1, k)], [(D, k)], [(D - 2, k), (D + 1, k)]]
            for where in pairs:
                if rng.random() < 0.5:
                    continue
                sessions.append(Session(f"commit boundary {where}",
                                        stim.mark_last(stim.window(n, where)),
                                        rng.random() < 0.5, idle_before=1))

        # Draw long chains across the patch, along the window and over several windows
        for direction in range(6):
            length = WR - 1 if direction >= 4 else D - 1
            size, masks = stim.chain_rows(WR, length, direction)
            sessions.append(Session(f"chain {DIRS[direction]} of {size}", stim.mark_last(masks),
                                    rng.random() < 0.5))
        for span in (D, WR, 3 * D, 5 * D):
            k = rng.randrange(stim.v)
            start = rng.randrange(D)
            n = start + span + 1 + rng.randint(0, D)
            masks = stim.window(n, [(start, k), (start + span, k)])
            sessions.append(Session(f"time chain of {span} rows", stim.mark_last(masks),
                                    rng.random() < 0.5))
        await self.run_sessions(sessions, f"boundaries and chains, {LABEL}")


@pyuvm.test()
class boundaries(EngineTest):
    """Defects at the space boundary, in the session's first and last rows with the time
    boundary on and off, across the commit boundary, and chains across the window."""

    sequence = BoundariesSequence


class DenseAndEmptySequence(EngineSequence):
    async def body(self):
        stim = stimulus(4)
        rng = stim.rng
        full = (1 << stim.v) - 1
        sessions = [
            Session("all defects, one window", stim.mark_last([full] * WR), False),
            Session("all defects, boundary", stim.mark_last([full] * WR), True),
            Session("all defects, three windows", stim.mark_last([full] * (3 * WR)), True,
                    ready=0.5),
            Session("all-defect rows between empty rows",
                    stim.mark_last([full if r % 3 == 1 else 0 for r in range(2 * WR + 1)]), False),
            Session("all-defect rows in noise",
                    stim.mark_last([full if rng.random() < 0.2 else m
                                    for m in stim.noise(2 * WR, 0.02)]), True),
            Session("empty, one row", stim.mark_last([0]), True),
            Session("empty, one window", stim.mark_last([0] * WR), False),
            Session("empty, four windows", stim.mark_last([0] * (4 * WR + 1)), True, ready=0.3),
            Session("empty windows around one defect",
                    stim.mark_last(stim.window(4 * WR, [(2 * WR + 1, 0)])), False),
        ]
        await self.run_sessions(sessions, f"dense and empty, {LABEL}")


@pyuvm.test()
class dense_and_empty(EngineTest):
    """Rows with every defect set, and windows without any."""

    sequence = DenseAndEmptySequence


class LengthsSequence(EngineSequence):
    async def body(self):
        stim = stimulus(5)
        rng = stim.rng
        lengths = list(range(1, 3 * D + 2)) + [5 * D, 8 * D + 3]
        sessions = []
        for n in lengths:
            boundary = n % 2 == 1
            masks = stim.noise(n, 0.03, first_reference=boundary)
            sessions.append(Session(f"{n} rows", stim.mark_last(masks), boundary,
                                    ready=rng.choice([1.0, 0.7]), idle_before=1))
        await self.run_sessions(sessions, f"session lengths 1 to {lengths[-1]}, {LABEL}")


@pyuvm.test()
class session_lengths(EngineTest):
    """Sessions of 1 to 3D + 1 rows, so that the last decode holds every possible number
    of rows, and two of many windows."""

    sequence = LengthsSequence


class DecodeLimitSequence(EngineSequence):
    async def body(self):
        stim = stimulus(6)
        rng = stim.rng
        sessions = []
        for limit in range(1, 9):
            n = rng.randint(WR, 3 * WR)
            masks = stim.noise(n, 0.02)
            sessions.append(Session(f"limit {limit}", stim.mark_last(masks), limit % 2 == 0,
                                    decode_limit=limit, ready=rng.choice([1.0, 0.5])))
        for limit in (0xFFFF, 0):
            masks = stim.noise(2 * WR + 3, 0.02)
            sessions.append(Session(f"limit {limit}", stim.mark_last(masks), True,
                                    decode_limit=limit))
        figures = await self.run_sessions(sessions, f"decode limit, {LABEL}")
        assert figures["overruns"] >= 8, f"decode limit: {figures['overruns']} overruns, 8 at least"


@pyuvm.test()
class decode_limit(EngineTest):
    """DECODE_LIMIT 1 to 8 overruns every decode, which commits nothing and carries no
    toggles; a limit of 0 or 65,535 lets every decode finish."""

    sequence = DecodeLimitSequence


class StopAndStartSequence(EngineSequence):
    async def body(self):
        stim = stimulus(7)
        rng = stim.rng
        sessions = []

        # Stop while the first, second or last decode runs
        for delay in (1, 2, 3, 5, 9, 17, 40):
            for trigger in (WR - 1, WR + D - 1):
                masks = stim.noise(3 * WR, 0.03)
                sessions.append(Session(f"stop {delay} cycles into decode at row {trigger}",
                                        stim.mark_last(masks), rng.random() < 0.5,
                                        stop_after=trigger, stop_delay=delay,
                                        ready=rng.choice([1.0, 0.3])))
        masks = stim.noise(D + 2, 0.05)
        sessions.append(Session("stop in the last decode", stim.mark_last(masks), False,
                                stop_after=D + 1, stop_delay=3))

        # Stop with no decode running and rows left in the window
        for rows in (1, D, WR + 2):
            masks = stim.noise(rows + 4, 0.05)
            sessions.append(Session(f"stop after {rows} rows, no decode",
                                    stim.mark_last(masks, last=False), True,
                                    stop_after=rows - 1, stop_delay=6))

        # Start a session over a half-loaded window, without a stop
        for rows in (1, D + 1, WR + D - 1):
            masks = stim.noise(rows, 0.05)
            sessions.append(Session(f"{rows} rows, then a new session",
                                    stim.mark_last(masks, last=False), rng.random() < 0.5))
            sessions.append(Session("session after it", stim.mark_last(stim.noise(WR + 2, 0.03)),
                                    False))

        # Run sessions back to back
        for index in range(4):
            sessions.append(Session(f"back to back {index}",
                                    stim.mark_last(stim.noise(rng.randint(1, 2 * WR), 0.03)),
                                    index % 2 == 0, idle_before=1))
        await self.run_sessions(sessions, f"stop and session start, {LABEL}")


@pyuvm.test()
class stop_and_start(EngineTest):
    """i_stop during a decode, which must commit, and with none running; session start
    with rows left in the window; back-to-back sessions."""

    sequence = StopAndStartSequence


class DecodeCyclesSequence(EngineSequence):
    async def body(self):
        stim = stimulus(8)
        board = self.env.scoreboard
        sessions = []
        for p in (0.001, 0.01):
            for repeat in range(3):
                masks = stim.noise(6 * WR, p)
                rows = [Row(mask) for mask in masks]
                rows[-1].last = True
                sessions.append(Session(f"{p:.1%} #{repeat}", rows, repeat == 0, ready=1.0))
        await self.run_sessions(sessions, f"decode cycles, {LABEL}")
        for p in (0.001, 0.01):
            cycles = sorted(c for c, name in board.cycles if name.startswith(f"{p:.1%}"))
            assert cycles, f"decode cycles: none measured at {p:.1%}"
            print(
                f"decode cycles at {p:.1%}, {LABEL}: {len(cycles)} decodes, min {cycles[0]}, "
                f"median {statistics.median(cycles):.0f}, mean {statistics.mean(cycles):.1f}, "
                f"max {cycles[-1]}"
            )


@pyuvm.test()
class decode_cycles(EngineTest):
    """Noise at 0.1% and 1%, every commit checked, with the cycles from the edge that loads
    a decode's last row to the edge that raises its commit."""

    sequence = DecodeCyclesSequence
