"""Throughput and latency targets of the decoder at D = 7."""

import cocotb
import numpy as np
import pyuvm

from dec.tb.env import DecSequence, DecTest
from dec.tb.regs import flag_names
from dec.tb.stimulus import Timing
from dec_model import regmap as rm
from session_lib import new_map, noise_session, round_timeout, run_session, seeded

THROUGHPUT_ROUNDS = 1000
THROUGHPUT_PERIOD = 480
LATENCY_SESSIONS = 200
LATENCY_LIMIT = 256
LATENCY_SHARE = 0.99


async def report_progress(env, every=50_000):
    """Log the records taken and decodes seen while a long session runs."""
    def counts():
        commits = sum(1 for item in env.record_board.records if item.value & 0x3 == rm.KIND_COMMIT)
        return env.sources.monitor.records, commits

    while True:
        taken, commits = await env.clock.sample_at(env.clock.passed() + every, counts)
        env.log.info(f"cycle {env.cycle}: {taken} records taken, {commits} commit records")


class ThroughputSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()

        async def steps():
            qmap = new_map(env, rng)
            timing = Timing(period=THROUGHPUT_PERIOD, spread=16, skew=24)
            session = noise_session(env, 1, THROUGHPUT_ROUNDS, 0.01, rng)
            env.log.info(f"{THROUGHPUT_ROUNDS} rounds, one every {THROUGHPUT_PERIOD} cycles, at 1%")
            progress = cocotb.start_soon(report_progress(env))
            run = await run_session(env, qmap, session, rng, timing, round_timeout(timing))
            progress.cancel()
            assert run.end is not None, "no end record"
            flags = run.end >> 32 & 0xFFFF
            rounds = run.end >> 8 & rm.ROUND_MASK

            # Lag of each commit record behind the last record of the round that started its decode
            d = env.build.d
            lags = []
            for item in env.record_board.records:
                if item.value & 0x3 == rm.KIND_COMMIT:
                    first_round = item.value >> 8 & rm.ROUND_MASK
                    last_round = item.value >> 32 & rm.ROUND_MASK
                    trigger = last_round if item.value >> 5 & 1 else first_round + 2 * d - 1
                    if trigger in run.schedule.round_end:
                        lags.append(item.cycle - run.offset - run.schedule.round_end[trigger])
            backlog = bool(flags >> rm.FLAG_BACKLOG & 1)
            env.log.info(f"target: throughput, D = {env.build.d}, {rounds} rounds, one every"
                         f" {THROUGHPUT_PERIOD} cycles, 1% errors: BACKLOG {'set' if backlog else 'not set'}"
                         f" (flags {flag_names(flags)}), {len(lags)} commit records"
                         f" {min(lags)} to {max(lags)} cycles after the last record of the round that started"
                         f" their decode"
                         f" (make test, dec_throughput_large)")
            assert rounds >= THROUGHPUT_ROUNDS, f"only {rounds} rounds completed"
            assert not backlog, "BACKLOG at one round every 480 cycles"
            await env.finish("throughput")

        await env.run(steps(), max_cycles=THROUGHPUT_ROUNDS * THROUGHPUT_PERIOD + 50_000)


@pyuvm.test()
class throughput(DecTest):
    """One session of 1,000 rounds at 1%, one round every 480 cycles: no BACKLOG."""

    sequence = ThroughputSequence


class LatencySequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = Timing(period=160, spread=8, skew=16)
            latencies = []
            for index in range(LATENCY_SESSIONS):
                session = noise_session(env, index % 2, d, 0.001, rng)
                run = await run_session(env, qmap, session, rng, timing, round_timeout(timing),
                                        check=index % 50 == 49)
                assert run.end is not None, f"session {run.number}: no end record"
                end_cycle = env.record_board.ends[run.number].cycle
                data_cycles = [env.sources.monitor.watched.get(key) for key in run.schedule.data_keys]
                assert None not in data_cycles, f"session {run.number}: a data record was not seen taken"
                latency = end_cycle - max(data_cycles)
                latencies.append(latency)
                env.log.info(f"session {run.number}: end record {latency} cycles after the last data record")
            within = sum(1 for latency in latencies if latency <= LATENCY_LIMIT) / len(latencies)
            p99 = int(np.percentile(latencies, 99, method="higher"))
            env.log.info(f"target: latency, D = {d}, 0.1% errors, {len(latencies)} sessions: 99th percentile"
                         f" {p99} cycles from the last data record to the end record (median"
                         f" {int(np.median(latencies))}, worst {max(latencies)}), {within:.1%} within"
                         f" {LATENCY_LIMIT} cycles (make test, dec_latency_large)")
            assert within >= LATENCY_SHARE, f"only {within:.1%} of end records within {LATENCY_LIMIT} cycles"
            await env.finish("latency")

        await env.run(steps(), max_cycles=LATENCY_SESSIONS * (d * 160 + 3_000) + 20_000)


@pyuvm.test()
class latency(DecTest):
    """200 sessions of D rounds at 0.1%: the end record within 256 cycles of the
    last data record in at least 99% of them."""

    sequence = LatencySequence
