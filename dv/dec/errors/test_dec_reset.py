"""Decoder reset tests: reset in mid-session, accesses right after reset and a random start."""

import cocotb
import pyuvm

from dec.tb.env import DecSequence, DecTest
from dec.tb.stimulus import QubitMap
from dec.top.session_lib import new_map, noise_session, seeded
from dec_model import regmap as rm
from errors_lib import Plan, begin, clean_timing, counters, expect_change, play_plan, reset_with, run_plan


def remap(env, qmap, rng):
    """A new qubit map on the same tones, whose counters run on."""
    return QubitMap(env.build, env.geom, rng, tones=qmap.tones)


class ResetMidSequence(DecSequence):
    reset_cycles = 40

    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            qmap = new_map(env, rng)
            timing = clean_timing(env, period=24 if d > 3 else 16)
            for basis in (1, 0):
                n_rounds = 10 * d
                plan = Plan(qmap, noise_session(env, basis, n_rounds, 0.01, rng), rng, timing)
                start, number = await begin(env, qmap, basis, n_rounds)
                offset = await play_plan(env, plan, start)

                # Reset while the sources stream, then start a session on the same tones
                await env.to_edge(offset + plan.schedule.round_end[4 * d])
                await env.reset(cycles=self.reset_cycles)
                assert not env.sources.driver.idle(), "reset in mid-session: the sources had stopped"
                qmap = remap(env, qmap, rng)
                before = counters(env)
                session = noise_session(env, 1 - basis, 2 * d + 1, 0.01, rng)
                run = await run_plan(env, Plan(qmap, session, rng, timing))
                expect_change(env, before, "old records in the next session", STALE=0, EARLY=0,
                              DUPLICATE=0, MISSING=0)
                assert run.end is not None, "session after reset: no end record"
                await env.sources.driver.wait_idle()
            await env.finish("reset_mid")

        await env.run(steps(), max_cycles=60_000)


@pyuvm.test()
class reset_mid(DecTest):
    """Decoder reset of 40 cycles in mid-session, twice, while the sources go on
    streaming: the session ends without an end record, the records that follow are
    ignored, and the next session on the same tones is exact."""

    sequence = ResetMidSequence


class ResetShortSequence(ResetMidSequence):
    reset_cycles = 1


@pyuvm.test()
class reset_short(DecTest):
    """The same with a reset of one clock edge, the shortest the synchronous reset
    takes."""

    sequence = ResetShortSequence


class FirstAccessSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            # Read ID, write IRQ_ENABLE and write START, each in the first cycle after reset
            task, _ = await reset_with(env, 3, lambda: env.request("raw_read", rm.REG_ID))
            item = await task
            assert (item.data, item.resp) == (rm.BLOCK_ID, 0), f"ID read after reset: {item.data:#x}, {item.resp}"
            task, _ = await reset_with(env, 1, lambda: env.raw_write(rm.REG_IRQ_ENABLE, 0xA5))
            await task
            (value, resp), = await env.read_many([rm.REG_IRQ_ENABLE])
            assert (value, resp) == (0xA5, 0), f"IRQ_ENABLE written after reset reads {value:#x}"
            task, _ = await reset_with(env, 2, lambda: env.raw_write(rm.REG_CTRL, rm.CTRL_START))
            await task
            env.predictor.flush()
            (status, _), (session, _) = await env.read_many([rm.REG_STATUS, rm.REG_SESSION])
            assert status >> rm.STATUS_RUNNING & 1 and session == 1, (
                f"START after reset: STATUS {status:#x}, SESSION {session}"
            )
            await env.stop_session()
            await env.wait_end(1)

            # Run a session on a programmed map
            qmap = new_map(env, rng)
            await run_plan(env, Plan(qmap, noise_session(env, 1, 2 * d, 0.01, rng), rng, clean_timing(env)))
            await env.finish("first_access")

        await env.run(steps(), max_cycles=30_000)


@pyuvm.test()
class first_access(DecTest):
    """A read of ID, a write of IRQ_ENABLE and a START, each offered on the register
    port in the first cycle after reset."""

    sequence = FirstAccessSequence


class RandomStartSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        d = env.build.d

        async def steps():
            await env.check_registers("after reset from a random state")
            qmap = new_map(env, rng)
            timing = clean_timing(env)
            for basis in (0, 1):
                session = noise_session(env, basis, 2 * d + 1, 0.01, rng)
                await run_plan(env, Plan(qmap, session, rng, timing))
            await env.finish("random_start")

        await env.run(steps(), max_cycles=30_000)


@pyuvm.test()
class random_start(DecTest):
    """Every flop starts at a random value (ETQ_RANDOM_INIT in the manifest): after
    reset the registers read their reset values and two sessions are exact."""

    sequence = RandomStartSequence
