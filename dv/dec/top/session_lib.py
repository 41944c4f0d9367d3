"""Session helpers of the decoder's top-level tests."""

import numpy as np

from dec.tb.regs import flag_names
from dec.tb.stimulus import QubitMap, Timing, session_schedule
from dec_model import make_noise_session
from dec_model import regmap as rm

START_MARGIN = 8


class SessionRun:
    """What one session sent and how it ended."""

    def __init__(self, number, session, schedule, start, offset, end):
        self.number = number
        self.session = session
        self.schedule = schedule
        self.start = start
        self.offset = offset
        self.end = end


async def run_session(env, qmap, session, rng, timing=None, round_timeout=0, decode_limit=0,
                      program=True, check=True):
    """Program the map and configuration, write START, send the session's records
    from START + START_MARGIN cycles on and wait for its end record. With
    `check`, the registers are then compared with the model once quiet."""
    schedule = session_schedule(qmap, session, 0, rng, timing)
    if program:
        await env.program(qmap, session.basis, session.n_rounds, round_timeout, decode_limit)
    else:
        await env.write_many(qmap.writes())
    start, number = await env.start_session()
    offset = start + START_MARGIN + int(rng.integers(0, 4))
    env.sources.monitor.watch(schedule.data_keys)
    env.play(schedule, offset)
    item = await env.wait_end(number)
    end = None if item is None else item.value
    run = SessionRun(number, session, schedule, start, offset, end)
    report(env, run)
    if check:
        await env.check_registers(f"after session {number}")
    return run


def report(env, run):
    env.predictor.flush(before=env.cycle)
    model_end = env.model.end_record(run.number)
    session = run.session
    if run.end is None:
        env.log.info(f"session {run.number}: basis {session.basis}, {session.n_rounds} rounds, no end record seen")
        return
    flags = run.end >> 32 & 0xFFFF
    outcome = run.end >> 3 & 1
    agrees = ""
    if model_end is not None:
        agrees = " (model agrees)" if model_end.outcome == outcome else " (model differs)"
    truth = getattr(session, "true_logical", None)
    env.log.info(f"session {run.number}: basis {'XZ'[session.basis]}, {session.n_rounds} rounds,"
                 f" {run.schedule.count()} records, outcome {outcome}{agrees}, prepared {truth},"
                 f" flags {flag_names(flags)}, commits X {len(env.model.commits(run.number, 0))}"
                 f" Z {len(env.model.commits(run.number, 1))}")


def noise_session(env, basis, n_rounds, p, rng):
    return make_noise_session(env.geom, basis, n_rounds, p, rng)


def new_map(env, rng):
    return QubitMap(env.build, env.geom, rng)


def fast_timing(env, **options):
    """Rounds as close together as the records allow, for tests of decoding."""
    values = dict(period=24 if env.build.d > 3 else 16, spread=4, skew=4)
    values.update(options)
    return Timing(**values)


def seeded(seed):
    return np.random.default_rng(seed)


def round_timeout(timing):
    """A round timeout that no record of the timing comes near."""
    return 8 * timing.period + 4 * (timing.spread + timing.skew) + 64


ROUND_MASK = rm.ROUND_MASK
