"""Qubit map writes at the register port's fastest rate."""

from dataclasses import dataclass, replace

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from dec.tb.env import REG_TAIL, DecSequence, DecTest
from dec.tb.regs import name_of
from dec.tb.stimulus import session_schedule
from dec_model import DecoderModel, unpack_record
from dec_model import regmap as rm
from session_lib import START_MARGIN, SessionRun, fast_timing, new_map, noise_session, report, round_timeout, seeded
from tb.axil import pin_read, pin_write
from tb.common import value_of

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_NAMES = {RESP_OKAY: "OKAY", 1: "EXOKAY", RESP_SLVERR: "SLVERR", 3: "DECERR", None: "none"}
WRITE_SPACING = 2
READ_LATENCY = 2
RESPONSE_LIMIT = 64
READ_DISTANCES = (-1, 0, 1, 2)
START_TAKES = 3
END_SLACK = 1000
POLL = 16

# Driven on the address and data lines once a handshake is done. A write that acts
# after its acceptance must act on its own copy, never on these.
IDLE_DATA = 0xA5C35A3C

# Every field of a map entry differs between these two
ENTRY_ONE = rm.map_entry(0x5A5A, 5, 0xA, mapped=True)
ENTRY_TWO = ENTRY_ONE ^ rm.MAP_MASK


def witness_entry(q):
    return rm.map_entry(0x1000 + 17 * q, q % 8, 3 * q % 16, mapped=q % 2 == 0)


class PortHold:
    """Keeps the register monitor sampling while the test drives the pins itself."""

    def __init__(self, env):
        self.env = env

    def __enter__(self):
        self.env.reg_busy += 1
        self.env.reg_wake.set()

    def __exit__(self, *exc):
        self.env.reg_busy -= 1
        self.env.reg_tail = REG_TAIL


def drain(env):
    """Take the responses of pin accesses out of the master's queues, since a full
    queue holds BREADY or RREADY low."""
    master = env.axil.driver.master
    for channel in (master.write_if.b_channel, master.read_if.r_channel):
        while not channel.empty():
            channel.recv_nowait()


async def settle(env):
    """Drain once the master's sinks have queued the last response. Do this before the
    master is used again, or it would take a queued response as its own."""
    await env.cycles(1)
    drain(env)


@dataclass
class PinWrite:
    addr: int
    data: int
    planned: int
    accepted: int = None
    answered: int = None
    resp: int = None

    def timing_problems(self):
        problems = []
        if self.accepted != self.planned:
            problems.append(f"write {name_of(self.addr)} offered for cycle {self.planned}, accepted in"
                            f" {self.accepted}")
        if self.answered != self.accepted + 1:
            problems.append(f"write {name_of(self.addr)} accepted in cycle {self.accepted}, answered in"
                            f" {self.answered}, expected {self.accepted + 1}")
        return problems


@dataclass
class PinRead:
    addr: int
    planned: int
    first: int = None
    answered: int = None
    data: int = None
    resp: int = None

    def timing_problems(self):
        problems = []
        if self.first != self.planned:
            problems.append(f"read {name_of(self.addr)} offered for cycle {self.planned}, AR in {self.first}")
        if self.answered != self.first + READ_LATENCY:
            problems.append(f"read {name_of(self.addr)} with AR in cycle {self.first} answered in"
                            f" {self.answered}, expected {self.first + READ_LATENCY}")
        return problems


async def timed_write(env, cycle, addr, data, scramble=None):
    """One write on the pins, offered so that it can be accepted in `cycle`, and its
    response. `scramble` (address, data) goes on the lines once it is taken."""
    dut = env.dut
    result = PinWrite(addr, data, cycle)
    with PortHold(env):
        await env.to_edge(cycle - 1)
        drain(env)
        await pin_write(dut, addr, data)
        result.accepted = env.cycle
        if scramble is not None:
            dut.i_s_axil_awaddr.value, dut.i_s_axil_wdata.value = scramble
        for _ in range(RESPONSE_LIMIT):
            await RisingEdge(dut.i_clk)
            if value_of(dut.o_s_axil_bvalid) == 1 and value_of(dut.i_s_axil_bready) == 1:
                result.answered = env.cycle
                result.resp = value_of(dut.o_s_axil_bresp)
                break
        drain(env)
    return result


async def timed_read(env, cycle, addr, scramble=None):
    """One read on the pins, offered so that its AR handshake can complete in `cycle`,
    and its answer. `scramble` goes on ARADDR once the address is taken."""
    dut = env.dut
    result = PinRead(addr, cycle)
    with PortHold(env):
        await env.to_edge(cycle - 1)
        drain(env)
        await pin_read(dut, addr)
        result.first = env.cycle
        if scramble is not None:
            dut.i_s_axil_araddr.value = scramble
        for _ in range(RESPONSE_LIMIT):
            await RisingEdge(dut.i_clk)
            if value_of(dut.o_s_axil_rvalid) == 1 and value_of(dut.i_s_axil_rready) == 1:
                result.answered = env.cycle
                result.data = value_of(dut.o_s_axil_rdata)
                result.resp = value_of(dut.o_s_axil_rresp)
                break
        drain(env)
    return result


def history(build, writes, addr, cycles):
    """What the model holds in `addr` as it stands in each of `cycles`, from a model of
    its own given every write accepted before that cycle."""
    model = DecoderModel(build)
    ordered = sorted(writes, key=lambda write: write[0])
    values = {}
    index = 0
    for cycle in sorted(set(cycles)):
        while index < len(ordered) and ordered[index][0] < cycle:
            model.write(*ordered[index])
            index += 1
        values[cycle] = model.read(cycle, addr)[0]
    return values


async def read_back(env, addrs, label, failures):
    """Read through the master and compare each answer with the model's. Returns the
    reads by address."""
    count = len(env.predictor.reads)
    await env.read_many(addrs)
    await env.cycles(2)
    env.predictor.flush(before=env.cycle)
    reads = env.predictor.reads[count:]
    if len(reads) != len(addrs):
        failures.append(f"{label}: {len(reads)} reads seen of {len(addrs)} made")
    wrong = [read for read in reads if read.data != read.expected or read.resp != read.expected_resp]
    for read in wrong:
        failures.append(f"{label}: {name_of(read.addr)} reads {read.data:#x} ({RESP_NAMES.get(read.resp)}),"
                        f" expected {read.expected:#x} ({RESP_NAMES.get(read.expected_resp)})")
    env.log.info(f"{label}: {len(reads)} registers read back, {len(wrong)} differ from the model")
    return {read.addr: read for read in reads}


def end_deadline(offset, schedule, timeout):
    """Cycle by which the end record is due. Two round timeouts past the last record
    covers a session that the old map would end by a timeout."""
    return offset + schedule.last_cycle + 2 * timeout + END_SLACK


async def wait_end_by(env, number, deadline):
    """The end record of session `number`, or None if it is not taken by `deadline`."""
    ends = env.record_board.ends
    polls = max(1, (deadline - env.cycle) // POLL + 1)
    return await env.clock.poll(POLL, lambda: ends.get(number), limit=polls)


def abort(env, failures, message):
    """Stop the test where it cannot go on, with every failure so far."""
    failures.append(message)
    for failure in failures:
        env.log.error(failure)
    raise AssertionError(f"{len(failures)} map and register timing failures, the last one fatal: {message}")


def settings(basis, n_rounds, timeout):
    return [(rm.REG_CONFIG, basis), (rm.REG_N_ROUNDS, n_rounds), (rm.REG_ROUND_TIMEOUT, timeout),
            (rm.REG_DECODE_LIMIT, 0)]


# Read right after write

@dataclass
class ReadCase:
    name: str
    addr: int
    old: int
    new: int
    distance: int
    write: PinWrite = None
    read: PinRead = None

    def describe(self):
        return (f"{self.name} {self.old:#010x} -> {self.new:#010x}, write in cycle A = {self.write.planned},"
                f" AR in A{self.distance:+d}")


def read_targets(geom):
    """(name, address, first value, second value, witness address) of each target. The
    witness is another register, whose address goes on the lines after each handshake."""
    targets = []
    for q, witness in ((0, 1), (geom.n_data, geom.n_data + 1), (geom.n_qubits - 1, geom.n_qubits - 2)):
        targets.append((f"MAP[{q}]", rm.map_addr(q), ENTRY_ONE, ENTRY_TWO, rm.map_addr(witness)))
    targets.append(("N_ROUNDS", rm.REG_N_ROUNDS, 0x5A5A5A, 0xA5A5A5, rm.REG_ROUND_TIMEOUT))
    targets.append(("DECODE_LIMIT", rm.REG_DECODE_LIMIT, 0x5A5A, 0xA5A5, rm.REG_ROUND_TIMEOUT))
    return targets


def planned_values(distance):
    if distance < 0:
        return {"old"}
    return {"old", "new"} if distance == 0 else {"new"}


async def read_after_write(env, failures):
    geom = env.geom
    targets = read_targets(geom)

    # Give every entry and setting a value of its own
    initial = [(rm.map_addr(q), witness_entry(q)) for q in range(geom.n_qubits)]
    initial += [(rm.REG_CONFIG, 1), (rm.REG_ROUND_TIMEOUT, 0x3C3C3C)]
    initial += [(addr, first) for _, addr, first, _, _ in targets]
    await env.write_many(initial)

    # Flip every bit of each target with the read placed around the write
    cases = []
    for name, addr, first, second, witness in targets:
        value = first
        for distance in READ_DISTANCES:
            for _ in range(2):
                new = second if value == first else first
                case = ReadCase(name, addr, value, new, distance)
                write_cycle = env.cycle + 4
                scramble = (witness, IDLE_DATA)
                write = cocotb.start_soon(timed_write(env, write_cycle, addr, new, scramble))
                read = cocotb.start_soon(timed_read(env, write_cycle + distance, addr, witness))
                case.write = await write
                case.read = await read
                cases.append(case)
                value = new
                await settle(env)
    env.log.info(f"read after write: {len(cases)} pairs on {len(targets)} registers, AR in A - 1 to A + 2")

    # Judge each read by the model over cycles R and R + 1
    env.predictor.flush(before=env.cycle)
    writes = list(env.predictor.writes)
    started = [w for w in writes if w[1] == rm.REG_CTRL and w[2] & rm.CTRL_START]
    assert not started, "the read-after-write pairs must run before any session"
    counts = {}
    for case in cases:
        problems = case.write.timing_problems() + case.read.timing_problems()
        if case.write.resp != RESP_OKAY or case.read.resp != RESP_OKAY:
            problems.append(f"responses write {RESP_NAMES.get(case.write.resp)}, read"
                            f" {RESP_NAMES.get(case.read.resp)}, expected OKAY")
        first = case.read.first
        allowed = set(history(env.build, writes, case.addr, (first, first + 1)).values())
        names = {case.old: "old", case.new: "new"}
        if not problems:
            wanted = planned_values(case.distance)
            shown = {names.get(value, f"{value:#x}") for value in allowed}
            assert shown == wanted, f"{case.describe()}: the model allows {sorted(shown)}, the case needs" \
                                    f" {sorted(wanted)}"
        seen = names.get(case.read.data, f"{case.read.data:#x}" if case.read.data is not None else "unknown")
        if case.read.data not in allowed:
            problems.append(f"read returned {seen}, the model allows"
                            f" {sorted(names.get(v, f'{v:#x}') for v in allowed)}")
        key = (case.name, case.distance)
        counts[key] = counts.get(key, []) + [seen]
        for problem in problems:
            failures.append(f"{case.describe()}: {problem}")
    for (name, distance), seen in counts.items():
        env.log.info(f"{name}, AR in A{distance:+d}: reads returned {', '.join(seen)}")

    # The witnesses kept their values
    addrs = [rm.map_addr(q) for q in range(geom.n_qubits)]
    addrs += [rm.REG_CONFIG, rm.REG_N_ROUNDS, rm.REG_ROUND_TIMEOUT, rm.REG_DECODE_LIMIT]
    await read_back(env, addrs, "map and settings after the pairs", failures)


# Session right after the map write

class FreeTones:
    """Tones that no qubit uses. A tone that a qubit leaves carries nothing, and one
    that a qubit takes leaves the map's unmapped tones, which carry traffic."""

    def __init__(self, build, qmap, rng):
        self.build = build
        self.qmap = qmap
        self.rng = rng

    def free(self):
        used = set(self.qmap.tone.values())
        tones = [tone for tone in self.qmap.tones.slots if tone not in used]
        return [tones[i] for i in self.rng.permutation(len(tones))]

    def take(self, tone):
        if tone in self.qmap.unmapped:
            self.qmap.unmapped.remove(tone)

    def move(self, q, field, protected=()):
        """Move qubit q to a free tone that differs from its tone before in `field`
        ("slot" or "source") alone. q is first put on that tone before, by a swap
        with the qubit that holds it, which must not be in `protected`. Returns
        (tone before, tone after)."""
        qmap = self.qmap
        for target in self.free():
            source, slot = target
            if field == "slot":
                before = (source, (slot + 1) % self.build.n_slots)
            else:
                before = ((source + 1) % self.build.n_src, slot)
            holder = next((p for p, tone in qmap.tone.items() if tone == before), None)
            if holder not in protected:
                break
        else:
            raise AssertionError(f"no free tone for a {field} move of qubit {q}")
        if holder is None:
            self.take(before)
        elif holder != q:
            qmap.tone[holder] = qmap.tone[q]
        self.take(target)
        qmap.tone[q] = target
        return before, target


def predict(build, map_writes, setting_writes, start, schedule, offset, horizon):
    """Commit and end records of one session from a model of its own, given the map,
    the settings, START in cycle `start` and the schedule's records as planned."""
    model = DecoderModel(build)
    writes = map_writes + setting_writes
    for index, (addr, data) in enumerate(writes):
        model.write(start - len(writes) - 1 + index, addr, data)
    model.write(start, rm.REG_CTRL, rm.CTRL_START)
    for cycle, source, slots in schedule.items():
        for slot, record in slots.items():
            model.record(cycle + offset, source, slot, record >> 96 & 0xFFFF, record >> 116 & 1,
                         bool(record >> 119 & 1))
    model.advance(horizon)
    return outcome_of(model, model.sessions()[-1])


def outcome_of(model, number):
    """Commit records of each type and the end record, without the session number."""
    commits = tuple(tuple(replace(c, session=0) for c in model.commits(number, t)) for t in (0, 1))
    end = model.end_record(number)
    return commits, None if end is None else replace(end, session=0)


def received_outcome(env, number):
    commits = ([], [])
    end = None
    for item in env.record_board.records:
        if item.value & 0x3 not in (rm.KIND_COMMIT, rm.KIND_END):
            continue
        record = unpack_record(item.value)
        if record.session != number:
            continue
        if item.value & 0x3 == rm.KIND_COMMIT:
            commits[record.stab_type].append(replace(record, session=0))
        else:
            end = replace(record, session=0)
    return tuple(tuple(c) for c in commits), end


def describe_outcome(outcome):
    commits, end = outcome
    if end is None:
        return f"{len(commits[0])} X and {len(commits[1])} Z commits, no end record"
    flags = "+".join(end.flag_names()) or "no flags"
    return (f"{len(commits[0])} X and {len(commits[1])} Z commits, {end.rounds} rounds, outcome valid"
            f" {end.outcome_valid} value {end.outcome}, {flags}")


async def session_after_map_write(env, qmap, tones, rng, basis, last_kind, failures):
    """Move a data qubit and an ancilla to free tones with the last map write in A and
    START in A + 2, and decode a session whose records use the new tones only."""
    geom = env.geom
    d = env.build.d
    moves = {"data": (int(rng.integers(geom.n_data)), "slot"),
             "ancilla": (geom.n_data + int(rng.integers(2 * geom.n_stab)), "source")}
    order = [kind for kind in moves if kind != last_kind] + [last_kind]
    tones_before = {}
    for kind in order:
        q, field = moves[kind]
        tones_before[q] = tones.move(q, field, protected=set(tones_before))
    n_rounds = 2 * d + 1
    timing = fast_timing(env)
    timeout = round_timeout(timing)
    session = noise_session(env, basis, n_rounds, 0.01, rng)
    schedule = session_schedule(qmap, session, 0, rng, timing)
    last_q = moves[last_kind][0]
    for kind in order:
        q, field = moves[kind]
        (old_source, old_slot), (source, slot) = tones_before[q]
        env.log.info(f"{kind} qubit {q} moves from source {old_source} slot {old_slot} to source {source} slot"
                     f" {slot} ({field}), SEQ {qmap.seq[q]:#06x}")

    # Old entries through the master
    new_writes = qmap.writes()
    old_entry = {q: rm.map_entry(qmap.seq[q], *tones_before[q][0]) for q in tones_before}
    old_writes = [(addr, old_entry.get(q, data)) for q, (addr, data) in enumerate(new_writes)]
    setting_writes = settings(basis, n_rounds, timeout)
    await env.write_many(old_writes + setting_writes)

    # Queue the records from START + 3, then the moves and START at the fastest rate
    witness = int(rng.choice([q for q in range(geom.n_qubits) if q not in tones_before]))
    scramble = (rm.map_addr(witness), IDLE_DATA)
    write_cycle = env.cycle + 4 + WRITE_SPACING * (len(order) - 1)
    planned_start = write_cycle + WRITE_SPACING
    offset = planned_start + START_TAKES
    env.play(schedule, offset)
    writes = []
    for index, kind in enumerate(order):
        q = moves[kind][0]
        cycle = write_cycle - WRITE_SPACING * (len(order) - 1 - index)
        writes.append(await timed_write(env, cycle, rm.map_addr(q), qmap.entry(q), scramble))
    writes.append(await timed_write(env, planned_start, rm.REG_CTRL, rm.CTRL_START, scramble))
    await settle(env)
    start = writes[-1].accepted
    env.log.info(f"map writes accepted in cycles {[w.accepted for w in writes[:-1]]}, the last one A ="
                 f" {writes[-2].accepted}, START in {start}, records planned from {offset}")
    for write in writes:
        problems = write.timing_problems()
        if write.resp != RESP_OKAY:
            problems.append(f"write {name_of(write.addr)} answered {RESP_NAMES.get(write.resp)}, expected OKAY")
        failures.extend(f"before session: {problem}" for problem in problems)
    env.predictor.flush()
    number = env.model.sessions()[-1]
    assert env.model.log[-1].start_cycle == start, "the model's session did not start with this START"

    end_item = await wait_end_by(env, number, end_deadline(offset, schedule, timeout))
    if end_item is None:
        abort(env, failures, f"session {number} (last map write of {last_kind} qubit {last_q} in A ="
                             f" {write_cycle}, START in {start}): no end record by cycle {env.cycle}")
    run = SessionRun(number, session, schedule, start, offset, end_item.value)
    report(env, run)

    # The old entry of the last write must give another outcome
    horizon = offset + schedule.last_cycle + 64 * timeout
    old_last = [(addr, old_entry[last_q] if addr == rm.map_addr(last_q) else data) for addr, data in new_writes]
    expected = predict(env.build, new_writes, setting_writes, start, schedule, offset, horizon)
    without_last = predict(env.build, old_last, setting_writes, start, schedule, offset, horizon)
    env.log.info(f"session {number}, model with the new map: {describe_outcome(expected)}")
    env.log.info(f"session {number}, model without the write in A: {describe_outcome(without_last)}")
    assert expected[1] is not None, f"session {number}: the model's session with the new map does not end"
    assert expected != without_last, f"session {number}: the map before and after the write in A give the" \
                                     f" same records"
    assert outcome_of(env.model, number) == expected, f"session {number}: the environment's model differs" \
                                                      f" from the schedule's prediction"

    # Judge the records received
    seen = received_outcome(env, number)
    shows = "the new map" if seen == expected else "the map before A" if seen == without_last else "neither map"
    env.log.info(f"session {number}: the decoder's records follow {shows}: {describe_outcome(seen)}")
    if seen != expected:
        failures.append(f"session {number} (last map write of {last_kind} qubit {last_q} in A = {write_cycle},"
                        f" START in {start}): records follow {shows}, {describe_outcome(seen)}; expected"
                        f" {describe_outcome(expected)}")
    await env.check_registers(f"after session {number}")


# Writes in and right after a session

async def watch_end(env, number, deadline):
    """The edge that takes the end record of session `number` on the pins, or None
    if none is taken by `deadline`."""
    dut = env.dut
    while env.cycle < deadline:
        await RisingEdge(dut.i_clk)
        if value_of(dut.o_rec_tvalid) != 1 or value_of(dut.i_rec_tready) != 1:
            continue
        value = value_of(dut.o_rec_tdata)
        if value is not None and value & 0x3 == rm.KIND_END and value >> 48 & 0xFF == number:
            return env.cycle
    return None


async def writes_around_session(env, qmap, rng, basis, failures):
    geom = env.geom
    d = env.build.d
    n_rounds = 2 * d + 1
    timing = fast_timing(env)
    timeout = round_timeout(timing)
    session = noise_session(env, basis, n_rounds, 0.01, rng)
    schedule = session_schedule(qmap, session, 0, rng, timing)
    await env.program(qmap, basis, n_rounds, timeout)
    env.predictor.flush(before=env.cycle)
    before = [env.model.read(env.cycle, rm.map_addr(q))[0] for q in range(geom.n_qubits)]

    # START, then a map write two cycles later
    in_session = int(rng.integers(geom.n_data))
    late = geom.n_data + int(rng.integers(2 * geom.n_stab))
    after = geom.n_qubits - 1
    start_write = await timed_write(env, env.cycle + 3, rm.REG_CTRL, rm.CTRL_START)
    start = start_write.accepted
    first = await timed_write(env, start + WRITE_SPACING, rm.map_addr(in_session), before[in_session] ^ (1 << 16))
    await settle(env)
    env.predictor.flush()
    number = env.model.sessions()[-1]
    env.log.info(f"cycle {start}: START of session {number}, map write of data qubit {in_session} accepted in"
                 f" {first.accepted}, answered {RESP_NAMES.get(first.resp)}")
    offset = start + START_MARGIN + int(rng.integers(0, 4))
    env.play(schedule, offset)

    # A map write half way through the rounds
    await env.to_edge(offset + n_rounds // 2 * timing.period)
    second = await timed_write(env, env.cycle + 2, rm.map_addr(late), before[late] ^ (1 << 31))
    await settle(env)
    env.log.info(f"cycle {second.accepted}: map write of ancilla {late} in the session, answered"
                 f" {RESP_NAMES.get(second.resp)}")
    for problem in start_write.timing_problems():
        failures.append(f"session {number}: {problem}")
    if start_write.resp != RESP_OKAY:
        failures.append(f"session {number}: START answered {RESP_NAMES.get(start_write.resp)}, expected OKAY")
    for write in (first, second):
        for problem in write.timing_problems():
            failures.append(f"in session {number}: {problem}")
        if write.resp != RESP_SLVERR:
            failures.append(f"in session {number}: map write {name_of(write.addr)} in cycle {write.accepted}"
                            f" answered {RESP_NAMES.get(write.resp)}, expected SLVERR")

    # A map write in the cycle after the end record, and a read right behind it
    end_cycle = await watch_end(env, number, end_deadline(offset, schedule, timeout))
    if end_cycle is None:
        abort(env, failures, f"session {number}: no end record by cycle {env.cycle}")
    new_value = before[after] ^ rm.MAP_MASK
    read = cocotb.start_soon(timed_read(env, end_cycle + 2, rm.map_addr(after), rm.map_addr(in_session)))
    final = await timed_write(env, end_cycle + 1, rm.map_addr(after), new_value,
                              (rm.map_addr(in_session), IDLE_DATA))
    final_read = await read
    await settle(env)
    returned = "unknown data" if final_read.data is None else f"{final_read.data:#x}"
    env.log.info(f"cycle {end_cycle}: end record of session {number} taken, map write of qubit {after} accepted"
                 f" in {final.accepted}, answered {RESP_NAMES.get(final.resp)}, read with AR in"
                 f" {final_read.first} returned {returned}")
    for problem in final.timing_problems() + final_read.timing_problems():
        failures.append(f"after session {number}: {problem}")
    if final.resp != RESP_OKAY:
        failures.append(f"after session {number}: map write {name_of(final.addr)} in cycle {final.accepted}, the"
                        f" cycle after the end record, answered {RESP_NAMES.get(final.resp)}, expected OKAY")

    end_item = await env.wait_end(number)
    run = SessionRun(number, session, schedule, start, offset, None if end_item is None else end_item.value)
    report(env, run)
    assert end_item is not None and end_item.cycle == end_cycle, \
        f"session {number}: the record monitor took the end record in another cycle than {end_cycle}"

    # The model refused the writes in the session and took the one after it
    env.predictor.flush(before=env.cycle)
    model_map = [env.model.read(env.cycle, rm.map_addr(q))[0] for q in range(geom.n_qubits)]
    assert model_map[in_session] == before[in_session] and model_map[late] == before[late], \
        "the model took a map write in the session"
    assert model_map[after] == new_value, "the model did not take the map write after the end record"
    if final_read.data != model_map[after] or final_read.resp != RESP_OKAY:
        failures.append(f"after session {number}: read of {name_of(final_read.addr)} with AR in"
                        f" {final_read.first}, one cycle after the write, returned {returned}"
                        f" ({RESP_NAMES.get(final_read.resp)}), expected {model_map[after]:#x}")

    await env.check_registers(f"after session {number}")
    reads = await read_back(env, [rm.map_addr(q) for q in range(geom.n_qubits)], f"map after session {number}",
                            failures)
    for q, what in ((in_session, "written at START + 2"), (late, "written half way"), (after, "written after")):
        read = reads.get(rm.map_addr(q))
        shown = "unread" if read is None else f"{read.data:#x}"
        env.log.info(f"MAP[{q}] ({what}): reads {shown}, before the session {before[q]:#x}, model"
                     f" {model_map[q]:#x}")


class MapTimingSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        failures = []

        async def steps():
            env.log.info("case 1: reads placed around map and setting writes")
            await read_after_write(env, failures)

            env.log.info("case 2: sessions started two cycles after the last map write")
            qmap = new_map(env, rng)
            tones = FreeTones(env.build, qmap, rng)
            await session_after_map_write(env, qmap, tones, rng, 1, "data", failures)
            await session_after_map_write(env, qmap, tones, rng, 0, "ancilla", failures)

            env.log.info("case 3: map writes in a session and in the cycle after its end record")
            await writes_around_session(env, qmap, rng, 1, failures)

            for failure in failures:
                env.log.error(failure)
            env.log.info(f"map timing: {len(failures)} failures")
            await env.finish("map_timing")
            assert not failures, f"{len(failures)} map and register timing failures"

        await env.run(steps(), max_cycles=60_000)


@pyuvm.test()
class map_timing(DecTest):
    """Map entries (first, middle, last) and N_ROUNDS and DECODE_LIMIT written on the
    pins with every field changed, each read with AR in A - 1, A, A + 1 and A + 2.
    Two sessions whose START is accepted two cycles after a map write that moves a
    qubit to a free tone, decoded with the new map. Map writes at START + 2 and half
    way through a session answered SLVERR, and one in the cycle after the end record
    taken and read back in the next cycle."""

    sequence = MapTimingSequence
