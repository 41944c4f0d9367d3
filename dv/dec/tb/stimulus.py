"""Seeded stimulus: qubit maps, error sessions and record traffic of the sources."""

from dataclasses import dataclass, field

from dec_model import regmap as rm
from dec_model.geometry import TYPES, parity

SEQ_MOD = rm.SEQ_MOD


def pack_record(seq, state, tone, aborted=False, rng=None):
    """A result record in the sequencer's layout, with random I and Q."""
    value = (seq & 0xFFFF) << 96 | (tone & 0xF) << 112 | (state & 1) << 116 | int(bool(aborted)) << 119
    if rng is not None:
        value |= int(rng.integers(0, 1 << 48)) | int(rng.integers(0, 1 << 48)) << 48
    return value


class Tones:
    """Every record slot of every source is a tone with its own window counter,
    kept across sessions as the sequencer keeps it."""

    def __init__(self, build, rng):
        self.slots = [(s, t) for s in range(build.n_src) for t in range(build.n_slots)]
        self.next_seq = {tone: int(rng.integers(0, SEQ_MOD)) for tone in self.slots}

    def take(self, tone, count=1):
        first = self.next_seq[tone]
        self.next_seq[tone] = (first + count) % SEQ_MOD
        return first


class QubitMap:
    """Source and slot of every code qubit, and the unmapped tones left over."""

    def __init__(self, build, geom, rng, tones=None):
        self.build = build
        self.geom = geom
        self.tones = tones or Tones(build, rng)
        order = rng.permutation(len(self.tones.slots))
        slots = [self.tones.slots[i] for i in order]
        self.tone = {q: slots[q] for q in range(geom.n_qubits)}
        self.unmapped = slots[geom.n_qubits:]
        self.seq = {q: 0 for q in range(geom.n_qubits)}

    def entry(self, q):
        source, slot = self.tone[q]
        return rm.map_entry(self.seq[q], source, slot)

    def writes(self):
        return [(rm.map_addr(q), self.entry(q)) for q in range(self.geom.n_qubits)]


@dataclass
class ErrorSession:
    """Reported ancilla bits anc[r][t][k] and data bits of one session, as made by
    the model's make_noise_session, from errors placed by the test."""

    geom: object
    basis: int
    n_rounds: int
    anc: list
    data: list
    true_logical: int
    errors: list = field(default_factory=list)


def error_session(geom, basis, n_rounds, rng, data_errors=(), meas_errors=(), readout_errors=()):
    """Session with the given errors and nothing else.

    data_errors: (round, t, q), an error on data qubit q that flips the type-t
    stabilizers holding it, before round `round` is measured (n_rounds: before
    the data readout). meas_errors: (round, t, k), the reported bit of ancilla k
    of type t flipped. readout_errors: data qubits whose readout is flipped."""
    other = 1 - basis
    logical = int(rng.integers(2))
    reference = [int(b) for b in rng.integers(0, 2, geom.n_stab)]
    error = [0, 0]
    anc = []
    for r in range(n_rounds):
        for when, t, q in data_errors:
            if when == r:
                error[t] ^= 1 << q
        row = [[], []]
        for t in TYPES:
            for k, support in enumerate(geom.support_mask[t]):
                value = parity(error[t] & support) ^ (1 if (r, t, k) in meas_errors else 0)
                row[t].append(value ^ (reference[k] if t == other else 0))
        anc.append(row)
    for when, t, q in data_errors:
        if when >= n_rounds:
            error[t] ^= 1 << q

    # Readout of a logical eigenstate, scrambled by stabilizers of the other type
    readout = error[basis] ^ (geom.logical_mask[other] if logical else 0)
    for support in geom.support_mask[other]:
        if rng.integers(2):
            readout ^= support
    for q in readout_errors:
        readout ^= 1 << q
    data = [readout >> q & 1 for q in range(geom.n_data)] if n_rounds > 0 else []
    errors = list(data_errors) + list(meas_errors)
    return ErrorSession(geom, basis, n_rounds, anc, data, logical, errors)


@dataclass
class Timing:
    """Arrival pattern of a session's records. Cycles count from the session's base."""

    period: int = 48
    spread: int = 6
    skew: int = 8
    data_delay: int = None
    other_windows: bool = True
    unmapped_rate: float = 0.05


class Schedule:
    """Transfers of every source by cycle, at most one record per slot each."""

    def __init__(self):
        self.transfers = {}
        self.data_keys = set()
        self.round_end = {}
        self.last_cycle = 0
        self._tone_cycle = {}

    def place(self, cycle, source, slot, record):
        """Put a record in the first transfer from `cycle` on that follows the
        tone's previous record, so each tone stays in window order."""
        cycle = max(int(cycle), self._tone_cycle.get((source, slot), -1) + 1)
        while slot in self.transfers.get((cycle, source), {}):
            cycle += 1
        self.transfers.setdefault((cycle, source), {})[slot] = record
        self._tone_cycle[(source, slot)] = cycle
        self.last_cycle = max(self.last_cycle, cycle)
        return cycle

    def merge(self, other):
        for (cycle, source), slots in other.transfers.items():
            for slot, record in slots.items():
                self.place(cycle, source, slot, record)
        self.data_keys |= other.data_keys

    def items(self):
        """(cycle, source, {slot: record}) in cycle order."""
        return [(cycle, source, slots) for (cycle, source), slots in sorted(self.transfers.items())]

    def count(self):
        return sum(len(slots) for slots in self.transfers.values())


def session_schedule(qmap, session, base, rng, timing=None):
    """Number the session's windows on the tones, set the map's sequence numbers,
    and place every record: ancilla rounds every `period` cycles, spread over
    cycles and sources, then the data records, with other windows of the mapped
    tones before and after, and windows of unmapped tones in between."""
    timing = timing or Timing()
    geom = qmap.geom
    tones = qmap.tones
    n_rounds = session.n_rounds
    sources = sorted({s for s, _ in tones.slots})
    skew = {s: int(rng.integers(0, timing.skew + 1)) for s in sources}
    data_delay = timing.period if timing.data_delay is None else timing.data_delay
    schedule = Schedule()

    def jitter(source):
        return skew[source] + int(rng.integers(0, timing.spread + 1))

    def place(when, q, seq, state, aborted=False):
        source, slot = qmap.tone[q]
        record = pack_record(seq, state, slot, aborted, rng)
        return schedule.place(when, source, slot, record)

    for q in range(geom.n_qubits):
        source, slot = qmap.tone[q]
        is_data = q < geom.n_data
        windows = 1 if is_data else n_rounds
        before = int(rng.integers(0, 3)) if timing.other_windows else 0
        after = int(rng.integers(0, 2)) if timing.other_windows else 0

        # Windows before the session's own, such as a reset measurement
        first = tones.take((source, slot), before)
        for index in range(before):
            place(base + index, q, first + index, int(rng.integers(2)))
        qmap.seq[q] = tones.take((source, slot), windows)
        if is_data:
            if n_rounds > 0:
                when = base + (n_rounds - 1) * timing.period + data_delay + jitter(source)
                seq = qmap.seq[q]
                place(when, q, seq, session.data[q])
                schedule.data_keys.add((source, slot, seq))
            last = base + n_rounds * timing.period + data_delay + timing.spread + timing.skew
        else:
            t, k = (0, q - geom.n_data) if q < geom.n_data + geom.n_stab else (1, q - geom.n_data - geom.n_stab)
            for r in range(n_rounds):
                cycle = place(base + r * timing.period + jitter(source), q, (qmap.seq[q] + r) % SEQ_MOD,
                              session.anc[r][t][k])
                schedule.round_end[r] = max(schedule.round_end.get(r, cycle), cycle)
            last = base + n_rounds * timing.period + timing.spread + timing.skew
        if after:
            place(last, q, tones.take((source, slot)), int(rng.integers(2)))

    # Unmapped tones measure other qubits all along
    end = base + max(n_rounds, 1) * timing.period + data_delay
    for source, slot in qmap.unmapped:
        count = rng.binomial(max(end - base, 1), timing.unmapped_rate)
        for when in sorted(int(c) for c in rng.integers(base, end + 1, count)):
            record = pack_record(tones.take((source, slot)), int(rng.integers(2)), slot, rng=rng)
            schedule.place(when, source, slot, record)
    return schedule
