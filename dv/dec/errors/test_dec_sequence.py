"""Decoder sequence numbers around the mod-2^16 edges."""

import cocotb
import pyuvm

from dec.tb.env import DecSequence, DecTest
from dec.top.session_lib import new_map, noise_session, seeded
from dec_model import regmap as rm
from errors_lib import Plan, begin, clean_timing, counters, expect_change, expect_flags, play_plan, run_plan

HALF = rm.SEQ_MOD // 2
MARGIN = 40
ROUNDS = 10
OLDEST = (0, 1, 2, 5, 8)


def deltas(r0, n_rounds):
    """Offsets from the oldest incomplete round that are never placed."""
    chosen = [-HALF, -HALF + 1, -HALF + 2, -(r0 + 1), HALF - 1, HALF - 2, 4]
    if r0 > 0:
        chosen.append(-r0)
    if r0 > 1:
        chosen.append(-1)
    if 0 < n_rounds < HALF:
        chosen += [n_rounds - r0, n_rounds - 1 - r0]
    return [delta for delta in chosen if not 0 <= delta < rm.ROUND_SLOTS]


def classify(r0, delta, n_rounds):
    """The specification's rules for an ancilla record of round r0 + delta."""
    r = r0 + delta
    if r < 0 or (n_rounds and r >= n_rounds):
        return None
    if r < r0:
        return "STALE"
    if r > r0 + rm.ROUND_SLOTS - 1:
        return "EARLY"
    raise ValueError(f"delta {delta} from round {r0} would be placed")


class SequenceEdgesSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        geom = env.geom
        ancillas = list(range(geom.n_data, geom.n_qubits))

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=60)
            period = timing.period
            for basis, n_rounds in ((1, ROUNDS), (0, 0), (1, HALF + 4096), (0, ROUNDS)):
                # Start some ancillas' windows just below the wrap of the sequence number
                for index, q in enumerate(ancillas[::2]):
                    qmap.tones.next_seq[qmap.tone[q]] = rm.SEQ_MOD - 1 - index % 4
                plan = Plan(qmap, noise_session(env, basis, ROUNDS, 0.01, rng), rng, timing)

                # Plant records at each offset while round r0 is the oldest incomplete one
                expected = {"STALE": 0, "EARLY": 0, "ignored": 0}
                planted = 0
                for r0 in OLDEST:
                    at = r0 * period - 24
                    for delta in deltas(r0, n_rounds):
                        q = ancillas[int(rng.integers(len(ancillas)))]
                        plan.add(at, q, plan.seq(q, r0 + delta), int(rng.integers(2)))
                        expected[classify(r0, delta, n_rounds) or "ignored"] += 1
                        planted += 1
                env.log.info(f"N_ROUNDS {n_rounds}: {planted} records planted at rounds {OLDEST},"
                             f" meant as {expected}")

                before = counters(env)
                if n_rounds == ROUNDS:
                    run = await run_plan(env, plan, margin=MARGIN)
                    number = run.number
                else:
                    start, number = await begin(env, qmap, basis, n_rounds)
                    await play_plan(env, plan, start, MARGIN)
                    await env.sources.driver.wait_idle()
                    await env.cycles(400)
                    await env.stop_session()
                    item = await env.wait_end(number)
                    assert item is not None, f"N_ROUNDS {n_rounds}: no end record after STOP"
                    await env.check_registers(f"after session {number}")
                expect_change(env, before, f"N_ROUNDS {n_rounds}", STALE=expected["STALE"],
                              EARLY=expected["EARLY"], DUPLICATE=0, MISSING=0)
                absent = [name for name in ("STALE", "EARLY") if not expected[name]] + ["MISSING", "TIMEOUT"]
                expect_flags(env, number, absent=absent)
            await env.finish("sequence_edges")

        await env.run(steps(), max_cycles=60_000)


@pyuvm.test()
class sequence_edges(DecTest):
    """Ancilla records 2^15 rounds behind and 2^15 - 1 ahead of the oldest
    incomplete round, and at other offsets around the edges, for several values
    of that round, with sequence numbers that wrap, in sessions of N_ROUNDS
    above and below 2^15 and of N_ROUNDS = 0."""

    sequence = SequenceEdgesSequence
