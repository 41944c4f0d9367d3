"""Schedules with planted faults, and the session runner of the error, reset and review tests."""

import cocotb
from cocotb.triggers import RisingEdge, ValueChange

from dec.tb.stimulus import Timing, pack_record, session_schedule
from dec.top.session_lib import START_MARGIN, SessionRun, report
from dec_model import DecoderModel
from dec_model import regmap as rm
from tb.common import value_of

STATUS_ACTIVE = (1 << rm.STATUS_RUNNING) | (1 << rm.STATUS_STOPPING)


def clean_timing(env, **options):
    """Rounds far enough apart that every round completes before the next begins."""
    values = dict(period=40 if env.build.d > 3 else 24, spread=4, skew=4, other_windows=False,
                  unmapped_rate=0.0)
    values.update(options)
    return Timing(**values)


def ancilla(geom, t, k):
    return geom.qubit_index(t, k)


class Plan:
    """A session's schedule, with the faults that a test plants in it.

    Cycles count from the session's base, as in the schedule; the test plays it
    some cycles after START."""

    def __init__(self, qmap, session, rng, timing):
        self.qmap = qmap
        self.session = session
        self.rng = rng
        self.timing = timing
        self.schedule = session_schedule(qmap, session, 0, rng, timing)

    def where(self, q, seq):
        """(cycle, source, slot) of the record of qubit q with sequence number seq."""
        source, slot = self.qmap.tone[q]
        for (cycle, src), slots in self.schedule.transfers.items():
            if src == source and slot in slots and slots[slot] >> 96 & 0xFFFF == seq % rm.SEQ_MOD:
                return cycle, source, slot
        raise KeyError(f"qubit {q} has no record with sequence number {seq}")

    def seq(self, q, round_number=0):
        return (self.qmap.seq[q] + round_number) % rm.SEQ_MOD

    def remove(self, q, round_number=0):
        """Take a record out, as if lost upstream. Returns the cycle it had."""
        cycle, source, slot = self.where(q, self.seq(q, round_number))
        slots = self.schedule.transfers[(cycle, source)]
        del slots[slot]
        if not slots:
            del self.schedule.transfers[(cycle, source)]
        return cycle

    def add(self, cycle, q, seq, state, aborted=False):
        """Put a record in the first transfer from `cycle` on with its slot free,
        whatever the tone's order. Returns that cycle."""
        source, slot = self.qmap.tone[q]
        cycle = int(cycle)
        while slot in self.schedule.transfers.get((cycle, source), {}):
            cycle += 1
        record = pack_record(seq, state, slot, aborted, self.rng)
        self.schedule.transfers.setdefault((cycle, source), {})[slot] = record
        self.schedule.last_cycle = max(self.schedule.last_cycle, cycle)
        return cycle

    def move(self, q, round_number, cycle):
        state = self.state(q, round_number)
        self.remove(q, round_number)
        return self.add(cycle, q, self.seq(q, round_number), state)

    def state(self, q, round_number=0):
        geom = self.qmap.geom
        if q < geom.n_data:
            return self.session.data[q]
        t, k = geom.qubit_of_index(q)
        return self.session.anc[round_number][t][k]

    def source_of(self, q):
        return self.qmap.tone[q][0]

    def delay_source(self, source, cycles, after=0):
        """Move every transfer of a source at or after cycle `after` later by `cycles`."""
        moved = {}
        for (cycle, src), slots in list(self.schedule.transfers.items()):
            if src == source and cycle >= after:
                del self.schedule.transfers[(cycle, src)]
                moved[(cycle + cycles, src)] = slots
        self.schedule.transfers.update(moved)
        self.schedule.last_cycle = max(c for c, _ in self.schedule.transfers)

    def silence_source(self, source, after=0):
        """Drop every transfer of a source from cycle `after` on. Returns the records dropped."""
        count = 0
        for key in [k for k in self.schedule.transfers if k[1] == source and k[0] >= after]:
            count += len(self.schedule.transfers.pop(key))
        return count


class BacklogModel(DecoderModel):
    """The model with BACKLOG at a given round. The specification leaves the
    engine's speed open, so the round whose rows find a FIFO full is taken from
    a first run of the same stimulus, and the rest is predicted from it."""

    backlog_round = None

    def _push_rows(self, cycle, round_number, rows):
        if self.running and round_number == self.backlog_round:
            self._error(rm.ERR_BACKLOG)
            self._end(cycle, rm.FLAG_BACKLOG)
            return
        super()._push_rows(cycle, round_number, rows)


async def begin(env, qmap, basis, n_rounds, round_timeout=0, decode_limit=0):
    """Program the session and write START. Returns (START cycle, session number)."""
    await env.program(qmap, basis, n_rounds, round_timeout, decode_limit)
    return await env.start_session()


async def play_plan(env, plan, start, margin=START_MARGIN):
    offset = start + margin
    env.sources.monitor.watch(plan.schedule.data_keys)
    env.play(plan.schedule, offset)
    return offset


async def run_plan(env, plan, round_timeout=0, decode_limit=0, margin=START_MARGIN, check=True,
                   n_rounds=None):
    """Program, START, play the plan `margin` cycles after START and wait for the end record."""
    session = plan.session
    n_rounds = session.n_rounds if n_rounds is None else n_rounds
    start, number = await begin(env, plan.qmap, session.basis, n_rounds, round_timeout, decode_limit)
    offset = await play_plan(env, plan, start, margin)
    item = await env.wait_end(number)
    run = SessionRun(number, session, plan.schedule, start, offset, None if item is None else item.value)
    report(env, run)
    if check:
        await env.check_registers(f"after session {number}")
    return run


def counters(env):
    env.predictor.flush(before=env.cycle)
    return env.model.counters()


def expect_change(env, before, what, **changes):
    """Test intent: the model's counters moved by exactly these amounts from `before`."""
    after = counters(env)
    for name, amount in changes.items():
        seen = after[name] - before[name]
        assert seen == amount, f"{what}: the model counts {seen} {name}, the test meant {amount}"
    moved = {name: after[name] - before[name] for name in after if after[name] != before[name]}
    env.log.info(f"{what}: model counters moved by {moved}")
    return after


def expect_flags(env, number, present=(), absent=()):
    """Test intent on the model's end record of a session."""
    end = env.model.end_record(number)
    assert end is not None, f"session {number} has not ended in the model"
    for name in present:
        assert end.flags >> rm.FLAG_NAMES.index(name) & 1, f"session {number}: the model has no {name}"
    for name in absent:
        assert not end.flags >> rm.FLAG_NAMES.index(name) & 1, f"session {number}: the model has {name}"
    return end


def end_fields(value):
    return {
        "outcome_valid": value >> 2 & 1,
        "outcome": value >> 3 & 1,
        "rounds": value >> 8 & rm.ROUND_MASK,
        "flags": value >> 32 & 0xFFFF,
        "session": value >> 48 & 0xFF,
    }


def log_records(env, number):
    """Print the records of a session that the sink took, in order."""
    for item in env.record_board.records:
        kind = item.value & 3
        session = item.value >> (56 if kind == rm.KIND_COMMIT else 48) & 0xFF
        if session != number:
            continue
        if kind == rm.KIND_COMMIT:
            first, last = item.value >> 8 & rm.ROUND_MASK, item.value >> 32 & rm.ROUND_MASK
            env.log.info(f"cycle {item.cycle}: commit {'XZ'[item.value >> 2 & 1]} rounds {first} to {last}")
        else:
            fields = end_fields(item.value)
            env.log.info(f"cycle {item.cycle}: end record, {fields['rounds']} rounds, flags {fields['flags']:#x}")


async def reset_with(env, cycles, action=None):
    """Reset the decoder alone with env.reset, and start `action` as reset is
    released, so that it offers its first access in the first cycle after reset.
    Returns the action's task and the number of that cycle."""
    dut = env.dut
    released = {}

    async def follow():
        while value_of(dut.i_rst_n) != 0:
            await ValueChange(dut.i_rst_n)
        while value_of(dut.i_rst_n) != 1:
            await ValueChange(dut.i_rst_n)
        released["cycle"] = env.cycle + 1
        if action is not None:
            released["task"] = cocotb.start_soon(action())
            await RisingEdge(dut.i_clk)
            released["offered"] = (value_of(dut.i_s_axil_awvalid) == 1
                                   or value_of(dut.i_s_axil_arvalid) == 1)

    watcher = cocotb.start_soon(follow())
    await env.reset(cycles=cycles)
    await watcher
    after = released["cycle"]
    if action is not None:
        assert released["offered"], f"no access offered in cycle {after}, the first after reset"
    env.log.info(f"cycle {after}: first cycle after a reset of {cycles} edges")
    return released.get("task"), after
